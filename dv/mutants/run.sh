#!/usr/bin/env bash
# Runs mutant rows, each on its own copy of the tree under build/mutants/<id>.
set -u

usage() {
  echo "usage: $0 [-t table] [-r] all | ID..." >&2
  echo "  -r  write each verdict into the status column of the table" >&2
  exit 2
}

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=dv/mutants/mutants.tsv
record=0
while getopts "t:r" opt; do
  case $opt in
    t) table=$OPTARG ;;
    r) record=1 ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
[ $# -ge 1 ] || usage

work=build/mutants
tests=$root/build/test
formal=$root/build/formal
jobs=${JOBS:-1}
parallel=${MUTANT_PARALLEL:-$(($(nproc) / jobs))}
[ "$parallel" -ge 1 ] || parallel=1
timeout_s=${MUTANT_TIMEOUT:-900}
eqy_timeout_s=${MUTANT_EQY_TIMEOUT:-$timeout_s}
proof_timeout_s=${MUTANT_PROOF_TIMEOUT:-600}

# The project's own Verilator flags and bench build, so that a row starts from the objects of make test
eval "$(grep -E '^(vflags|top_files)=' dv/run_tests.sh)"
eval "$(sed -n '/^build_bench() {$/,/^}$/p' dv/run_tests.sh)"
[ "${#vflags[@]}" -gt 0 ] && [ "${#top_files[@]}" -gt 0 ] && declare -f build_bench >/dev/null ||
  { echo "no vflags, top_files or build_bench in dv/run_tests.sh" >&2; exit 2; }

# Table rows
declare -A row_unit row_file row_old row_new row_test row_status
ids=()
while IFS=$'\t' read -r id unit file old new _ _ test status; do
  [ "$id" = id ] && continue
  row_unit[$id]=$unit
  row_file[$id]=$file
  row_old[$id]=$old
  row_new[$id]=$new
  row_test[$id]=$test
  row_status[$id]=$status
  if [ "$1" = all ]; then ids+=("$id"); fi
done <"$table"
if [ "$1" != all ]; then
  for id in "$@"; do
    [ -n "${row_file[$id]:-}" ] || { echo "no row $id in $table" >&2; exit 2; }
    ids+=("$id")
  done
fi

target_of() {
  case $1 in
    unit_*) echo "${1#unit_}" ;;
    eqy | miter | sby:*) echo proof ;;
    formal:*) echo formal ;;
    *) echo top ;;
  esac
}

# Object folder of a target, at the same place in every tree as in dv/run_tests.sh
obj_of() {
  case $1 in
    top) echo build/test/top ;;
    *) echo "build/test/unit_$1" ;;
  esac
}

