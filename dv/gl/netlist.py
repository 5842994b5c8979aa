#!/usr/bin/env python3
"""Synthesized netlist with its cells written out as assignments, for Verilator"""
import glob
import os
import re
import sys

IDENT = r'(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)'
GATES = {'and': '&', 'or': '|', 'xor': '^', 'nand': '&', 'nor': '|', 'xnor': '^'}


# Function of every cell from the gate primitives of its shipped model
def read_cells(folder):
    cells = {}
    unsupported = set()
    for name in sorted(glob.glob(folder + '/asap7sc7p5t_*_RVT_TT_*.v')):
        text = open(name).read()
        text = re.sub(r'^\s*primitive\b.*?^\s*endprimitive\b', '', text, flags=re.M | re.S)
        text = re.sub(r'\bspecify\b.*?\bendspecify\b', '', text, flags=re.S)
        text = re.sub(r'//[^\n]*', '', text)
        text = re.sub(r'^\s*`.*$', '', text, flags=re.M)
        for cell, body in re.findall(r'\bmodule\s+(\w+)\s*\(.*?\);(.*?)\bendmodule\b', text, re.S):
            flop = re.fullmatch(r'DFF([HL])Q(N?)x\w+', cell)
            if flop:
                cells[cell] = ('flop', flop.group(1), flop.group(2) == 'N')
                continue
            inputs = [p for d in re.findall(r'\binput\s+([^;]*);', body) for p in re.split(r'\s*,\s*', d.strip())]
            outputs = [p for d in re.findall(r'\boutput\s+([^;]*);', body) for p in re.split(r'\s*,\s*', d.strip())]
            drivers = {}
            ok = True
            for statement in body.split(';'):
                words = statement.split()
                if not words or words[0] in ('input', 'output', 'wire'):
                    continue
                gate = re.fullmatch(r'\s*(and|or|not|buf|nand|nor|xor|xnor)\s*\w*\s*\((.*)\)\s*', statement, re.S)
                if not gate:
                    ok = False
                    break
                kind = gate.group(1)
                args = [a.strip() for a in gate.group(2).split(',')]
                if kind in ('buf', 'not'):
                    for net in args[:-1]:
                        drivers[net] = (kind, [args[-1]])
                else:
                    drivers[args[0]] = (kind, args[1:])
            if not ok or any(o not in drivers for o in outputs):
                unsupported.add(cell)
                continue

            def expression(net, depth=0):
                if net in inputs or re.fullmatch(r"1'b[01]", net):
                    return net
                if depth > 50 or net not in drivers:
                    raise ValueError(net)
                kind, args = drivers[net]
                terms = [expression(a, depth + 1) for a in args]
                if kind == 'buf':
                    return terms[0]
                if kind == 'not':
                    return '~' + terms[0]
                joined = '(' + (' ' + GATES[kind] + ' ').join(terms) + ')'
                return '~' + joined if kind in ('nand', 'nor', 'xnor') else joined

            try:
                cells[cell] = ('comb', inputs, {o: expression(o) for o in outputs})
            except ValueError:
                unsupported.add(cell)
    return cells, unsupported


def substitute(expression, pins):
    return re.sub(r'\b[A-Za-z_]\w*\b', lambda m: '(' + pins[m.group(0)] + ')'
                  if m.group(0) in pins else m.group(0), expression)


def main():
    unit, source, target, cell_folder, macros = sys.argv[1:]
    cells, unsupported = read_cells(cell_folder)
    text = open(source).read()
    modules = re.findall(r'^\s*module\s+' + IDENT, text, re.M)
    if unit not in modules:
        sys.exit(f'{source} does not define {unit}')
    macro_names = {name[:-3] for name in os.listdir(macros) if name.endswith('.sv')}
    rename = {name: ('\\gl_' + name[1:] if name.startswith('\\') else 'gl_' + name)
              for name in modules if name != unit}

    # Verilator spent most of its time inlining one module per cell once a netlist passed
    # 100,000 cells, so every cell becomes an assignment and every flop a register of its own.
    # Modules below the unit get a prefix, so that none takes the name of an RTL module.
    missing = set()
    lines = []
    flops = 0
    source_lines = text.split('\n')
    index = 0
    while index < len(source_lines):
        line = source_lines[index]
        index += 1
        if re.fullmatch(r'\s*\(\*.*\*\)\s*', line):
            continue
        module = re.match(r'^(\s*module\s+)' + IDENT + r'(.*)$', line)
        if module:
            if module.group(2) in rename:
                line = module.group(1) + rename[module.group(2)] + module.group(3)
            lines.append(line)
            continue
        instance = re.match(r'^(\s*)' + IDENT + r'\s+' + IDENT + r'\s*\($', line)
        if not instance:
            lines.append(line)
            continue
        indent, kind, name = instance.groups()
        if kind in rename:
            lines.append(indent + rename[kind] + line[len(indent) + len(kind):])
            continue
        if kind in modules or kind in macro_names:
            lines.append(line)
            continue
        if kind not in cells:
            missing.add(kind)
            lines.append(line)
            continue

        # One cell instance, one connection a line
        pins = {}
        while not re.fullmatch(r'\s*\);\s*', source_lines[index]):
            pin = re.fullmatch(r'\s*\.(\w+)\((.*)\),?\s*', source_lines[index])
            if not pin:
                sys.exit(f'{source}: connection of {name} not understood: {source_lines[index]}')
            if pin.group(2).strip():
                pins[pin.group(1)] = pin.group(2)
            index += 1
        index += 1
        model = cells[kind]
        if model[0] == 'flop':
            _, edge, inverted = model
            output = 'QN' if inverted else 'Q'
            register = f'gl_flop_{flops}'
            flops += 1
            clock = 'posedge' if edge == 'H' else 'negedge'
            value = '~(' + pins['D'] + ')' if inverted else pins['D']
            lines.append(f'{indent}reg {register};')
            lines.append(f'{indent}always @({clock} {pins["CLK"]}) {register} <= {value};')
            if output in pins:
                lines.append(f'{indent}assign {pins[output]} = {register};')
        else:
            _, inputs, outputs = model
            if any(i not in pins for i in inputs):
                sys.exit(f'{source}: input of {name} ({kind}) left open')
            for output, expression in outputs.items():
                if output in pins:
                    lines.append(f'{indent}assign {pins[output]} = {substitute(expression, pins)};')

    missing |= {kind for kind in unsupported if re.search(r'^\s*' + re.escape(kind) + r'\s', text, re.M)}
    if missing:
        sys.exit('no simulation model of ' + ' '.join(sorted(missing)))
    open(target, 'w').write('\n'.join(lines))


if __name__ == '__main__':
    main()
