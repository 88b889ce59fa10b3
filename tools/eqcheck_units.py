#!/usr/bin/env python3
# =============================================================================
# eqcheck_units.py : proves a hierarchical netlist unit by unit
# =============================================================================
"""Prove each kept module of a hierarchical netlist equal to its RTL.

Each unit is one module of the RTL, with the kept modules below it and the RAM
macros as boxes compared at their pins. Every variant that synthesis wrote of
a module (m, m$1, ..) is proved against the same RTL module. The units add up
to the design because the kept modules have the ports of the text and no
logic crosses them. Only exit 0 of every job passes.
"""
import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import subprocess
import sys
import time

MACROS = ['fakeram7_64x256', 'fakeram7_256x32', 'fakeram7_128x64']
LIBS = ['asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz', 'asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz',
        'asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz', 'asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib',
        'asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz']
MODULE = re.compile(r'^module\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(', re.M)
X_FINDINGS = {'x', 'z', 'undriven', 'full_case', 'parallel_case'}
DEFINE = re.compile(r'^\s*`define\s+(\w+)\s+(\S+)', re.M)


def split_modules(text):
    modules = {}
    for match in MODULE.finditer(text):
        end = text.index('endmodule', match.end()) + len('endmodule')
        modules[match.group(1).lstrip('\\').strip()] = text[match.start():end] + '\n'
    return modules


def base_name(variant, units):
    for unit in units:
        if variant == unit or variant.startswith(unit + '$') or variant.startswith(unit + '__'):
            return unit
    return None


# A unit's parameters by name, with `MACRO values read from the include
# folders of the file list, because synthesis keeps one variant of a unit
# under its plain name whatever its parameters
def unit_parameters(spec, file_list):
    macros = {}
    for line in open(file_list):
        line = line.strip()
        if line.startswith('+incdir+'):
            for path in sorted(glob.glob(os.path.join(line[len('+incdir+'):], '*.vh'))):
                macros.update(DEFINE.findall(open(path).read()))
    parameters = {}
    for item in (spec or '').split():
        unit, _, values = item.partition(':')
        for pair in values.split(','):
            name, _, value = pair.partition('=')
            if value.startswith('`'):
                if value[1:] not in macros:
                    sys.exit('macro %s of unit %s is not defined' % (value, unit))
                value = macros[value[1:]]
            parameters.setdefault(unit, []).append('%s=%s' % (name, value))
    return parameters


def lib_list():
    folder = os.path.join(os.environ['FLOW_HOME'], 'platforms', 'asap7', 'lib', 'NLDM')
    return [os.path.join(folder, name) for name in LIBS] + \
           [os.path.join(folder, m + '.lib') for m in MACROS]


# -----------------------------------------------------------------------------
# One job
# -----------------------------------------------------------------------------
def prove(unit, variant, body, children, work, budget, threads, file_list, parameters, golden_x):
    folder = os.path.join(work, variant.replace('$', '_'))
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(os.path.join(folder, 'in'))

    # Golden: the RTL module with kept children and macros as boxes
    command = ['gatesyn', 'ref', '--top', unit]
    for parameter in parameters:
        command += ['-G', parameter]
    for box in children + MACROS:
        command += ['--blackbox', box]
    command += ['-o', 'in/golden.v', '--findings', 'in/golden.findings']
    command += ['rtl/macros/%s.v' % m for m in MACROS] + ['-f', file_list]
    command = [arg if not arg.startswith('in/') else os.path.join(folder, arg) for arg in command]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        return variant, 'reference failed: ' + result.stdout[-400:], 0.0, 1
    if golden_x == 'dont_care':
        findings = open(os.path.join(folder, 'in', 'golden.findings')).read().split('\n')
        sources = [line for line in findings if line.split(' ')[0] in X_FINDINGS]
        if sources:
            return variant, 'x in the reference beside the open pins: ' + '; '.join(sources[:4]), 0.0, 1

    # Boxes of the kept children; the macros come from their Liberty files
    boxes = split_modules(open(os.path.join(folder, 'in', 'golden.v.boxes')).read())
    with open(os.path.join(folder, 'in', 'boxes.v'), 'w') as handle:
        for name in children:
            handle.write('(* blackbox *)\n' + boxes[name])

    # Candidate: the variant with its children named as in the RTL
    for child_variant, child in children_variants(body, children):
        body = re.sub(r'(^\s*)' + re.escape(child_variant) + r'(\s)', r'\g<1>' + child + r'\2',
                      body, flags=re.M)
    with open(os.path.join(folder, 'in', 'candidate.v'), 'w') as handle:
        handle.write(body)

    extra = ", 'in/boxes.v'" if children else ''
    with open(os.path.join(folder, 'job.yaml'), 'w') as handle:
        handle.write('input_paths:\n')
        handle.write("  - ['in/golden.v'%s]\n" % extra)
        handle.write("  - ['in/candidate.v'%s]\n" % extra)
        handle.write("verilog_design1_top: '%s'\n" % unit)
        handle.write("verilog_design2_top: '%s'\n" % variant)
        handle.write('liberty_files: [%s]\n' % ', '.join("'%s'" % lib for lib in lib_list()))
        handle.write('mode: replace\n')
        handle.write('golden_x: %s\n' % golden_x)
        handle.write('coarse_cells: true\n')
        handle.write("clock: ['clk']\n")
        handle.write('report_json: report.json\n')
        handle.write('log_file: eqcheck.log\n')
        handle.write('budget_wall_s: %d\n' % budget)
        handle.write('threads: %d\n' % threads)

    start = time.time()
    with open(os.path.join(folder, 'run.log'), 'w') as log:
        code = subprocess.call(['eqcheck', '--config', 'job.yaml'], cwd=folder, stdout=log,
                               stderr=subprocess.STDOUT)
    seconds = time.time() - start
    text = open(os.path.join(folder, 'run.log'), errors='replace').read()
    verdicts = re.findall(r'Verdict: (.*)', text)
    return variant, verdicts[-1] if verdicts else 'no verdict line', seconds, code


