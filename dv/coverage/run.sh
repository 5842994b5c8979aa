#!/usr/bin/env bash
# Line, branch and cover-point coverage of the RTL over the unit benches and the top-level tests
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
build=build/coverage
tests=build/test
target=90
exclusions=dv/coverage/exclusions.txt
points=dv/coverage/cover_points.txt

mode=${1:-all}
passed=0
failed=0

check() {
  if [ "$1" = pass ]; then
    passed=$((passed + 1))
    echo "PASS $2"
  else
    failed=$((failed + 1))
    echo "FAIL $2"
  fi
}

tree_hash() {
  find rtl dv -type f ! -name '*.pyc' | LC_ALL=C sort | xargs md5sum | md5sum | cut -d' ' -f1
}

# make test builds with coverage and leaves one data file per run. Its data is used when
# that run was a full one of this tree, and otherwise the tests run here first. A failing
# test still contributes its coverage.
if [ "$mode" != report ]; then
  if [ -e "$tests/all.done" ] && [ "$(cat "$tests/tree.txt" 2>/dev/null)" = "$(tree_hash) all" ]; then
    echo "Coverage data of the last make test run (same tree)"
  else
    echo "Running the tests for coverage data"
    bash dv/run_tests.sh all | grep -E '^(FAIL|KNOWN-FAIL) |^[0-9]+ passed, [0-9]+ failed$' | sed 's/^/  tests: /'
  fi
fi
rm -rf "$build"
mkdir -p "$build/logs"
data=$tests/cov-all

# Every build must succeed and every run must leave its data file
echo "Runs (a failing test still contributes its coverage):"
sort -k2 "$data/runs.txt" 2>/dev/null | sed 's/^/  /'
missing=0
[ -s "$data/runs.txt" ] || missing=1
if grep -q '(build)' "$tests/results.txt" 2>/dev/null; then
  grep '(build)' "$tests/results.txt" | sed 's/^/  /'
  missing=1
fi
while read -r verdict name; do
  [ -s "$data/$name.dat" ] || {
    echo "  no coverage data from $name"
    missing=1
  }
done <"$data/runs.txt"
[ "$missing" = 0 ] && check pass "every build and run left coverage data" ||
  check fail "every build and run left coverage data"

