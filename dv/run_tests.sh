#!/usr/bin/env bash
# Builds and runs the unit benches and the top-level tests, one line per test and a closing count.
# The build carries assertions and coverage, and make coverage reads the data of a full run.
set -u
mode=${1:-all}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
build=build/test
mkdir -p "$build"
jobs=${JOBS:-$(nproc)}
# Wall-clock limit for a hung binary only, since the testbench's cycle watchdog ends a stuck
# test. tile_bound_serial_wide takes about 400 CPU s, so this leaves room on two shared cores.
timeout_s=${TEST_TIMEOUT:-1800}
vflags=(--cc --exe --timing --assert -O2 -Wno-fatal --x-assign unique --x-initial unique --coverage-line --coverage-user)
top_files=(-f rtl/itb.f -f rtl/itb_macros.f -f dv/tb/files.f dv/coverage/itb_cover_points.sv)
known=$(grep -v '^#' dv/known_failures.list 2>/dev/null | awk '{print $1}')
results=$build/results.txt
seconds=$build/seconds.txt
cov=$build/cov-$mode
: >"$results"
: >"$seconds"
rm -rf "$cov" "$build"/*.done
mkdir -p "$cov"

is_known() { grep -Fqx -- "$1" <<<"$known"; }

# Tree fingerprint, so that make coverage and the mutants know whether this run is current
tree_hash() {
  find rtl dv -type f ! -name '*.pyc' | LC_ALL=C sort | xargs md5sum | md5sum | cut -d' ' -f1
}

# Run one binary into its own coverage file; pass needs exit 0, "TEST PASSED" and no "TEST FAILED".
# Each CHECK-PASS or CHECK-FAIL line of the log becomes a result <run>.<check> of its own.
run_one() {
  local name=$1 log=$2 start=$SECONDS
  shift 2
  if timeout "$timeout_s" "$@" +verilator+coverage+file+"$cov/$name.dat" >"$log" 2>&1 &&
    grep -q "TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log"; then
    echo "PASS $name" >>"$results"
    echo "pass $name" >>"$cov/runs.txt"
  else
    echo "FAIL $name" >>"$results"
    echo "fail $name" >>"$cov/runs.txt"
  fi
  sed -n "s/^CHECK-\(PASS\|FAIL\) \([A-Za-z0-9_]*\)/\1 $name.\2/p" "$log" >>"$results"
  echo "$name $((SECONDS - start))" >>"$seconds"
  grep -h "^PERF " "$log" >>"$build/perf.txt" 2>/dev/null || true
}

pool() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
}

# Verilator build of one testbench with the coverage main, in dv/build.sh's object folder.
# The top-level model's hot code is compiled at -O2 instead of Verilator's -Os, which runs
# its tests about a tenth faster for 180 CPU s more of compile. The unit benches run for
# seconds and keep -Os.
build_bench() {
  local dir=$1 top=$2 make_jobs=$3 opt=
  shift 3
  [ "$top" = tb_itb_top ] && opt=-O2
  OPT_FAST=$opt bash dv/build.sh "$dir" "$top" "$make_jobs" "${vflags[@]}" -CFLAGS -DCOV_TOP="V$top" \
    dv/coverage/tb_cov_main.cpp -o "V$top" "$@"
}

: >"$build/perf.txt"
echo "$(tree_hash) $mode" >"$build/tree.txt"

# Top-level testbench build first, because the longest chain starts with it
top_rc=$build/top.build.rc
rm -f "$top_rc"
if [ "$mode" = all ] || [ "$mode" = top ] || [ "$mode" = perf ]; then
  (
    start=$SECONDS
    build_bench "$build/top" tb_itb_top "$jobs" "${top_files[@]}" >"$build/top.build.log" 2>&1
    echo $? >"$top_rc"
    echo "top-level testbench built in $((SECONDS - start)) s"
  ) &
  top_pid=$!
fi

# Unit benches, at lower priority beside the top-level build
unit_bench() {
  local list=$1 unit dir
  unit=$(basename "$(dirname "$list")")
  dir=$build/unit_$unit
  if build_bench "$dir" "tb_itb_$unit" 2 -f "$list" >"$build/unit_$unit.build.log" 2>&1; then
    run_one "unit_$unit" "$build/unit_$unit.log" "$dir/Vtb_itb_$unit" +verilator+rand+reset+2 +verilator+seed+1
  else
    echo "FAIL unit_$unit (build)" >>"$results"
  fi
}

if [ "$mode" = all ] || [ "$mode" = unit ]; then
  for list in dv/unit/*/files.f; do
    [ -e "$list" ] || continue
    pool
    (
      renice -n 5 -p "$BASHPID" >/dev/null
      unit_bench "$list"
    ) &
  done
  while [ "$(jobs -rp | grep -vx "${top_pid:-none}" | wc -l)" -gt 0 ]; do wait -n; done
