#!/usr/bin/env python3
# =============================================================================
# start_equivalence.py : proves a mutant equivalent from one shared start
# =============================================================================
"""Prove that a module and its mutated copy agree from a shared start state.

Both copies are flattened and every flip-flop is turned into a pair of ports,
so that the check module below holds the state itself. The copies start from
one arbitrary state, which is the same state, and rst_n is held low in the
first cycle. Every register outside the differing set is then kept once and
fed by the tree's next value, and the proof asserts on every cycle that the
copy computes the same next value for it. The differing set (the mutated
register and those named by --differ) is kept twice. Every output must match,
or match while PREFIX_valid is high for an output named PREFIX_* (--qualify).

RAM macros are cut at their pins. Their read data is one free input that both
copies share, which is sound only while both copies drive the macro alike, so
the proof also asserts that ce_in matches, and that we_in and addr_in match
with ce_in and wd_in with a write.

--hold INPUT:EVENT assumes INPUT low from reset until the first cycle in
which EVENT is high (ctu_valid:job_clear says that no CTU comes before the
first job starts).
"""
import argparse
import json
import os
import re
import signal
import subprocess
import sys

# -----------------------------------------------------------------------------
# Design preparation
# -----------------------------------------------------------------------------
FLATTEN = """\
read_verilog -lib {macros}
read_verilog -I {include} {sources}
hierarchy -top {module}
proc
flatten
memory -nomap
memory_map
opt_clean -purge
write_json {name}_ports.json
dffunmap
expose -evert-dff
opt_clean -purge
expose -evert t:fakeram7_*
opt_clean -purge
write_rtlil {name}_raw.il
"""

RENAME = """\
read_rtlil {name}_raw.il
cd {module}
{renames}
cd ..
rename {module} {name}
write_rtlil {name}.il
"""

SBY = """\
[options]
mode prove

[engines]
abc pdr

[script]
read_rtlil gold.il
read_rtlil gate.il
read_verilog -sv -formal check.sv
prep -top start_check

[files]
gold.il
gate.il
check.sv
"""

MACRO_PINS = ('clk', 'ce_in', 'we_in', 'addr_in', 'wd_in', 'rd_out')


def file_list(path, root):
    includes, sources = [], []
    for line in open(path):
        line = line.strip()
        if line.startswith('+incdir+'):
            includes.append(os.path.join(root, line[len('+incdir+'):]))
        elif line:
            sources.append(os.path.join(root, line))
    return includes, sources