def children_variants(body, children):
    found = []
    for line in body.splitlines():
        words = line.split()
        if len(words) >= 2:
            base = base_name(words[0], children)
            if base:
                found.append((words[0], base))
    return sorted(set(found), key=lambda pair: -len(pair[0]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--work', required=True)
    parser.add_argument('--units', required=True, help='unit:child,child ... for each kept module')
    parser.add_argument('--file-list', default='rtl/kme.f')
    parser.add_argument('--params', default='', help='unit:NAME=VALUE,NAME=VALUE ...')
    parser.add_argument('--open-pins', default='',
                        help='units whose RTL leaves inputs of a kept module open')
    parser.add_argument('--budget', type=int, default=3600)
    parser.add_argument('--threads', type=int, default=2)
    parser.add_argument('--jobs', type=int, default=1)
    parser.add_argument('--only', default=None)
    args = parser.parse_args()

    tree = {}
    for item in args.units.split():
        unit, _, kids = item.partition(':')
        tree[unit] = [kid for kid in kids.split(',') if kid]
    work = os.path.realpath(args.work)
    os.makedirs(work, exist_ok=True)
    modules = split_modules(open(args.netlist).read())
    parameters = unit_parameters(args.params, args.file_list)

    # An input of a kept module that the RTL leaves open is x in the
    # reference and a tie cell in the netlist, and the two can agree only if
    # that x may take the tie's value. Such units are proved with the x of
    # the reference as don't care.
    open_pins = set(args.open_pins.split())
    unknown = (set(parameters) | open_pins) - set(tree)
    if unknown:
        sys.exit('parameters or open pins given for modules that are no unit: ' + ', '.join(sorted(unknown)))

    jobs = []
    covered = set()
    for name, body in modules.items():
        unit = base_name(name, tree)
        if unit is None:
            sys.exit('module %s of the netlist is no unit' % name)
        covered.add(unit)
        if not args.only or args.only in name:
            jobs.append((unit, name, body, tree[unit]))
    missing = set(tree) - covered
    if missing:
        sys.exit('units missing from the netlist: ' + ', '.join(sorted(missing)))

    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(prove, unit, name, body, kids, work, args.budget, args.threads,
                               args.file_list, parameters.get(unit, []),
                               'dont_care' if unit in open_pins else 'free')
                   for unit, name, body, kids in jobs]
        for future in concurrent.futures.as_completed(futures):
            variant, verdict, seconds, code = future.result()
            word = 'PROVED' if code == 0 else 'FAIL'
            failed += code != 0
            print('%-7s %-24s %7.0f s  exit %d  %s' % (word, variant, seconds, code, verdict),
                  flush=True)
    print('%d units proved, %d not' % (len(jobs) - failed, failed))
    sys.exit(1 if failed else 0)


if __name__ == '__main__':
    main()
