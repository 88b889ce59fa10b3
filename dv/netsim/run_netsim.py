#!/usr/bin/env python3
# =============================================================================
# run_netsim.py : runs top-level scenarios on a gate-level netlist
# =============================================================================
"""Run the netlist scenarios in the simulator, four-state from unknown values.

A scenario passes when the simulator exits 0, the log holds 'TEST PASSED'
and no 'TEST FAILED', and the flop checks at the first read burst and at the
trailers ran and found no unknown flop outside the allowed list.
"""
import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import subprocess
import sys
import time

# -----------------------------------------------------------------------------
# Scenarios and testbenches of each top
# -----------------------------------------------------------------------------
CHECKERS = [
    'dv/netsim/kme_netsim_pkg.sv',
    'dv/netsim/kme_macro_xcheck.sv',
    'dv/netsim/kme_flop_xcheck.sv',
]
TOPS = {
    'kme_top': {
        'scenarios': [
            ('netsim_cif_noise', 13, '+test=cif +gen=noise +pairs=1', ''),
            ('netsim_abort_restart', 316, '+test=abort_restart +gen=noise', ''),
        ],
        'includes': ['rtl/include', 'dv/model', 'dv/tb'],
        'testbench': ['dv/tb/kme_tb_pkg.sv'] + CHECKERS + [
            'dv/netsim/kme_port_xcheck.sv',
            'dv/netsim/kme_netsim_bind.sv',
            'dv/tb/kme_tb_ctl.sv',
            'dv/tb/kme_tb_axil.sv',
            'dv/tb/kme_tb_axi_mem.sv',
            'dv/tb/kme_tb_stream.sv',
            'dv/tb/kme_tb_env.sv',
            'dv/tb/kme_tb_tests.sv',
            'dv/tb/kme_tb_cover.sv',
            'dv/tb/tb_top.sv',
        ],
        'bench': 'tb_top',
        'csrc': 'dv/model/kme_model.c',
        'allowed': 'dv/netsim/x_allowed.txt',
        'cycles': r'jobs ended, \d+ records, \d+ trailers, (\d+) cycles',
    },
    'kme_frac_top': {
        'scenarios': [
            ('netsim_frac_one_ref', 481,
             '+test=exact +size=cif +gen=noise +block=1 +jobs=1', 'dv/netsim/x_allowed_frac_one.txt'),
            ('netsim_frac_two_ref', 482,
             '+test=exact +size=cif +gen=testsrc2 +block=2 +two_ref +jobs=1', ''),
        ],
        'includes': ['rtl/include', 'dv/model', 'dv/frac_model', 'dv/tb'],
        'testbench': ['dv/tb/kme_tb_pkg.sv'] + CHECKERS + [
            'dv/netsim/kme_frac_port_xcheck.sv',
            'dv/netsim/kme_frac_netsim_bind.sv',
            'dv/tb/kme_tb_ctl.sv',
            'dv/tb/kme_tb_axil.sv',
            'dv/tb/kme_tb_axi_mem.sv',
            'dv/tb/kme_tb_stream.sv',
            'dv/tb/kme_tb_env.sv',
            'dv/frac_tb/kme_frac_tb_pkg.sv',
            'dv/frac_tb/kme_frac_tb_source.sv',
            'dv/frac_tb/kme_frac_tb_sink.sv',
            'dv/frac_tb/kme_frac_tb_tests.sv',
            'dv/frac_tb/tb_frac_top.sv',
        ],
        'bench': 'tb_frac_top',
        'csrc': 'dv/model/kme_model.c dv/frac_model/kme_frac_model.c',
        'allowed': 'dv/netsim/x_allowed_frac.txt',
        'cycles': r'\[netsim\] (\d+) cycles',
    },
}
MACROS = 'rtl/kme_macros.f'


def cell_models():
    flow = os.environ.get('FLOW_HOME')
    if not flow:
        sys.exit('FLOW_HOME must name the OpenROAD flow folder')
    folder = os.path.join(flow, 'platforms', 'asap7', 'verilog', 'stdcell')
    models = sorted(glob.glob(os.path.join(folder, '*RVT*.v')))
    if len(models) != 5:
        sys.exit(f'expected five RVT cell models in {folder}, found {len(models)}')
    return models + [os.path.join(folder, 'empty.v')]


