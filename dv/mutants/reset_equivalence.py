#!/usr/bin/env python3
# =============================================================================
# reset_equivalence.py : proves a mutant equivalent from a reset cycle
# =============================================================================
"""Prove that a module and its mutated copy agree on every cycle after reset.

eqy starts each partition from an arbitrary state, so it reports a changed
reset value as a difference even where the value is overwritten before it is
read. This check instead places both copies side by side with shared inputs,
holds rst_n low in the first cycle and asks the PDR engine to prove, for
every later cycle, that each output in the fan-out of the mutated register
matches. Outputs outside that fan-out are the same function of the same
history in both copies. The RAM macros are removed, so their read data is
free and independent in the two copies, which can only make the proof
harder. An output whose name starts with a prefix given by
--qualify (desc_last for desc) is compared only while PREFIX_valid is high,
because a payload is read only with its valid.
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
PREPARE = """\
read_verilog -lib {macros}
read_verilog -I {include} {sources}
hierarchy -top {module}
proc
flatten
delete t:fakeram7_*
opt_clean
rename {module} {name}
tee -q -o {name}_cone.txt select -list w:{register} w:*.{register} %u %co* o:* %i
select {name}
write_rtlil -selected {name}.il
write_json -selected {name}.json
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
prep -top reset_check
setundef -undriven -anyseq

[files]
gold.il
gate.il
check.sv
"""


def file_list(path, root):
    includes, sources = [], []
    for line in open(path):
        line = line.strip()
        if line.startswith('+incdir+'):
            includes.append(os.path.join(root, line[len('+incdir+'):]))
        elif line:
            sources.append(os.path.join(root, line))
    return includes, sources


def prepare(root, name, args):
    includes, sources = file_list('rtl/kme.f', root)
    _, frac_sources = file_list('rtl/kme_frac.f', root)
    sources += [path for path in frac_sources if path not in sources]
    _, macros = file_list('rtl/kme_macros.f', root)
    script = PREPARE.format(macros=' '.join(macros), include=includes[0], sources=' '.join(sources),
                            module=args.module, name=name, register=args.register)
    path = os.path.join(args.work, f'{name}.ys')
    open(path, 'w').write(script)
    result = subprocess.run(['yosys', '-q', '-l', f'{name}.log', f'{name}.ys'], cwd=args.work,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        sys.exit(f'{name}: design preparation failed, see {name}.log')
    return macros


# -----------------------------------------------------------------------------
# Side-by-side check
# -----------------------------------------------------------------------------
def ports_of(path, name):
    module = json.load(open(path))['modules'][name]
    return {port: (info['direction'], len(info['bits'])) for port, info in module['ports'].items()}


def cone_outputs(path):
    names = set()
    for line in open(path):
        match = re.match(r'\S+/(\S+)$', line.strip())
        if match:
            names.add(match.group(1).lstrip('\\'))
    return names


def write_check(ports, compared, qualify, path):
    inputs = [port for port, (direction, _) in ports.items() if direction == 'input']
    outputs = [port for port, (direction, _) in ports.items() if direction == 'output']
    if 'rst_n' not in inputs or 'clk' not in inputs:
        sys.exit('module has no clk and rst_n inputs')

    def width(port):
        bits = ports[port][1]
        return f'[{bits - 1}:0] ' if bits > 1 else ''

    lines = ['module reset_check (']
    lines.append(',\n'.join(f'    input wire {width(port)}{port}' for port in inputs))
    lines.append(');')
    for port in outputs:
        lines.append(f'  wire {width(port)}gold_{port};')
        lines.append(f'  wire {width(port)}gate_{port};')
    for side in ('gold', 'gate'):
        connections = [f'      .{port}({port})' for port in inputs]
        connections += [f'      .{port}({side}_{port})' for port in outputs]
        lines.append(f'  {side} u_{side} (\n' + ',\n'.join(connections) + '\n  );')
    lines.append("  reg started = 1'b0;")
    lines.append("  always @(posedge clk) started <= 1'b1;")
    lines.append('  always @* begin')
    lines.append('    if (!started) assume (!rst_n);')
    lines.append('    if (started) begin')
    for port in sorted(compared):
        guard = None
        for prefix in qualify:
            if port.startswith(prefix + '_') and port != prefix + '_valid':
                if prefix + '_valid' not in outputs:
                    sys.exit(f'{port} has no {prefix}_valid to qualify it')
                guard = f'gold_{prefix}_valid'
        check = f'assert (gold_{port} == gate_{port});'
        lines.append(f'      if ({guard}) {check}' if guard else f'      {check}')
    lines.append('    end')
    lines.append('  end')
    lines.append('endmodule')
    open(path, 'w').write('\n'.join(lines) + '\n')


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--gold', required=True, help='root of the tree')
    parser.add_argument('--gate', required=True, help='root of the mutated copy')
    parser.add_argument('--module', required=True)
    parser.add_argument('--register', required=True, help='register on the mutated line')
    parser.add_argument('--qualify', nargs='*', default=[], help='output prefixes read with _valid')
    parser.add_argument('--work', required=True)
    parser.add_argument('--timeout', type=int, default=900)
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)

    prepare(os.path.abspath(args.gold), 'gold', args)
    prepare(os.path.abspath(args.gate), 'gate', args)
    compared = cone_outputs(os.path.join(args.work, 'gate_cone.txt'))
    if not compared:
        sys.exit(f'no output lies in the fan-out of {args.register}')
    ports = ports_of(os.path.join(args.work, 'gate.json'), 'gate')
    write_check(ports, compared, args.qualify, os.path.join(args.work, 'check.sv'))
    open(os.path.join(args.work, 'reset.sby'), 'w').write(SBY)
    print(f'comparing {", ".join(sorted(compared))}')
    process = subprocess.Popen(['sby', '-f', 'reset.sby'], cwd=args.work, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=args.timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        print('time-out')
        return 2
    open(os.path.join(args.work, 'sby.log'), 'w').write(output)
    status = os.path.join(args.work, 'reset', 'status')
    verdict = open(status).read().split()[0] if os.path.exists(status) else 'ERROR'
    print(verdict)
    return 0 if verdict == 'PASS' else 1


if __name__ == '__main__':
    sys.exit(main())
