#!/usr/bin/env python3
"""Writes a SymbiYosys miter of a module and its mutated copy from Yosys JSON of the module."""

import argparse
import json
import re
import sys


def register_names(module):
    """Public nets that hold flip-flop outputs, by flattened name, and the bits left over."""
    q_bits = set()
    for cell in module["cells"].values():
        if cell["type"] in ("$dff", "$adff", "$sdff", "$dffe", "$sdffe", "$sdffce", "$adffe"):
            q_bits.update(b for b in cell["connections"]["Q"] if isinstance(b, int))
    names = []
    covered = set()
    for name, net in sorted(module["netnames"].items()):
        if net.get("hide_name", 0) or not re.fullmatch(r"[A-Za-z_][\w.\[\]]*", name):
            continue
        bits = [b for b in net["bits"] if isinstance(b, int) and b in q_bits]
        if bits:
            names.append(name)
            covered.update(bits)
    return names, q_bits - covered


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--json", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    module = json.load(open(args.json))["modules"][args.top]
    ports = module["ports"]
    names, loose = register_names(module)
    if loose:
        sys.exit(f"{len(loose)} register bits of {args.top} have no public name")
    if "i_clk" not in ports:
        sys.exit(f"{args.top} has no i_clk")

    lines = [f"// Miter of {args.top} and its mutated copy, written by dv/mutants/miter.py",
             "module itb_mut_miter ("]
    inputs = [p for p, d in ports.items() if d["direction"] == "input"]
    outputs = [p for p, d in ports.items() if d["direction"] == "output"]
    lines.append(",\n".join(f"    input logic [{len(ports[p]['bits']) - 1}:0] {p}" for p in inputs))
    lines.append(");")
    for side in ("gold", "gate"):
        for p in outputs:
            lines.append(f"  logic [{len(ports[p]['bits']) - 1}:0] {side}_{p};")
    for side, name in (("gold", args.top), ("gate", args.top + "_gate")):
        conns = [f"      .{p}({p})" for p in inputs] + [f"      .{p}({side}_{p})" for p in outputs]
        lines.append(f"  {name} {side} (")
        lines.append(",\n".join(conns))
        lines.append("  );")

    # Both copies start from one state, which must stay common, with equal outputs
    lines.append("  logic first_r = 1'b1;")
    lines.append("  always_ff @(posedge i_clk) first_r <= 1'b0;")
    lines.append("  logic state_same;")
    terms = [f"gold.{n} == gate.{n}" for n in names] or ["1'b1"]
    lines.append("  assign state_same = " + " &&\n      ".join(terms) + ";")
    lines.append("  always_comb begin")
    lines.append("    if (first_r) assume (state_same);")
    lines.append("    assert (state_same);")
    for p in outputs:
        lines.append(f"    assert (gold_{p} == gate_{p});")
    lines.append("  end")
    lines.append("endmodule")
    open(args.out, "w").write("\n".join(lines) + "\n")
    print(f"{len(names)} registers, {len(inputs)} inputs, {len(outputs)} outputs")


if __name__ == "__main__":
    main()