# Copy of the tree, with the row's line replaced when one is given
make_tree() {
  local dir=$1 file=${2:-} old=${3:-} new=${4:-}
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -a "$source"/rtl "$source"/dv "$dir"/
  [ -n "$file" ] || return 0
  local count
  count=$(OLD=$old awk 'BEGIN { o = ENVIRON["OLD"] }
    { s = $0; while ((i = index(s, o)) > 0) { n++; s = substr(s, i + length(o)) } }
    END { print n + 0 }' "$dir/$file")
  [ "$count" = 1 ] || return 1
  OLD=$old NEW=$new awk 'BEGIN { o = ENVIRON["OLD"]; n = ENVIRON["NEW"] }
    { i = index($0, o); if (i) $0 = substr($0, 1, i - 1) n substr($0, i + length(o)); print }' \
    "$dir/$file" >"$dir/$file.new" && mv "$dir/$file.new" "$dir/$file"
}

# Build of one target in a tree. The objects of the base tree (or of the last make test for
# the base itself) are copied in first, so only the generated files that change are compiled.
build() {
  local dir=$1 target=$2 seed=$3 obj
  obj=$(obj_of "$target")
  if [ -d "$seed/$obj" ] && [ ! -d "$dir/$obj" ]; then
    mkdir -p "$(dirname "$dir/$obj")"
    cp -a "$seed/$obj" "$dir/$obj"
  fi
  (
    cd "$dir" || exit 1
    if [ "$target" = top ]; then
      build_bench "$obj" tb_itb_top "$jobs" "${top_files[@]}"
    else
      build_bench "$obj" "tb_itb_$target" "$jobs" -f "dv/unit/$target/files.f"
    fi
  ) >"$dir/build_$target.log" 2>&1
}

# Runs one test in a built tree and prints its verdict and the check that failed
run_test() {
  local dir=$1 test=$2 log=$3 rc
  local -a command
  if [ "$(target_of "$test")" = top ]; then
    local name=${test%_s*} seed=${test##*_s} args
    args=$(awk -v n="$name" -v s="$seed" '$1 == n && $2 == s { $1 = ""; $2 = ""; print; exit }' dv/tests.list)
    # shellcheck disable=SC2206
    command=("$dir/$(obj_of top)/Vtb_itb_top" +verilator+rand+reset+2 +verilator+seed+"$seed" +TEST="$name" +SEED="$seed" $args)
  else
    command=("$dir/$(obj_of "${test#unit_}")/Vtb_itb_${test#unit_}" +verilator+rand+reset+2 +verilator+seed+1)
  fi
  command+=(+verilator+coverage+file+/dev/null)
  timeout "$timeout_s" "${command[@]}" >"$log" 2>&1
  rc=$?
  if [ "$rc" -eq 124 ]; then
    echo "TIMEOUT"
    return
  fi
  if [ "$rc" -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log"; then
    echo "PASSED"
    return
  fi

  # The first failure in the log names the check
  local first
  first=$(grep -m1 -E "Assertion failed in|^ERROR|TEST FAILED" "$log")
  case $first in
    *watchdog* | *"(timeout)"* | *"timeout after"*)
      echo "FAILED watchdog" ;;
    *"Assertion failed in"*)
      local name
      name=$(sed 's/.*Assertion failed in //; s/:.*//' <<<"$first" | awk -F. '{print $NF}')
      case $name in
        unnamedblk*) echo "FAILED check: $(sed 's/.*Assertion failed in [^:]*: //' <<<"$first" | cut -c1-90)" ;;
        *) echo "FAILED assertion $name" ;;
      esac
      ;;
    ?*) echo "FAILED check: $(sed 's/^ERROR \[[0-9]*\] //; s/^ERROR:\{0,1\} //' <<<"$first" | cut -c1-90)" ;;
    *) echo "UNCLEAR exit $rc" ;;
  esac
}

