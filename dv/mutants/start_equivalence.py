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
register and those named by --differ, where a name may hold a wildcard) is
kept twice, and a register given as REGISTER:GUARD must match while the
one-bit register GUARD is high. Every output must match, or match while
PREFIX_valid is high for an output named PREFIX_* (--qualify).

RAM macros are cut at their pins. Their read data is one free input that both
copies share, which is sound only while both copies drive the macro alike, so
the proof also asserts that ce_in matches, and that we_in and addr_in match
with ce_in and wd_in with a write.

A register named by --free is replaced by one free input of both copies and
has no next value. The script refuses it unless no register kept twice can
reach its next value within the cycle, so that both copies would compute
that value alike and the free input covers it. It drops the datapath state
that makes the model too large for the engine.

A register named by --idle is asserted zero while the mutated register
differs between the copies. Such a lemma is proved with the rest, and it
spares the engine from finding that the unit idles until the mutated
register is loaded.

--hold INPUT:EVENT assumes INPUT low from reset until the first cycle in
which EVENT is high (ctu_valid:job_clear says that no CTU comes before the
first job starts). A reset closes INPUT again.
"""
import argparse
import concurrent.futures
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
memory -nomap -nordff
memory_map
{marks}
opt_clean -purge
write_json {name}_ports.json
dffunmap
{finds}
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


FLIP_FLOP = re.compile(r'\s*cell \$(_?(a?l?s?dff|DFF|SDFF|ALDFF|DLATCH|SR)\w*|ff|dlatch\w*|sr|anyinit) ')


def raw_ports(path, module):
    """Ports of the flattened module as written in RTLIL, by name."""
    ports, inside = {}, False
    for line in open(path):
        if line.startswith('module '):
            inside = line.split()[1].lstrip('\\') == module
        if not inside:
            continue
        # A flip-flop left in a copy would start apart from its twin
        if FLIP_FLOP.match(line):
            sys.exit(f'{path}: {line.split()[2]} was not turned into ports')
        match = re.match(r'\s*wire (?:width (\d+) )?(input|output|inout) \d+ (\S+)$', line)
        if match:
            ports[match.group(3)] = (match.group(2), int(match.group(1) or 1))
    return ports


def named_registers(args):
    names = [args.register] + args.free + args.idle
    for option in args.differ:
        names += [part for part in option.split(':') if part]
    return list(dict.fromkeys(names))


def roles(states, found, args):
    """Registers kept twice with their guards, and registers left free."""
    differ = {found[args.register][0]: None}
    for option in args.differ:
        pattern, _, guard = option.partition(':')
        if guard and len(found[guard]) != 1:
            sys.exit(f'guard {guard} is not one register')
        guard = found[guard][0] if guard else None
        for base in found[pattern]:
            if base != guard:
                differ[base] = guard
    free = {base for pattern in args.free for base in found[pattern]}
    for guard in differ.values():
        if guard is not None and (guard in differ or guard in free or states[guard]['q'][2] != 1):
            sys.exit(f'guard {guard} is not a one-bit register kept once')
    if free & set(differ):
        sys.exit('a register is both kept twice and left free')
    return differ, free


def prepare(root, name, args):
    """Flatten one copy and give its state and macro ports plain names."""
    includes, sources = file_list('rtl/kme.f', root)
    _, frac_sources = file_list('rtl/kme_frac.f', root)
    sources += [path for path in frac_sources if path not in sources]
    _, macros = file_list('rtl/kme_macros.f', root)

    # A register's flip-flop is found by its cell, because cleaning may name
    # the flip-flop's output after another wire of the same net.
    registers = named_registers(args)
    marks, finds = [], []
    for index, register in enumerate(registers):
        marks.append(f'select -set register_{index} w:{register} w:*.{register} %u '
                     f'%ci1:+[Q] c:* %i')
        finds.append(f'tee -q -o {name}_register_{index}.txt '
                     f'select -list @register_{index} %co1:+[Q] w:* %i')
    run_yosys(FLATTEN.format(macros=' '.join(macros), include=includes[0],
                             sources=' '.join(sources), module=args.module, name=name,
                             marks='\n'.join(marks), finds='\n'.join(finds)),
              f'{name}_flatten', args.work)
    found = {}
    for index, register in enumerate(registers):
        wires = [line.strip().split('/', 1)[1].lstrip('\\') for line in
                 open(os.path.join(args.work, f'{name}_register_{index}.txt')) if '/' in line]
        if not wires or (len(wires) > 1 and '*' not in register):
            sys.exit(f'{name}: register {register} is {len(wires)} flip-flop outputs')
        found[register] = sorted(wires)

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
    for register, bases in found.items():
        if any(base not in states for base in bases):
            sys.exit(f'{name}: register {register} was not turned into ports')
    return original, states, pins, found


def finish(name, args, states, pins, differ, free):
    """Rename the state and macro ports in a fixed order shared by both copies."""
    names = sorted(states)
    renames = []
    for index, base in enumerate(names):
        for suffix in ('q', 'd', 'c'):
            renames.append(f'rename {states[base][suffix][0]} state_{index}_{suffix}')
    for index, macro in enumerate(sorted(pins)):
        for pin in MACRO_PINS:
            renames.append(f'rename {pins[macro][pin][0]} macro_{index}_{pin}')

    # A free register's next value must not see a register kept twice within
    # the cycle, so that both copies compute it alike.
    if free:
        def union(wires):
            return ' '.join(wires[:1] + [f'{wire} %u' for wire in wires[1:]])

        sources = union([f'w:state_{names.index(base)}_q' for base in sorted(differ)])
        targets = union([f'w:state_{names.index(base)}_d' for base in sorted(free)])
        renames.append(f'select -assert-none {sources} %co* {targets} %i')
    run_yosys(RENAME.format(name=name, module=args.module, renames='\n'.join(renames)),
              f'{name}_rename', args.work)


# -----------------------------------------------------------------------------
# Check module
# -----------------------------------------------------------------------------
def write_check(original, states, pins, found, args, path):
    def width(bits):
        return f'[{bits - 1}:0] ' if bits > 1 else ''

    inputs = [port for port, (direction, _) in original.items() if direction == 'input']
    outputs = [port for port, (direction, _) in original.items() if direction == 'output']
    if 'rst_n' not in inputs or 'clk' not in inputs:
        sys.exit('module has no clk and rst_n inputs')
    names = sorted(states)
    differ, free = roles(states, found, args)
    held = [hold.split(':') for hold in args.hold]
    for hold in held:
        if len(hold) != 2 or hold[0] not in inputs or hold[1] not in inputs:
            sys.exit(f'--hold {":".join(hold)} does not name two inputs')

    lines = ['module start_check (']
    ports = [f'    input wire {width(original[port][1])}{port}_in' if port in dict(held)
             else f'    input wire {width(original[port][1])}{port}' for port in inputs]
    for index, base in enumerate(names):
        if base in free:
            ports.append(f'    input wire {width(states[base]["q"][2])}free_{index}')
    for index, macro in enumerate(sorted(pins)):
        ports.append(f'    input wire {width(pins[macro]["rd_out"][1])}macro_{index}_rd_out')
    lines.append(',\n'.join(ports))
    lines.append(');')

    # Reset in the first cycle and held inputs
    lines.append("  reg started = 1'b0;")
    lines.append("  always @(posedge clk) started <= 1'b1;")
    for port, event in held:
        lines.append(f"  reg {port}_open = 1'b0;")
        lines.append(f'  always @(posedge clk) if (!rst_n) {port}_open <= 1\'b0;')
        lines.append(f'    else if ({event}) {port}_open <= 1\'b1;')
        lines.append(f'  wire {width(original[port][1])}{port} = {port}_open ? {port}_in : '
                     f"{original[port][1]}'d0;")
    lines.append('  always @* if (!started) assume (!rst_n);')

    # State kept once, the differing set kept twice from one start, and free
    # state as one input of both copies
    for index, base in enumerate(names):
        bits = width(states[base]['q'][2])
        if base in free:
            continue
        lines.append(f'  wire {bits}gold_next_{index};')
        lines.append(f'  wire {bits}gate_next_{index};')
        if base in differ:
            lines.append(f'  reg {bits}gold_state_{index};')
            lines.append(f'  reg {bits}gate_state_{index};')
            lines.append(f'  always @(posedge clk) gold_state_{index} <= gold_next_{index};')
            lines.append(f'  always @(posedge clk) gate_state_{index} <= gate_next_{index};')
            lines.append(f'  always @* if (!started) assume (gold_state_{index} == '
                         f'gate_state_{index});')
            if differ[base] is not None:
                lines.append(f'  always @* if (state_{names.index(differ[base])}) '
                             f'assert (gold_state_{index} == gate_state_{index});')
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
            if base in free:
                connections.append(f'      .state_{index}_q(free_{index})')
                connections.append(f'      .state_{index}_d()')
                connections.append(f'      .state_{index}_c()')
                continue
            current = f'{side}_state_{index}' if base in differ else f'state_{index}'
            connections.append(f'      .state_{index}_q({current})')
            connections.append(f'      .state_{index}_d({side}_next_{index})')
            connections.append(f'      .state_{index}_c()')
        for index, macro in enumerate(sorted(pins)):
            connections.append(f'      .macro_{index}_rd_out(macro_{index}_rd_out)')
            for pin in MACRO_PINS[:-1]:
                connections.append(f'      .macro_{index}_{pin}({side}_macro_{index}_{pin})')
        lines.append(f'  {side} u_{side} (\n' + ',\n'.join(connections) + '\n  );')

    # Registers idle while the mutated register differs
    mutated = names.index(found[args.register][0])
    for pattern in args.idle:
        for base in found[pattern]:
            if base in differ or base in free:
                sys.exit(f'idle register {base} is not kept once')
            lines.append(f'  always @* if (gold_state_{mutated} != gate_state_{mutated}) '
                         f'assert (state_{names.index(base)} == 0);')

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
    with open(os.path.join(os.path.dirname(path), 'states.txt'), 'w') as handle:
        for index, base in enumerate(names):
            kept = 'twice' if base in differ else 'free' if base in free else 'once'
            guard = f' while {differ[base]}' if differ.get(base) else ''
            handle.write(f'state_{index:<5d} {kept:5s} {base}{guard}\n')
    return sorted(differ)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--gold', required=True, help='root of the tree')
    parser.add_argument('--gate', required=True, help='root of the mutated copy')
    parser.add_argument('--module', required=True)
    parser.add_argument('--register', required=True, help='register on the mutated line')
    parser.add_argument('--differ', nargs='+', action='extend', default=[],
                        help='REGISTER[:GUARD], kept twice and equal while GUARD is high, '
                             'where REGISTER may hold a wildcard')
    parser.add_argument('--free', nargs='+', action='extend', default=[],
                        help='registers replaced by one free input of both copies')
    parser.add_argument('--idle', nargs='+', action='extend', default=[],
                        help='registers asserted zero while the mutated register differs')
    parser.add_argument('--qualify', nargs='+', action='extend', default=[],
                        help='output prefixes read with _valid')
    parser.add_argument('--hold', nargs='+', action='extend', default=[],
                        help='INPUT:EVENT, INPUT low until EVENT')
    parser.add_argument('--work', required=True)
    parser.add_argument('--timeout', type=int, default=900)
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
        futures = {name: pool.submit(prepare, os.path.abspath(root), name, args)
                   for name, root in (('gold', args.gold), ('gate', args.gate))}
        sides = {name: future.result() for name, future in futures.items()}
    shapes = [(original, {base: parts['q'][2] for base, parts in states.items()}, sorted(pins), found)
              for original, states, pins, found in sides.values()]
    if shapes[0] != shapes[1]:
        sys.exit('the two copies differ in ports, flip-flops, macros or named registers')
    _, states, pins, found = sides['gold']
    differ, free = roles(states, found, args)
    for name in ('gold', 'gate'):
        finish(name, args, states, pins, differ, free)
    differ = write_check(*sides['gold'], args, os.path.join(args.work, 'check.sv'))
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