def run_yosys(script, name, work):
    path = os.path.join(work, f'{name}.ys')
    open(path, 'w').write(script)
    result = subprocess.run(['yosys', '-q', '-l', f'{name}.log', f'{name}.ys'], cwd=work,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        sys.exit(f'{name}: yosys failed, see {name}.log')


def raw_ports(path, module):
    """Ports of the flattened module as written in RTLIL, by name."""
    ports, inside = {}, False
    for line in open(path):
        if line.startswith('module '):
            inside = line.split()[1].lstrip('\\') == module
        if not inside:
            continue
        match = re.match(r'\s*wire (?:width (\d+) )?(input|output|inout) \d+ (\S+)$', line)
        if match:
            ports[match.group(3)] = (match.group(2), int(match.group(1) or 1))
    return ports


def prepare(root, name, args):
    """Flatten one copy and give its state and macro ports plain names."""
    includes, sources = file_list('rtl/kme.f', root)
    _, frac_sources = file_list('rtl/kme_frac.f', root)
    sources += [path for path in frac_sources if path not in sources]
    _, macros = file_list('rtl/kme_macros.f', root)
    run_yosys(FLATTEN.format(macros=' '.join(macros), include=includes[0],
                             sources=' '.join(sources), module=args.module, name=name),
              f'{name}_flatten', args.work)

    flat = json.load(open(os.path.join(args.work, f'{name}_ports.json')))['modules'][args.module]
    original = {port: (info['direction'], len(info['bits'])) for port, info in flat['ports'].items()}
    macro_cells = sorted(cell for cell, info in flat['cells'].items()
                         if info['type'].startswith('fakeram7_'))
    ports = raw_ports(os.path.join(args.work, f'{name}_raw.il'), args.module)

    # Sort the new ports into state, macro pins and dropped aliases
    states, pins = {}, {}
    for port, (direction, width) in ports.items():
        plain = port.lstrip('\\')
        if plain in original:
            if original[plain] != (direction, width):
                sys.exit(f'{name}: port {plain} changed in preparation')
            continue
        base, _, suffix = plain.rpartition('.')
        macro = next((cell for cell in macro_cells if base == cell.lstrip('\\')), None)
        if macro is not None and suffix in MACRO_PINS:
            pins.setdefault(macro, {})[suffix] = (port, width)
        elif suffix in ('q', 'd', 'c') and base:
            states.setdefault(base, {})[suffix] = (port, direction, width)
        elif direction == 'output':
            continue
        else:
            sys.exit(f'{name}: input {plain} is neither state nor macro read data')
    for base, parts in states.items():
        if set(parts) != {'q', 'd', 'c'} or parts['q'][1] != 'input' or parts['d'][1] != 'output':
            sys.exit(f'{name}: flip-flop {base} was not turned into ports')
    for macro, parts in pins.items():
        if set(parts) != set(MACRO_PINS):
            sys.exit(f'{name}: macro {macro} lacks a pin')
    return original, states, pins


def finish(name, args, original, states, pins):
    """Rename the state and macro ports in a fixed order shared by both copies."""
    renames = []
    for index, base in enumerate(sorted(states)):
        for suffix in ('q', 'd', 'c'):
            renames.append(f'rename {states[base][suffix][0]} state_{index}_{suffix}')
    for index, macro in enumerate(sorted(pins)):
        for pin in MACRO_PINS:
            renames.append(f'rename {pins[macro][pin][0]} macro_{index}_{pin}')
    run_yosys(RENAME.format(name=name, module=args.module, renames='\n'.join(renames)),
              f'{name}_rename', args.work)


# -----------------------------------------------------------------------------
# Check module
# -----------------------------------------------------------------------------
def write_check(original, states, pins, args, path):
    def width(bits):
        return f'[{bits - 1}:0] ' if bits > 1 else ''

    inputs = [port for port, (direction, _) in original.items() if direction == 'input']
    outputs = [port for port, (direction, _) in original.items() if direction == 'output']
    if 'rst_n' not in inputs or 'clk' not in inputs:
        sys.exit('module has no clk and rst_n inputs')
    names = sorted(states)
    differ = set()
    for register in [args.register] + args.differ:
        found = [base for base in names if base == register or base.endswith('.' + register)]
        if len(found) != 1:
            sys.exit(f'register {register} matches {len(found)} flip-flops')
        differ.add(found[0])
    held = [hold.split(':') for hold in args.hold]
    for hold in held:
        if len(hold) != 2 or hold[0] not in inputs or hold[1] not in inputs:
            sys.exit(f'--hold {":".join(hold)} does not name two inputs')

    lines = ['module start_check (']
    ports = [f'    input wire {width(original[port][1])}{port}_in' if port in dict(held)
             else f'    input wire {width(original[port][1])}{port}' for port in inputs]
    for index, macro in enumerate(sorted(pins)):
        ports.append(f'    input wire {width(pins[macro]["rd_out"][1])}macro_{index}_rd_out')
    lines.append(',\n'.join(ports))
    lines.append(');')

    # Reset in the first cycle and held inputs
    lines.append("  reg started = 1'b0;")
    lines.append("  always @(posedge clk) started <= 1'b1;")
    for port, event in held:
        lines.append(f"  reg {port}_open = 1'b0;")
        lines.append(f'  always @(posedge clk) if ({event}) {port}_open <= 1\'b1;')
        lines.append(f'  wire {width(original[port][1])}{port} = {port}_open ? {port}_in : '
                     f"{original[port][1]}'d0;")
    lines.append('  always @* if (!started) assume (!rst_n);')

    # State kept once, and the differing set kept twice from one start
    for index, base in enumerate(names):
        bits = width(states[base]['q'][2])
        lines.append(f'  wire {bits}gold_next_{index};')
        lines.append(f'  wire {bits}gate_next_{index};')
        if base in differ:
            lines.append(f'  reg {bits}gold_state_{index};')
            lines.append(f'  reg {bits}gate_state_{index};')
            lines.append(f'  always @(posedge clk) gold_state_{index} <= gold_next_{index};')
            lines.append(f'  always @(posedge clk) gate_state_{index} <= gate_next_{index};')
            lines.append(f'  always @* if (!started) assume (gold_state_{index} == '
                         f'gate_state_{index});')
        else:
            lines.append(f'  reg {bits}state_{index};')
            lines.append(f'  always @(posedge clk) state_{index} <= gold_next_{index};')
            lines.append(f'  always @* assert (gold_next_{index} == gate_next_{index});')
    for port in outputs:
        bits = width(original[port][1])
        lines.append(f'  wire {bits}gold_{port};')
        lines.append(f'  wire {bits}gate_{port};')
    for index, macro in enumerate(sorted(pins)):
        for pin in MACRO_PINS[:-1]:
            bits = width(pins[macro][pin][1])
            lines.append(f'  wire {bits}gold_macro_{index}_{pin};')
            lines.append(f'  wire {bits}gate_macro_{index}_{pin};')

    for side in ('gold', 'gate'):
        connections = [f'      .{port}({port})' for port in inputs]
        connections += [f'      .{port}({side}_{port})' for port in outputs]
        for index, base in enumerate(names):
            current = f'{side}_state_{index}' if base in differ else f'state_{index}'
            connections.append(f'      .state_{index}_q({current})')
            connections.append(f'      .state_{index}_d({side}_next_{index})')
            connections.append(f'      .state_{index}_c()')
        for index, macro in enumerate(sorted(pins)):
            connections.append(f'      .macro_{index}_rd_out(macro_{index}_rd_out)')
            for pin in MACRO_PINS[:-1]:
                connections.append(f'      .macro_{index}_{pin}({side}_macro_{index}_{pin})')
        lines.append(f'  {side} u_{side} (\n' + ',\n'.join(connections) + '\n  );')

    # Outputs and macro pins
    lines.append('  always @* begin')
    for port in outputs:
        guard = None
        for prefix in args.qualify:
            if port.startswith(prefix + '_') and port != prefix + '_valid':
                if prefix + '_valid' not in outputs:
                    sys.exit(f'{port} has no {prefix}_valid to qualify it')
                guard = f'gold_{prefix}_valid'
        check = f'assert (gold_{port} == gate_{port});'
        lines.append(f'    if ({guard}) {check}' if guard else f'    {check}')
    for index, _ in enumerate(sorted(pins)):
        pin = f'macro_{index}'
        lines.append(f'    assert (gold_{pin}_ce_in == gate_{pin}_ce_in);')
        lines.append(f'    if (gold_{pin}_ce_in) assert (gold_{pin}_we_in == gate_{pin}_we_in);')
        lines.append(f'    if (gold_{pin}_ce_in) assert (gold_{pin}_addr_in == gate_{pin}_addr_in);')
        lines.append(f'    if (gold_{pin}_ce_in && gold_{pin}_we_in) '
                     f'assert (gold_{pin}_wd_in == gate_{pin}_wd_in);')
    lines.append('  end')
    lines.append('endmodule')
    open(path, 'w').write('\n'.join(lines) + '\n')
    return sorted(differ)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--gold', required=True, help='root of the tree')
    parser.add_argument('--gate', required=True, help='root of the mutated copy')
    parser.add_argument('--module', required=True)
    parser.add_argument('--register', required=True, help='register on the mutated line')
    parser.add_argument('--differ', nargs='*', default=[], help='further registers kept twice')
    parser.add_argument('--qualify', nargs='*', default=[], help='output prefixes read with _valid')
    parser.add_argument('--hold', nargs='*', default=[], help='INPUT:EVENT, INPUT low until EVENT')
    parser.add_argument('--work', required=True)
    parser.add_argument('--timeout', type=int, default=900)
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)

    sides = {}
    for name, root in (('gold', args.gold), ('gate', args.gate)):
        sides[name] = prepare(os.path.abspath(root), name, args)
    shapes = [(original, {base: parts['q'][2] for base, parts in states.items()}, sorted(pins))
              for original, states, pins in sides.values()]
    if shapes[0] != shapes[1]:
        sys.exit('the two copies differ in ports, flip-flops or macros')
    for name in ('gold', 'gate'):
        finish(name, args, *sides[name])
    original, states, pins = sides['gold']
    differ = write_check(original, states, pins, args, os.path.join(args.work, 'check.sv'))
    open(os.path.join(args.work, 'start.sby'), 'w').write(SBY)
    print(f'{len(states)} flip-flops, {sum(s["q"][2] for s in states.values())} bits, '
          f'{len(pins)} macros, kept twice: {", ".join(differ)}', flush=True)
    process = subprocess.Popen(['sby', '-f', 'start.sby'], cwd=args.work, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=args.timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        print('time-out')
        return 2
    open(os.path.join(args.work, 'sby.log'), 'w').write(output)
    status = os.path.join(args.work, 'start', 'status')
    verdict = open(status).read().split()[0] if os.path.exists(status) else 'ERROR'
    print(verdict)
    return 0 if verdict == 'PASS' else 1


if __name__ == '__main__':
    sys.exit(main())