# One proof of dv/formal (formal:<sby file>[:<task>]) on a tree. It kills a row when
# SymbiYosys finds a failing assertion, and a time-out or an error is no verdict.
run_formal() {
  local dir=$1 test=$2 log=$3 spec file task
  spec=${test#formal:}
  file=${spec%%:*}
  task=${spec#"$file"}
  task=${task#:}
  rm -rf "$dir/build/formal/$file${task:+_$task}"
  mkdir -p "$dir/build/formal"
  (cd "$dir/dv/formal" && timeout "$proof_timeout_s" sby -f -d "$dir/build/formal/$file${task:+_$task}" \
    "$file.sby" ${task:+"$task"}) >"$log" 2>&1
  if grep -q "DONE (PASS" "$log"; then
    echo "PASSED"
  elif grep -q "DONE (FAIL" "$log"; then
    # The failing assertion by the expression on its line, which moves less than the line
    local place line
    place=$(grep -m1 -o "Assert failed in [^ ]* [^ ]*" "$log" | awk '{print $NF}')
    line=${place#*:}
    line=${line%%.*}
    echo "FAILED assertion $(sed -n "${line}p" "$dir/dv/formal/${place%%:*}" 2>/dev/null |
      sed -E 's/^ *assert *\((.*)\); *$/\1/')"
  elif grep -q "DONE (TIMEOUT" "$log"; then
    echo "TIMEOUT"
  else
    echo "UNCLEAR sby gave no verdict"
  fi
}

# A pass of make formal on this same tree stands for the proof without mutants
formal_passed() {
  local spec=${1#formal:} name
  name=${spec%%:*}
  [ "$spec" = "$name" ] || name=${name}_${spec#*:}
  [ "$(cat "$formal/tree.txt" 2>/dev/null)" = "$(cd "$source" && tree_hash)" ] &&
    [ "$(cut -d' ' -f1-2 "$formal/$name.verdict" 2>/dev/null)" = "PASS $name" ]
}

# Tree without mutants: every test named in the rows must pass on it
base_job() {
  local target=$1 dir=$work/base test
  if [ "$target" = formal ]; then
    : >"$dir/verdict_formal"
    for test in $(for id in "${ids[@]}"; do echo "${row_test[$id]}"; done | tr ' ' '\n' | sort -u); do
      [ "$(target_of "$test")" = formal ] || continue
      if formal_passed "$test"; then
        echo "$test PASSED" >>"$dir/verdict_formal"
        continue
      fi
      echo "$test $(run_formal "$dir" "$test" "$dir/${test//:/_}.log")" >>"$dir/verdict_formal"
    done
    return
  fi
  if ! build "$dir" "$target" "$root"; then
    echo "NOBUILD" >"$dir/verdict_$target"
    return
  fi
  : >"$dir/verdict_$target"
  for test in $(for id in "${ids[@]}"; do echo "${row_test[$id]}"; done | tr ' ' '\n' | sort -u); do
    [ "$(target_of "$test")" = "$target" ] || continue
    echo "$test $(run_test "$dir" "$test" "$dir/$test.log")" >>"$dir/verdict_$target"
  done
}

base_verdict() {
  if [ "$from_tests" = 1 ] && [ "$(target_of "$1")" != formal ]; then
    awk -v t="$1" '$2 == t { print ($1 == "PASS") ? "PASSED" : "FAILED"; exit }' "$tests/results.txt"
    return
  fi
  awk -v t="$1" '$1 == t { $1 = ""; sub(/^ /, ""); print }' "$work/base/verdict_$(target_of "$1")" 2>/dev/null
}

# The row's tests in order, until one kills it. A test that fails without the mutant cannot judge it.
row_job() {
  local id=$1 dir=$work/$1 test target verdict start build_s=0 run_s=0
  if ! make_tree "$dir" "${row_file[$id]}" "${row_old[$id]}" "${row_new[$id]}"; then
    echo "- GONE" >"$dir/verdicts"
    echo "0 0" >"$dir/seconds"
    return
  fi
  : >"$dir/verdicts"
  for test in ${row_test[$id]}; do
    target=$(target_of "$test")

    # A row whose test is eqy or a SymbiYosys miter is judged by the proof alone
    if [ "$target" = proof ]; then
      start=$(date +%s)
      if [ "$test" = eqy ]; then
        equiv_job "$id" "$proof_timeout_s"
      elif [ "$test" = miter ]; then
        miter_job "$id"
      else
        sby_job "$id" "${test#sby:}"
      fi
      run_s=$((run_s + $(date +%s) - start))
      case $(cat "$dir/equiv/verdict") in
        EQUIVALENT) echo "$test PROVED" >>"$dir/verdicts" ;;
        *) echo "$test $(cat "$dir/equiv/verdict")" >>"$dir/verdicts" ;;
      esac
      continue
    fi

    if [ "$(base_verdict "$test")" != PASSED ]; then
      echo "$test UNJUDGED" >>"$dir/verdicts"
      continue
    fi
    if [ "$target" = formal ]; then
      start=$(date +%s)
      verdict=$(run_formal "$dir" "$test" "$dir/${test//:/_}.log")
      run_s=$((run_s + $(date +%s) - start))
      echo "$test $verdict" >>"$dir/verdicts"
      [ "${verdict%% *}" = FAILED ] && break
      continue
    fi
    start=$(date +%s)
    if ! build "$dir" "$target" "$base"; then
      echo "$test NOBUILD" >>"$dir/verdicts"
      break
    fi
    build_s=$((build_s + $(date +%s) - start))
    start=$(date +%s)
    verdict=$(run_test "$dir" "$test" "$dir/$test.log")
    run_s=$((run_s + $(date +%s) - start))
    echo "$test $verdict" >>"$dir/verdicts"
    [ "${verdict%% *}" = FAILED ] && break
  done
  echo "$build_s $run_s" >"$dir/seconds"

  # A killed or proved row keeps its logs only
  if grep -q "^[^ ]* \(FAILED\|PROVED\)" "$dir/verdicts"; then
    rm -rf "$dir/build" "$dir/rtl" "$dir/dv" "$dir/equiv/gold" "$dir/equiv/gate"
  fi
}

# Status column from build/mutants/status.tsv
record_table() {
  awk -F'\t' -v OFS='\t' 'NR == FNR { s[$1] = $2; next } FNR > 1 && ($1 in s) { $9 = s[$1] } { print }' \
    "$work/status.tsv" "$table" >"$work/table.new" && mv "$work/table.new" "$table"
}

pool() {
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do wait -n; done
}

# Equivalence of the mutated module with the original, read without assertions
equiv_job() {
  local id=$1 limit=${2:-$eqy_timeout_s} dir=$work/$1/equiv file=${row_file[$1]} top side unit sources
  top=$(basename "$file" .sv)
  unit=${row_unit[$id]}
  rm -rf "$dir"
  mkdir -p "$dir"
  make_tree "$dir/gold"
  if ! make_tree "$dir/gate" "$file" "${row_old[$id]}" "${row_new[$id]}"; then
    echo "GONE" >"$dir/verdict"
    return
  fi
  {
    for side in gold gate; do
      echo "[$side]"
      sources=$(cd "$dir/$side" && printf "%s\n" rtl/common/itb_pkg.sv rtl/common/*.sv rtl/macros/*.sv rtl/units/"$unit"*.sv |
        awk -v side="$side" '!seen[$0]++ { printf "%s/%s ", side, $0 }')
      echo "read_slang -D SYNTHESIS --top $top $sources"
      echo "prep -top $top"
      echo "memory_map"
      echo "opt_clean"
      echo
    done
    printf '[strategy sat]\nuse sat\ndepth 5\n\n'
    printf '[strategy sby]\nuse sby\ndepth 10\nengine smtbmc bitwuzla\n'
  } >"$dir/$id.eqy"
  if (cd "$dir" && timeout "$limit" eqy -f -j "$jobs" "$id.eqy" >eqy.log 2>&1); then
    echo "EQUIVALENT" >"$dir/verdict"
  elif grep -q "Failed to prove equivalence of partition" "$dir/eqy.log"; then
    echo "DIFFERENT $(grep -m1 "Failed to prove equivalence of partition" "$dir/eqy.log" | awk '{print $NF}')" \
      >"$dir/verdict"
  else
    echo "UNPROVEN" >"$dir/verdict"
  fi
}

# SymbiYosys miter of a row: the original module (gold.sv) and the mutated one, renamed
# with _gate (gate.sv), side by side from a common state, in dv/mutants/proofs/<name>.sby,
# with the common files and macro models beside them.
# The miter states what must match and any contract of the callers it assumes.
sby_job() {
  local id=$1 name=$2 dir=$work/$1/equiv file=${row_file[$1]} top
  top=$(basename "$file" .sv)
  rm -rf "$dir"
  mkdir -p "$dir"
  if ! make_tree "$dir/tree" "$file" "${row_old[$id]}" "${row_new[$id]}"; then
    echo "GONE" >"$dir/verdict"
    return
  fi
  cp "$source"/rtl/common/*.sv "$source"/rtl/macros/*.sv "$dir/"
  cp "$source/$file" "$dir/gold.sv"
  sed -E "s/^module $top( |\$)/module ${top}_gate\1/" "$dir/tree/$file" >"$dir/gate.sv"
  rm -rf "$dir/tree"
  cp "$source/dv/mutants/proofs/$name".* "$source/dv/mutants/proofs/${name}_"* "$dir/" 2>/dev/null
  if [ ! -e "$dir/$name.sby" ]; then
    echo "UNPROVEN" >"$dir/verdict"
    return
  fi
  if (cd "$dir" && timeout "$proof_timeout_s" sby -f "$name.sby" >sby.log 2>&1); then
    echo "EQUIVALENT" >"$dir/verdict"
  elif grep -q "DONE (FAIL" "$dir/sby.log"; then
    echo "DIFFERENT $(grep -m1 "failed assertion" "$dir/sby.log" | awk '{print $NF}')" >"$dir/verdict"
  else
    echo "UNPROVEN" >"$dir/verdict"
  fi
}

# Miter of the row's module and its mutated copy, written by miter.py, which asks that
# every register and output stay the same in both from a common state. SymbiYosys proves
# it by k-induction (depth 2), so a pass shows the copies equal from any common state.
miter_job() {
  local id=$1 dir=$work/$1/equiv file=${row_file[$1]} top unit name src=$root/$source
  local -a files
  top=$(basename "$file" .sv)
  unit=${row_unit[$id]}
  rm -rf "$dir"
  mkdir -p "$dir"
  if ! make_tree "$dir/tree" "$file" "${row_old[$id]}" "${row_new[$id]}"; then
    echo "GONE" >"$dir/verdict"
    return
  fi
  sed -E "s/^module $top( |\$)/module ${top}_gate\1/" "$dir/tree/$file" >"$dir/gate.sv"
  rm -rf "$dir/tree"
  mapfile -t files < <(cd "$source" && printf "%s\n" rtl/common/itb_pkg.sv rtl/common/*.sv rtl/macros/*.sv \
    rtl/units/"$unit"*.sv | awk '!seen[$0]++')
  (
    cd "$dir" || exit 1
    echo "read_slang -D SYNTHESIS --top $top ${files[*]/#/$src/}" >gold.ys
    printf 'prep -flatten -top %s\nmemory_map\nopt_clean\nwrite_json gold.json\n' "$top" >>gold.ys
    timeout "$proof_timeout_s" yosys -q -l gold.log gold.ys >/dev/null 2>&1 &&
      python3 "$src/dv/mutants/miter.py" --json gold.json --top "$top" --out miter.sv >miter.log 2>&1
  ) || { echo "UNPROVEN" >"$dir/verdict"; return; }
  {
    printf '[options]\nmode prove\ndepth 2\n\n[engines]\nsmtbmc bitwuzla\n\n[script]\n'
    echo "read_slang -D SYNTHESIS --top itb_mut_miter $(for name in "${files[@]}"; do basename "$name"; done |
      tr '\n' ' ')gate.sv miter.sv"
    printf 'prep -top itb_mut_miter\n\n[files]\n'
    for name in "${files[@]}"; do echo "$src/$name"; done
    printf 'gate.sv\nmiter.sv\n'
  } >"$dir/miter.sby"
  if (cd "$dir" && timeout "$proof_timeout_s" sby -f miter.sby >sby.log 2>&1); then
    echo "EQUIVALENT" >"$dir/verdict"
  elif grep -q "DONE (FAIL" "$dir/sby.log"; then
    echo "DIFFERENT $(grep -m1 "failed assertion" "$dir/sby.log" | awk '{print $NF}')" >"$dir/verdict"
  else
    echo "UNPROVEN" >"$dir/verdict"
  fi
}

# One snapshot of the tree, so that edits made during the run reach no row
mkdir -p "$work"
started=$(date +%s)
source=$work/source
rm -rf "$source"
mkdir -p "$source"
cp -a rtl dv "$source"/

# Trees without mutants. When make test ran on this same tree, its objects and
# verdicts stand for them, and otherwise they are built and run here first.
tree_hash() {
  find rtl dv -type f ! -name '*.pyc' | LC_ALL=C sort | xargs md5sum | md5sum | cut -d' ' -f1
}
from_tests=0
base=$work/base
if [ "$(cat "$tests/tree.txt" 2>/dev/null)" = "$(cd "$source" && tree_hash) all" ] &&
  [ -e "$tests/all.done" ]; then
  from_tests=1
  base=$root
  echo "base verdicts and objects from make test in build/test"
  # make test runs no proof, so the proofs that rows name run on a base tree here
  if for id in "${ids[@]}"; do for test in ${row_test[$id]}; do target_of "$test"; done; done |
    grep -qx formal; then
    make_tree "$work/base"
    base_job formal
  fi
else
  start=$(date +%s)
  make_tree "$work/base"
  targets=$(for id in "${ids[@]}"; do for test in ${row_test[$id]}; do target_of "$test"; done; done |
    grep -vx proof | sort -u)
  for target in $targets; do
    pool
    base_job "$target" &
  done
  wait
  echo "base builds and tests $(($(date +%s) - start)) s"
fi

# Rows judged by a proof start first, because the longest row is one of them and would
# otherwise be left running alone at the end
mapfile -t order < <(for id in "${ids[@]}"; do
  case ${row_test[$id]%% *} in eqy | miter | sby:*) echo "$id" ;; esac
done; for id in "${ids[@]}"; do
  case ${row_test[$id]%% *} in eqy | miter | sby:*) ;; *) echo "$id" ;; esac
done)
for id in "${order[@]}"; do
  pool
  row_job "$id" &
done
wait

# Survivors go to eqy, and one that is equivalent is no test gap. Rows already waived or shown
# equivalent by a check, with the reason in their status, skip it.
for id in "${ids[@]}"; do
  grep -qv " PASSED$" "$work/$id/verdicts" && continue
  [ -e "$work/$id/equiv/verdict" ] && continue
  case ${row_status[$id]%%,*} in waived | equivalent) continue ;; esac
  pool
  equiv_job "$id" &
done
wait

# Verdicts
passed=0
failed=0
declare -A status count
for id in "${ids[@]}"; do
  verdicts=$work/$id/verdicts
  read -r build_s run_s <"$work/$id/seconds" 2>/dev/null || { build_s=0; run_s=0; }
  killer=$(awk '$2 == "FAILED" { print; exit }' "$verdicts")
  if grep -q " GONE$" "$verdicts"; then
    word=GONE; status[$id]="line gone"
  elif grep -q " NOBUILD$" "$verdicts"; then
    word=NOBUILD; status[$id]="no build"
  elif grep -q "^eqy PROVED$" "$verdicts"; then
    word=PROVED; status[$id]="proved equivalent by eqy"
  elif grep -q "^miter PROVED$" "$verdicts"; then
    word=PROVED; status[$id]="proved equivalent by SymbiYosys on a miter from dv/mutants/miter.py"
  elif grep -q "^sby:[^ ]* PROVED$" "$verdicts"; then
    word=PROVED
    status[$id]="proved equivalent by SymbiYosys, dv/mutants/proofs/$(awk '$2 == "PROVED" { print substr($1, 5); exit }' "$verdicts").sby"
  elif [ -n "$killer" ]; then
    word=KILLED; status[$id]="killed by $(cut -d' ' -f3- <<<"$killer") in ${killer%% *}"
  elif grep -q " UNJUDGED$" "$verdicts"; then
    word=UNJUDGED; status[$id]="unjudged, $(awk '$2 == "UNJUDGED" { print $1; exit }' "$verdicts") fails without the mutant"
  elif grep -q " TIMEOUT$" "$verdicts"; then
    word=TIMEOUT; status[$id]="timed out after $timeout_s s, no kill"
  elif grep -q " UNCLEAR" "$verdicts"; then
    word=UNCLEAR; status[$id]="unclear, $(awk '$2 == "UNCLEAR" { $1 = $2 = ""; print; exit }' "$verdicts")"
  else
    equiv=$(cat "$work/$id/equiv/verdict" 2>/dev/null)
    case $equiv in
      EQUIVALENT) word=EQUIV; status[$id]="survived, proved equivalent by eqy" ;;
      DIFFERENT*) word=SURVIVED; status[$id]="survived, eqy fails on ${equiv#DIFFERENT }" ;;
      *) word=SURVIVED; status[$id]="survived, eqy gives no answer" ;;
    esac
    case ${row_status[$id]%%,*} in
      waived) word=WAIVED; status[$id]=${row_status[$id]} ;;
      equivalent) word=EQUIV; status[$id]=${row_status[$id]} ;;
    esac
  fi
  count[$word]=$((${count[$word]:-0} + 1))
  case $word in
    KILLED | PROVED) passed=$((passed + 1)) ;;
    GONE | NOBUILD | EQUIV | WAIVED) ;;
    *) failed=$((failed + 1)) ;;
  esac
  printf '%-8s %s %-12s %-28s build %4s s, run %4s s  %s\n' "$word" "$id" "${row_unit[$id]}" "${row_test[$id]// /,}" \
    "$build_s" "$run_s" "${status[$id]}"
done

if [ "$record" -eq 1 ]; then
  for id in "${ids[@]}"; do echo "$id"$'\t'"${status[$id]}"; done >"$work/status.tsv"
  record_table
fi

echo "total $(($(date +%s) - started)) s"
echo "rows ${#ids[@]}: killed ${count[KILLED]:-0}, proved ${count[PROVED]:-0}," \
  "shown equivalent by assertion ${count[EQUIV]:-0}, waived ${count[WAIVED]:-0}," \
  "survived ${count[SURVIVED]:-0}, other $((${#ids[@]} - ${count[KILLED]:-0} - ${count[PROVED]:-0} -
    ${count[EQUIV]:-0} - ${count[WAIVED]:-0} - ${count[SURVIVED]:-0}))"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
