#!/usr/bin/env bash
# Top-level tests with job dumps, checked by the NumPy model and ffmpeg
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
build=${NUMPY_BUILD:-build/numpy}
binary=${TB_BINARY:-}
jobs=${JOBS:-$(nproc)}
timeout_s=${TEST_TIMEOUT:-600}
mapfile -t tests < <(grep -v '^#' dv/model/dumped.list)
mkdir -p "$build"
kinds=$build/kinds.txt
: >"$kinds"
passed=0
failed=0

verdict() {
  echo "$1 $2${3:+ $3}"
  case "$2" in tool-* | build) echo "$1 model_$2" >>"$kinds" ;; esac
  if [ "$1" = PASS ]; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
}

# Tools the checks need
for tool in python3 ffmpeg; do
  if command -v "$tool" >/dev/null; then verdict PASS "tool-$tool"; else verdict FAIL "tool-$tool" "not installed"; fi
done
if python3 -c "import numpy" 2>/dev/null; then verdict PASS tool-numpy; else verdict FAIL tool-numpy "not installed"; fi

# Testbench build, unless one is given or the dumps are
if [ -n "${DUMPS_GIVEN:-}" ]; then
  :
elif [ -z "$binary" ]; then
  binary=$build/top/Vtb_itb_top
  if ! verilator --binary --assert --timing -O2 -Wno-fatal -j "$jobs" --x-assign unique --x-initial unique \
    -f rtl/itb.f -f rtl/itb_macros.f -f dv/tb/files.f --top-module tb_itb_top -Mdir "$build/top" \
    >"$build/top.build.log" 2>&1; then
    verdict FAIL build "see $build/top.build.log"
    echo "$passed passed, $failed failed"
    exit 1
  fi
fi

# Simulations, each dumping its completed jobs. A test goes on past a scoreboard
# error so that the model still judges the jobs after it. With DUMPS_GIVEN set,
# make test has already run these tests into the dump folder and judged them.
dumps=$build/dumps
if [ -z "${DUMPS_GIVEN:-}" ]; then
  rm -rf "$dumps"
  mkdir -p "$dumps"
fi
for line in "${tests[@]}"; do
  [ -n "${DUMPS_GIVEN:-}" ] && break
  read -r name seed <<<"$line"
  [ -n "$seed" ] || seed=$(awk -v t="$name" '$1 == t { print $2; exit }' dv/tests.list)
  if [ -z "$seed" ]; then
    echo "FAIL run_$name not in dv/tests.list" >"$build/run_$name.verdict"
    continue
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  (
    log=$build/${name}_s$seed.log
    if timeout "$timeout_s" "$binary" +verilator+rand+reset+2 +verilator+seed+"$seed" +TEST="$name" +SEED="$seed" \
      +MAX_ERRORS=100 +DUMP_DIR="$dumps" >"$log" 2>&1 && grep -q "TEST PASSED" "$log"; then
      echo "PASS run_${name}_s$seed" >"$build/run_${name}_s$seed.verdict"
    else
      echo "FAIL run_${name}_s$seed see $log" >"$build/run_${name}_s$seed.verdict"
    fi
  ) &
done
wait
for line in "${tests[@]}"; do
  [ -n "${DUMPS_GIVEN:-}" ] && break
  read -r name seed <<<"$line"
  [ -n "$seed" ] || seed=$(awk -v t="$name" '$1 == t { print $2; exit }' dv/tests.list)
  verdict_file=$build/run_${name}_s$seed.verdict
  [ -n "$seed" ] || verdict_file=$build/run_$name.verdict
  read -r result label rest <"$verdict_file"
  verdict "$result" "$label" "$rest"
done

# Model and ffmpeg checks over every dumped job
rm -f "$build/kinds.checks.txt"
python3 dv/model/check_dumps.py --no-summary --kinds "$build/kinds.checks.txt" "$dumps" >"$build/checks.txt"
status=$?
grep -v '^PASS ' "$build/checks.txt"
echo "Jobs judged per kind of check (a failing job has its own line):"
sed 's/^/  /' "$build/kinds.checks.txt" 2>/dev/null
passed=$((passed + $(grep -c '^PASS' "$build/checks.txt")))
failed=$((failed + $(grep -c '^FAIL' "$build/checks.txt")))
if [ "$status" -gt 1 ] || [ ! -s "$build/kinds.checks.txt" ]; then
  verdict FAIL checks "check_dumps.py stopped with status $status"
  echo "FAIL model_checks" >>"$kinds"
else
  cat "$build/kinds.checks.txt" >>"$kinds"
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
