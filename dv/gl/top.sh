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

# Cell models. Verilator does not take the UDPs of the shipped models, so the combinational
# cells come without them and the edge-triggered flops are rebuilt from their port lists.
python3 - "$cells" "$out/cells.v.new" <<'EOF' || exit 1
import glob, re, sys
cells, target = sys.argv[1:]
out = []
for name in sorted(glob.glob(cells + '/asap7sc7p5t_*_RVT_TT_*.v')):
    text = open(name).read()
    text = re.sub(r'^primitive\b.*?^endprimitive\s*$', '', text, flags=re.M | re.S)
    text = re.sub(r'^`timescale.*$', '', text, flags=re.M)
    if '_SEQ_' not in name:
        out.append(text)
        continue
    for cell, edge, inverted in re.findall(r'^module\s+(DFF([HL])Q(N?)x\w+)\s*\(', text, re.M):
        port = 'QN' if inverted else 'Q'
        value = '~D' if inverted else 'D'
        clock = 'posedge' if edge == 'H' else 'negedge'
        out.append(f'module {cell} ({port}, D, CLK);\n  output reg {port};\n  input D, CLK;\n'
                   f'  always @({clock} CLK) {port} <= {value};\nendmodule\n')
open(target, 'w').write('\n'.join(out))
EOF
cmp -s "$out/cells.v.new" "$out/cells.v" || mv "$out/cells.v.new" "$out/cells.v"
rm -f "$out/cells.v.new"

# Netlist modules below the unit get a prefix, so that none takes the name of an RTL module
python3 - "$unit" "$netlist" "$out/netlist.v.new" "$out/cells.v" rtl/macros <<'EOF' || exit 1
import os, re, sys
unit, source, target, cells, macros = sys.argv[1:]
text = open(source).read()
ident = r'(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)'
modules = re.findall(r'^\s*module\s+' + ident, text, re.M)
if unit not in modules:
    sys.exit(f'{source} does not define {unit}')
known = set(re.findall(r'^\s*module\s+(\w+)', open(cells).read(), re.M))
known |= {name[:-3] for name in os.listdir(macros) if name.endswith('.sv')}
rename = {name: ('\\gl_' + name[1:] if name.startswith('\\') else 'gl_' + name)
          for name in modules if name != unit}
missing = set()
lines = []
for line in text.split('\n'):
    match = re.match(r'^(\s*(?:module\s+)?)' + ident + r'(\s.*)?$', line)
    if match and match.group(2) in rename:
        line = match.group(1) + rename[match.group(2)] + (match.group(3) or '')
    elif match and not match.group(1).strip() and re.match(r'\s+\S+\s*\($', match.group(3) or ''):
        if match.group(2) not in modules and match.group(2) not in known:
            missing.add(match.group(2))
    lines.append(line)
if missing:
    sys.exit('no simulation model of ' + ' '.join(sorted(missing)))
open(target, 'w').write('\n'.join(lines))
EOF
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
# files of the testbench and the other units' RTL keep their objects.
define=GL_$(tr a-z A-Z <<<"$unit")
start=$SECONDS
vflags=(--cc --exe --main --timing --assert -O2 -Wno-fatal -Wno-SPECIFYIGN --x-assign unique
  --x-initial unique -D"$define" -o Vtb_itb_top)
files=(-f "$out/rtl.f" -f rtl/itb_macros.f -f dv/tb/files.f "$out/cells.v" "$out/netlist.v")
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