def write_file_list(build, netlist, scan, top):
    path = os.path.join(build, 'files.f')
    with open(path, 'w') as handle:
        for folder in top['includes']:
            handle.write(f'+incdir+{folder}\n')
        handle.write('+define+KME_TB_NETLIST\n')
        for model in cell_models():
            handle.write(model + '\n')
        handle.write(f'-f {MACROS}\n')
        handle.write(netlist + '\n')
        handle.write(scan + '\n')
        for source in top['testbench']:
            handle.write(source + '\n')
    return path


# -----------------------------------------------------------------------------
# One scenario
# -----------------------------------------------------------------------------
def verdict(output, code):
    reasons = []
    if code != 0:
        reasons.append(f'exit {code}')
    if 'TEST PASSED' not in output or 'TEST FAILED' in output:
        reasons.append('no TEST PASSED')
    checks = re.findall(r'flop check at (.*?): (\d+) flops, (\d+) unknown, (\d+) without reset '
                        r'let off, (\d+) allowed by the list, (\d+) not allowed', output)
    if not any(moment == 'the first read burst' for moment, *_ in checks):
        reasons.append('no flop check at the first read burst')
    if not any(moment.startswith('trailer') for moment, *_ in checks):
        reasons.append('no flop check at a trailer')
    for moment, flops, _, _, _, refused in checks:
        if int(flops) == 0 or int(refused) != 0:
            reasons.append(f'flop check at {moment}: {refused} unknown flops not allowed')
    return reasons


def run(name, seed, plusargs, extra_allowed, top, build, file_list, beat):
    template = os.environ.get('NETSIM_TEMPLATE')
    if not template:
        return name, ['NETSIM_TEMPLATE is not set'], 0.0, None
    allowed = ','.join(path for path in (top['allowed'], extra_allowed) if path)
    plusargs = f'{plusargs} +x_allowed={allowed} +netsim_beat={beat}'
    command = template.format(flist=file_list, csrc=top['csrc'], top=top['bench'],
                              seed=seed, cache=os.path.join(build, 'cache', name),
                              plusargs=plusargs)
    log_path = os.path.join(build, name + '.log')
    start = time.time()
    with open(log_path, 'w') as log:
        log.write(command + '\n')
        log.flush()
        code = subprocess.call(shlex.split(command), stdout=log, stderr=subprocess.STDOUT)
    seconds = time.time() - start
    output = open(log_path, errors='replace').read()
    cycles = re.search(top['cycles'], output)
    return name, verdict(output, code), seconds, int(cycles.group(1)) if cycles else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--build', required=True)
    parser.add_argument('--top', default='kme_top', choices=sorted(TOPS))
    parser.add_argument('--jobs', type=int, default=2)
    parser.add_argument('--only', default=None, help='run scenarios whose name contains this')
    parser.add_argument('--beat', type=int, default=10000, help='cycles between progress lines')
    args = parser.parse_args()

    if not os.path.isfile(args.netlist):
        sys.exit(f'netlist {args.netlist} not found')
    os.makedirs(args.build, exist_ok=True)
    top = TOPS[args.top]
    scan = os.path.join(args.build, 'kme_flop_scan.sv')
    subprocess.check_call([sys.executable, 'dv/netsim/flop_scan.py', args.netlist, scan,
                           '--top', args.top])
    file_list = write_file_list(args.build, args.netlist, scan, top)

    rows = [row for row in top['scenarios'] if not args.only or args.only in row[0]]
    if not rows:
        sys.exit('no scenario selected')
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run, name, seed, plusargs, allowed, top, args.build, file_list,
                               args.beat)
                   for name, seed, plusargs, allowed in rows]
        for future in concurrent.futures.as_completed(futures):
            name, reasons, seconds, cycles = future.result()
            rate = f'{cycles / seconds:6.1f} cycles/s' if cycles and seconds else ''
            word = 'FAIL' if reasons else 'PASS'
            print(f'{word:5s} {name:24s} {seconds:8.1f} s  {cycles or "-":>8} cycles  {rate}  '
                  f'{os.path.join(args.build, name + ".log")}', flush=True)
            for reason in reasons:
                print(f'      {reason}')
            failed += bool(reasons)
            passed += not reasons
    print(f'{passed} passed, {failed} failed')
    sys.exit(1 if failed else 0)


if __name__ == '__main__':
    main()