# Merge, then split into RTL line and branch points and user cover points with exclusions applied
verilator_coverage --write "$build/merged.dat" "$data"/*.dat >"$build/logs/merge.log" 2>&1 ||
  check fail "verilator_coverage merge"
python3 - "$build" "$exclusions" <<'EOF' || check fail "coverage data split and exclusions"
import re, sys, os
build, excl_path = sys.argv[1], sys.argv[2]

# Exclusions: a reason in comment lines, then one or more "file<TAB>source text" lines
rules, reason = [], ""
for number, raw in enumerate(open(excl_path), 1):
    line = raw.rstrip("\n")
    if not line.strip():
        reason = ""
    elif line.startswith("#"):
        reason = (reason + " " + line[1:].strip()).strip()
    else:
        parts = line.split("\t")
        if len(parts) != 2 or not reason:
            sys.exit(f"{excl_path}:{number}: entry without file, text or reason")
        rules.append([parts[0], parts[1].strip(), reason, 0])

sources = {}
def source_line(path, number):
    if path not in sources:
        sources[path] = open(path).read().split("\n")
    text = sources[path]
    return text[number - 1].strip() if 0 < number <= len(text) else ""

record = re.compile(r"^C '(.*)' (\d+)$")
rtl, user, excluded = [], [], []
for raw in open(os.path.join(build, "merged.dat")):
    raw = raw.rstrip("\n")
    if raw.startswith("#"):
        continue
    match = record.match(raw)
    if not match:
        sys.exit(f"unparsed coverage record: {raw[:120]}")
    fields = dict(f.split("\x02", 1) for f in match.group(1).split("\x01") if f)
    kind, path = fields.get("t"), fields.get("f", "")
    if kind in ("user", "covergroup"):
        user.append(raw)
        continue
    if kind not in ("line", "branch"):
        continue
    rel = os.path.relpath(os.path.abspath(path))
    if not (rel.startswith("rtl/units/") or rel.startswith("rtl/common/")):
        continue
    text = source_line(rel, int(fields.get("l", "0")))
    rule = next((r for r in rules if r[0] == rel and r[1] in text), None)
    if rule:
        rule[3] += 1
        excluded.append(f"{rel}:{fields.get('l')} {kind} {match.group(2)} {rule[2]}")
        continue
    unit = os.path.basename(rel)[:-3].split("_")[1] if rel.startswith("rtl/units/") else "common"
    rtl.append((unit, raw))

for r in rules:
    if r[3] == 0:
        sys.exit(f"exclusion matches no coverage point: {r[0]}: {r[1]}")

header = "# SystemC::Coverage-3\n"
os.makedirs(os.path.join(build, "units"), exist_ok=True)
with open(os.path.join(build, "rtl.dat"), "w") as out:
    out.write(header + "".join(raw + "\n" for _, raw in rtl))
for unit in sorted({u for u, _ in rtl}):
    with open(os.path.join(build, "units", unit + ".dat"), "w") as out:
        out.write(header + "".join(raw + "\n" for u, raw in rtl if u == unit))
with open(os.path.join(build, "user.dat"), "w") as out:
    out.write(header + "".join(raw + "\n" for raw in user))
with open(os.path.join(build, "excluded.txt"), "w") as out:
    out.write("".join(e + "\n" for e in excluded))
EOF

# Read line and branch counts from verilator_coverage's own summary; any other line is an error
summary() {
  local out line lines='' branches=''
  out=$(verilator_coverage "$1" 2>&1) || return 1
  while IFS= read -r line; do
    if [[ "$line" =~ ^\ \ (line|branch)\ *:\ [0-9.]+%\ \(\ *([0-9]+)/\ *([0-9]+)\)$ ]]; then
      [ "${BASH_REMATCH[1]}" = line ] && lines="${BASH_REMATCH[2]} ${BASH_REMATCH[3]}"
      [ "${BASH_REMATCH[1]}" = branch ] && branches="${BASH_REMATCH[2]} ${BASH_REMATCH[3]}"
    elif ! [[ "$line" =~ ^(Coverage\ Summary:|\ \ [a-z_]+\ *:\ [0-9.]+%\ \(\ *[0-9]+/\ *[0-9]+\))$ ]]; then
      echo "unparsed: $line" >&2
      return 1
    fi
  done <<<"$out"
  [ -n "$lines" ] && [ -n "$branches" ] || return 1
  echo "$lines $branches"
}

percent() {
  awk -v h="$1" -v t="$2" 'BEGIN { if (t == 0) print "n/a"; else printf "%.1f", 100 * h / t }'
}

echo "Line and branch coverage of rtl/units and rtl/common ($(wc -l <"$build/excluded.txt" 2>/dev/null || echo 0) points excluded):"
printf '  %-8s %16s %16s %8s\n' unit lines branches total
table_ok=1
for dat in "$build"/units/*.dat; do
  [ -e "$dat" ] || {
    table_ok=0
    break
  }
  unit=$(basename "$dat" .dat)
  if read -r lh lt bh bt < <(summary "$dat"); then
    printf '  %-8s %7s/%-8s %7s/%-8s %7s%%\n' "$unit" "$lh" "$lt" "$bh" "$bt" "$(percent $((lh + bh)) $((lt + bt)))"
  else
    echo "  $unit: unparsed verilator_coverage summary"
    table_ok=0
  fi
done
if [ -s "$build/rtl.dat" ] && read -r lh lt bh bt < <(summary "$build/rtl.dat") && [ "$table_ok" = 1 ]; then
  total=$(percent $((lh + bh)) $((lt + bt)))
  printf '  %-8s %7s/%-8s %7s/%-8s %7s%%\n' total "$lh" "$lt" "$bh" "$bt" "$total"
  if [ $((100 * (lh + bh))) -ge $((target * (lt + bt))) ] && [ $((lt + bt)) -gt 0 ]; then
    check pass "line and branch coverage $total% (target $target%)"
  else
    check fail "line and branch coverage $total%, below target $target%"
  fi
else
  check fail "line and branch coverage could not be computed"
fi

# Annotated sources, uncovered lines marked with %
verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/rtl.dat" \
  >"$build/logs/annotate.log" 2>&1 || check fail "verilator_coverage annotate"

# Cover points: every property named in the list must be in the data and hit
point_report=$(python3 - "$build/user.dat" "$points" <<'EOF_POINTS'
import re, sys
hits = {}
for raw in open(sys.argv[1]):
    if raw.startswith("#"):
        continue
    match = re.match(r"^C '(.*)' (\d+)$", raw.rstrip("\n"))
    if not match:
        sys.exit(f"unparsed coverage record: {raw[:120]}")
    fields = dict(f.split("\x02", 1) for f in match.group(1).split("\x01") if f)
    if fields.get("t") == "covergroup":
        # Covergroup bins are grouped by covergroup and coverpoint or cross
        name = fields.get("h", "").rsplit(".", 1)[0]
    else:
        name = fields.get("h", "").split(".u_cover_points.", 1)[-1]
    hits.setdefault(name, []).append(int(match.group(2)))
total = missed = 0
for raw in open(sys.argv[2]):
    if not raw.strip() or raw.startswith("#"):
        continue
    name, description = raw.rstrip("\n").split("\t", 1)
    total += 1
    counts = hits.get(name, [])
    hit = sum(1 for c in counts if c > 0)
    if name == "none":
        missed += 1
        print(f"  missed: {description} (no cover property)")
    elif not counts or hit < len(counts):
        missed += 1
        print(f"  missed: {description} ({name}, {hit} of {len(counts)} bins hit)")
print(f"{total} {missed}")
EOF_POINTS
)
echo "Cover points:"
sed '$d' <<<"$point_report"
if read -r point_total point_missed < <(tail -n 1 <<<"$point_report") &&
  [[ "$point_total" =~ ^[0-9]+$ ]] && [[ "$point_missed" =~ ^[0-9]+$ ]] && [ "$point_total" -gt 0 ]; then
  if [ "$point_missed" -eq 0 ]; then
    check pass "every cover point hit ($point_total)"
  else
    check fail "cover_points: $point_missed of $point_total missed"
  fi
else
  check fail "cover point list could not be checked"
fi

echo "Annotated sources: $build/annotated"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
