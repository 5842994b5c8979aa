#!/usr/bin/env bash
# Runs every formal proof and prints one PASS or FAIL line per proof
set -u

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
build="${BUILD_DIR:-$root/build/formal}"
limit="${PROOF_TIMEOUT:-600}"

# Proof list: sby file and task (empty for a file without tasks)
proofs=(
  "itb_fifo.sby depth2"
  "itb_fifo.sby depth3"
  "itb_fifo.sby depth4"
  "itb_skid.sby"
  "itb_rdma_track.sby"
  "itb_rdma.sby"
  "itb_rdma_route.sby route"
  "itb_rdma_route.sby fields"
  "itb_wdma_track.sby"
  "itb_wdma.sby counts"
  "itb_wdma.sby jobs"
  "itb_sched.sby legal"
  "itb_sched.sby progress"
  "itb_rot.sby"
)

mkdir -p "$build"
cd "$here" || exit 1

passed=0
failed=0

for proof in "${proofs[@]}"; do
  read -r file task <<<"$proof"
  name="${file%.sby}${task:+_$task}"
  start=$SECONDS

  # A time-out, an error or an undecided proof is a failure, so only sby's PASS counts.
  timeout "$limit" sby -f -d "$build/$name" "$file" ${task:+"$task"} >"$build/$name.log" 2>&1
  status=$?
  if [ "$status" -eq 0 ] && grep -q "DONE (PASS" "$build/$name.log"; then
    result=PASS
    passed=$((passed + 1))
  else
    result=FAIL
    failed=$((failed + 1))
  fi
  printf '%s %s (%ds)\n' "$result" "$name" "$((SECONDS - start))"
done

# Concurrent copies of the properties under random stimulus in Verilator
start=$SECONDS
sva="$build/sva"
mkdir -p "$sva"
if (cd "$root" && verilator --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT \
  --top-module tb_formal_sva -f "$here/sva.f" -Mdir "$sva/obj" -j 2 -o tb_formal_sva) \
  >"$sva/build.log" 2>&1 &&
  timeout "$limit" "$sva/obj/tb_formal_sva" >"$sva/run.log" 2>&1 &&
  grep -q "cycles done" "$sva/run.log" && ! grep -q "%Error" "$sva/run.log"; then
  result=PASS
  passed=$((passed + 1))
else
  result=FAIL
  failed=$((failed + 1))
fi
printf '%s tb_formal_sva (%ds)\n' "$result" "$((SECONDS - start))"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
