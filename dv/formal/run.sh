#!/usr/bin/env bash
# Runs every formal proof and prints one PASS or FAIL line per proof
set -u

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
build="${BUILD_DIR:-$root/build/formal}"
jobs="${JOBS:-$(nproc)}"
limit="${PROOF_TIMEOUT:-2400}"

# Proof list, longest first: sby file and task (empty for a file without tasks).
# Each sby file carries its own time box, and the outer limit only catches a hung tool.
proofs=(
  "itb_sched.sby progress"
  "itb_sched.sby cap"
  "itb_wdma_track.sby"
  "itb_wdma.sby counts"
  "itb_rdma_route.sby fields"
  "itb_wdma.sby jobs"
  "itb_rdma_track.sby"
  "itb_rot.sby"
  "itb_qos.sby"
  "itb_sched.sby legal"
  "itb_rdma.sby"
  "itb_rdma_route.sby route"
  "itb_head_fifo.sby depth8"
  "itb_fifo.sby depth4"
  "itb_fifo.sby depth3"
  "itb_fifo.sby depth2"
  "itb_head_fifo.sby depth4"
  "itb_head_fifo.sby depth2"
  "itb_skid.sby"
)

mkdir -p "$build"

# Tree fingerprint as in dv/run_tests.sh, so that the mutants can take the verdicts of this run
tree=$(cd "$root" && find rtl dv -type f ! -name '*.pyc' | LC_ALL=C sort | xargs md5sum | md5sum | cut -d' ' -f1)
rm -f "$build/tree.txt"
cd "$here" || exit 1

pool() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
}

# A time-out, an error or an undecided proof is a failure, so only sby's PASS counts
prove() {
  local file=$1 task=$2 name=$3 start=$SECONDS result=FAIL note=''
  timeout "$limit" sby -f -d "$build/$name" "$file" ${task:+"$task"} >"$build/$name.log" 2>&1
  if [ $? -eq 0 ] && grep -q "DONE (PASS" "$build/$name.log"; then
    result=PASS
  elif grep -q "DONE (TIMEOUT" "$build/$name.log"; then
    note=", time box reached"
  fi
  echo "$result $name ($((SECONDS - start)) s$note)" >"$build/$name.verdict"
}

# Concurrent copies of the properties under random stimulus in Verilator
sva_run() {
  local sva=$build/sva start=$SECONDS result=FAIL
  mkdir -p "$sva"
  if (cd "$root" && verilator --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT \
    --top-module tb_formal_sva -f "$here/sva.f" -Mdir "$sva/obj" -j 2 -o tb_formal_sva) \
    >"$sva/build.log" 2>&1 &&
    timeout "$limit" "$sva/obj/tb_formal_sva" >"$sva/run.log" 2>&1 &&
    grep -q "cycles done" "$sva/run.log" && ! grep -q "%Error" "$sva/run.log"; then
    result=PASS
  fi
  echo "$result tb_formal_sva ($((SECONDS - start)) s)" >"$build/tb_formal_sva.verdict"
}

rm -f "$build"/*.verdict
names=()
for proof in "${proofs[@]}"; do
  read -r file task <<<"$proof"
  name="${file%.sby}${task:+_$task}"
  names+=("$name")
  pool
  prove "$file" "${task:-}" "$name" &
  # The Verilator copy goes in after the longest proofs
  if [ "${#names[@]}" -eq 2 ]; then
    pool
    sva_run &
  fi
done
wait
names+=(tb_formal_sva)

# Verdicts in list order
passed=0
failed=0
for name in "${names[@]}"; do
  if [ -s "$build/$name.verdict" ]; then
    verdict=$(cat "$build/$name.verdict")
  else
    verdict="FAIL $name (no verdict)"
  fi
  echo "$verdict"
  if [ "${verdict%% *}" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "$tree" >"$build/tree.txt"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