fi

# Dumped jobs judged by the NumPy model and ffmpeg, one result per kind of check. A test of
# dv/model/dumped.list dumps its jobs in its run at the seed its line names, or at its first
# seed below.
dumps=$build/numpy/dumps
dumped=$(grep -v '^#' dv/model/dumped.list)
model_checks() {
  local start=$SECONDS name seed
  while read -r name seed; do
    grep -qE "^$name ${seed:-[0-9]+}( |$)" dv/tests.list ||
      echo "FAIL run_$name${seed:+_s$seed} (not in dv/tests.list)" >>"$results"
  done <<<"$dumped"
  DUMPS_GIVEN=1 NUMPY_BUILD="$build/numpy" bash dv/model/check.sh >"$build/numpy_model.log" 2>&1
  echo "model_checks $((SECONDS - start))" >>"$seconds"
  if [ -s "$build/numpy/kinds.txt" ]; then
    cat "$build/numpy/kinds.txt" >>"$results"
  else
    echo "FAIL model_checks (no result)" >>"$results"
  fi
}

# Top-level tests, the longest first (performance, tile bound, random and cross-model tests),
# and the few longest of all ahead of them, so that none is left running alone at the end
if [ "$mode" = all ] || [ "$mode" = top ] || [ "$mode" = perf ]; then
  list=dv/tests.list
  [ "$mode" = perf ] && list=dv/perf.list
  dir=$build/top
  wait "$top_pid"
  if [ "$(cat "$top_rc" 2>/dev/null)" = 0 ]; then
    rm -rf "$dumps"
    mkdir -p "$dumps"
    declare -A dump_seed=()
    first='^(tile_bound_serial_wide |tile_bound_repeat_|perf_rt_latency_src |perf_rotate)'
    long='^(perf_|tile_bound|overlap_dirs|overlap_beside_copy |repeat_yuv_|copy_rate |poly_sweep |random_mix |src_random |src_model_cross |dst_model_cross |repeat_narrow )'
    while read -r name seed args; do
      [ -z "${name:-}" ] && continue
      case "$name" in \#*) continue ;; esac
      dump=
      if [ "$mode" != perf ]; then
        if grep -qx "$name $seed" <<<"$dumped" ||
          { [ -z "${dump_seed[$name]:-}" ] && grep -qx "$name" <<<"$dumped"; }; then
          dump=+DUMP_DIR=$root/$dumps
        fi
        dump_seed[$name]=$seed
      fi
      pool
      # shellcheck disable=SC2086
      run_one "${name}_s$seed" "$build/${name}_s$seed.log" "$dir/Vtb_itb_top" +verilator+rand+reset+2 \
        +verilator+seed+"$seed" +TEST="$name" +SEED="$seed" $args $dump &
    done < <(grep -vE '^#' "$list" | grep -E "$first"
      grep -vE '^#' "$list" | grep -E "$long" | grep -vE "$first"
      grep -vE '^#' "$list" | grep -vE "$long")
    wait
    [ "$mode" = perf ] || model_checks
  else
    echo "FAIL top (build)" >>"$results"
    [ "$mode" = perf ] || echo "FAIL model_checks (no testbench binary)" >>"$results"
    tail -30 "$build/top.build.log"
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
echo "Longest runs (seconds):"
sort -k2 -rn "$seconds" | head -n 8 | sed 's/^/  /'
echo "known failures (listed in README known issues, not counted below): $known_failed"
echo "$passed passed, $failed failed"
touch "$build/$mode.done"
[ "$failed" -eq 0 ]
