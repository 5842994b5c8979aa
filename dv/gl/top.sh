#!/usr/bin/env bash
# Top-level jobs of dv/gl/tests.list on itb_top with one unit's netlist in place of its RTL
set -u
usage="usage: $0 <unit> <netlist> <output folder> <object folder> <cell model folder> [jobs]"
[ $# -ge 5 ] || { echo "$usage" >&2; exit 2; }
unit=$1 netlist=$2 out=$3 obj=$4 cells=$5 jobs=${6:-2}
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
[ -f "$netlist" ] || { echo "no netlist $netlist" >&2; exit 1; }
grep -qx "rtl/units/$unit.sv" rtl/itb.f || { echo "$unit is not a unit of rtl/itb.f" >&2; exit 1; }
mkdir -p "$out"

# Netlist with every cell replaced by its function (dv/gl/netlist.py)
python3 dv/gl/netlist.py "$unit" "$netlist" "$out/netlist.v.new" "$cells" rtl/macros || exit 1
cmp -s "$out/netlist.v.new" "$out/netlist.v" || mv "$out/netlist.v.new" "$out/netlist.v"
rm -f "$out/netlist.v.new"

# RTL without the unit, and a top level that passes the unit no parameters, because the
# netlist was synthesized with their defaults
grep -vx "rtl/units/$unit.sv" rtl/itb.f | grep -vx rtl/itb_top.sv >"$out/rtl.f"
drop="/^  *$unit #(\$/,/^  *) u_/{s/^\(  *$unit\) #(\$/\1/;/^    *\./d;s/^\(  *\)) \(u_\)/\1\2/}"
sed -e "$drop" rtl/itb_top.sv >"$out/itb_top.sv.new"
cmp -s "$out/itb_top.sv.new" "$out/itb_top.sv" || mv "$out/itb_top.sv.new" "$out/itb_top.sv"
rm -f "$out/itb_top.sv.new"
echo "$out/itb_top.sv" >>"$out/rtl.f"

# Testbench build without coverage. Every unit builds in the same object folder, where the
# files of the testbench and the other units' RTL keep their objects. The C++ is compiled
# without optimization, because the jobs are short and -Os took four times as long.
define=GL_$(tr a-z A-Z <<<"$unit")
start=$SECONDS
vflags=(--cc --exe --main --timing --assert -O2 -Wno-fatal --x-assign unique --x-initial unique
  -CFLAGS -O0 -D"$define" -o Vtb_itb_top)
files=(-f "$out/rtl.f" -f rtl/itb_macros.f -f dv/tb/files.f "$out/netlist.v")
if ! bash dv/build.sh "$obj" tb_itb_top "$jobs" "${vflags[@]}" "${files[@]}" >"$out/build.log" 2>&1; then
  tail -30 "$out/build.log"
  echo "GL TOP FAIL $unit (build)"
  exit 1
fi
echo "$unit top-level testbench built in $((SECONDS - start)) s"

# Jobs, one line each
failed=0
: >"$out/results.txt"
while read -r name seed args; do
  [ -z "${name:-}" ] && continue
  case "$name" in \#*) continue ;; esac
  start=$SECONDS
  log=$out/${name}_s$seed.log
  # shellcheck disable=SC2086
  if "$obj/Vtb_itb_top" +verilator+rand+reset+2 +verilator+seed+"$seed" +TEST="$name" \
    +SEED="$seed" $args >"$log" 2>&1 && grep -q "TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log"; then
    result=PASS
  else
    result=FAIL
    failed=1
  fi
  echo "$result $unit ${name}_s$seed $((SECONDS - start)) s" | tee -a "$out/results.txt"
done <dv/gl/tests.list
[ "$failed" = 0 ] && echo "GL TOP PASS $unit" || echo "GL TOP FAIL $unit"
exit $failed
