#!/usr/bin/env bash
# Builds and runs the unit benches and the top-level tests, one line per test and a closing count.
set -u
mode=${1:-all}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
build=build/test
mkdir -p "$build"
jobs=${JOBS:-$(nproc)}
timeout_s=${TEST_TIMEOUT:-900}
vflags=(--cc --exe --main --timing --assert -O2 -Wno-fatal --x-assign unique --x-initial unique)
known=$(grep -v '^#' dv/known_failures.list 2>/dev/null | awk '{print $1}')
results=$build/results.txt
: >"$results"

is_known() { grep -qx "$1" <<<"$known"; }

# Run one binary; pass needs exit 0, "TEST PASSED" and no "TEST FAILED"
run_one() {
  local name=$1 log=$2
  shift 2
  if timeout "$timeout_s" "$@" >"$log" 2>&1 && grep -q "TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log"; then
    echo "PASS $name" >>"$results"
  else
    echo "FAIL $name" >>"$results"
  fi
  grep -h "^PERF " "$log" >>"$build/perf.txt" 2>/dev/null || true
}

pool() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
}

: >"$build/perf.txt"

# Top-level testbench build, in the background while the unit benches build and run
top_rc=$build/top.build.rc
rm -f "$top_rc"
if [ "$mode" = all ] || [ "$mode" = top ] || [ "$mode" = perf ]; then
  (
    start=$SECONDS
    bash dv/build.sh "$build/top" tb_itb_top "$jobs" "${vflags[@]}" -f rtl/itb.f -f rtl/itb_macros.f \
      -f dv/tb/files.f >"$build/top.build.log" 2>&1
    echo $? >"$top_rc"
    echo "top-level testbench built in $((SECONDS - start)) s"
  ) &
  top_pid=$!
fi

# Unit benches
unit_bench() {
  local list=$1 unit dir
  unit=$(basename "$(dirname "$list")")
  dir=$build/unit_$unit
  if bash dv/build.sh "$dir" "tb_itb_$unit" 2 "${vflags[@]}" -f "$list" >"$build/unit_$unit.build.log" 2>&1; then
    run_one "unit_$unit" "$build/unit_$unit.log" "$dir/Vtb_itb_$unit" +verilator+rand+reset+2 +verilator+seed+1
  else
    echo "FAIL unit_$unit (build)" >>"$results"
  fi
}

if [ "$mode" = all ] || [ "$mode" = unit ]; then
  for list in dv/unit/*/files.f; do
    [ -e "$list" ] || continue
    pool
    unit_bench "$list" &
  done
  while [ "$(jobs -rp | grep -vx "${top_pid:-none}" | wc -l)" -gt 0 ]; do wait -n; done
fi

# Top-level tests
if [ "$mode" = all ] || [ "$mode" = top ] || [ "$mode" = perf ]; then
  list=dv/tests.list
  [ "$mode" = perf ] && list=dv/perf.list
  dir=$build/top
  wait "$top_pid"
  if [ "$(cat "$top_rc" 2>/dev/null)" = 0 ]; then
    # The performance tests run longest, so they start first
    while read -r name seed args; do
      [ -z "${name:-}" ] && continue
      case "$name" in \#*) continue ;; esac
      pool
      # shellcheck disable=SC2086
      run_one "${name}_s$seed" "$build/${name}_s$seed.log" "$dir/Vtb_itb_top" +verilator+rand+reset+2 +verilator+seed+"$seed" \
        +TEST="$name" +SEED="$seed" $args &
    done < <(grep '^perf_' "$list"; grep -v '^perf_' "$list")
    wait
  else
    echo "FAIL top (build)" >>"$results"
    tail -30 "$build/top.build.log"
  fi
fi

# Dumped jobs judged by the NumPy model and ffmpeg, one result per kind of check
if [ "$mode" = all ] || [ "$mode" = top ]; then
  if [ "$(cat "$top_rc" 2>/dev/null)" = 0 ]; then
    TB_BINARY="$build/top/Vtb_itb_top" NUMPY_BUILD="$build/numpy" bash dv/model/check.sh >"$build/numpy_model.log" 2>&1
    if [ -s "$build/numpy/kinds.txt" ]; then
      cat "$build/numpy/kinds.txt" >>"$results"
    else
      echo "FAIL model_checks (no result)" >>"$results"
    fi
  else
    echo "FAIL model_checks (no testbench binary)" >>"$results"
  fi
fi

# Summary
passed=0
failed=0
known_failed=0
while read -r verdict name rest; do
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    is_known "$name" && echo "NOTE $name passes but is listed as a known failure"
  elif is_known "$name"; then
    known_failed=$((known_failed + 1))
    echo "KNOWN-FAIL $name ${rest:-}"
  else
    failed=$((failed + 1))
    echo "FAIL $name ${rest:-}"
  fi
done < <(sort -k2 "$results")
grep PASS "$results" | sort -k2 | sed 's/^/  /'
cat "$build/perf.txt"
echo "known failures (listed in README known issues, not counted below): $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
