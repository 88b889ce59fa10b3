#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : applies each mutant to a copy and runs its test
# =============================================================================
"""Run the rows of the mutant table whose unit is listed as live.

Each mutant is applied to a copy of rtl/ and dv/ in its own folder, and the
row's test is run there. The mutant is killed when the test fails in
simulation, the cycle watchdog included. A simulation ends at its error
limit, so that a fault that fails an assertion every cycle does not flood
the log. A copy that does not build, a changed line or a wall-clock time-out
is reported as such and fails the run.

A row whose test is "equivalence:MODULE" is a survivor that no test can see.
eqy then compares MODULE of the copy with MODULE of the tree, and the row
passes only when the proof finishes and finds them equivalent. The form
"equivalence:MODULE:pdr" proves the whole module as one partition with the
PDR engine, which suits wide combinational modules that eqy would otherwise
split into thousands of one-bit partitions.

A row whose test is "reset-equivalence:MODULE[:PREFIX...]" changes a value
that is overwritten before it is read, which eqy cannot clear because it
starts from an arbitrary state. reset_equivalence.py then proves MODULE of
the copy equal to the tree's on every cycle after a reset cycle, comparing
the outputs named PREFIX_* only while PREFIX_valid is high.

A row whose test is "start-equivalence:MODULE[:OPTION...]" is proved by
start_equivalence.py, which runs both copies from one shared start state and
a reset cycle. Each OPTION is differ=REGISTER, free=REGISTER,
idle=REGISTER, qualify=PREFIX or hold=INPUT/EVENT, passed on as the script's
option of that name, with a slash for each colon.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys


def find_test(name):
    for list_name in sorted(os.listdir('dv/tests')):
        if not list_name.endswith('.list'):
            continue
        path = os.path.join('dv/tests', list_name)
        for line in open(path):
            fields = line.split('#', 1)[0].split()
            if fields and fields[0] == name:
                return path
    return None


def file_list(path):
    includes, sources = [], []
    for line in open(path):
        line = line.strip()
        if line.startswith('+incdir+'):
            includes.append(line[len('+incdir+'):])
        elif line:
            sources.append(line)
    return includes, sources


def run_group(command, folder, timeout):
    """Run a command in its own process group and kill the group on a time-out."""
    process = subprocess.Popen(command, cwd=folder, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None, ''
    return process.returncode, output


def prove_equivalent(folder, module, timeout, whole=False):
    includes, sources = file_list('rtl/kme.f')
    for extra in ('rtl/kme_frac.f', 'rtl/kme_la.f'):
        _, more = file_list(extra)
        sources += [path for path in more if path not in sources]
    _, macros = file_list('rtl/kme_macros.f')
    include_args = ' '.join(f'-I {os.path.abspath(path)}' for path in includes)
    sections = []
    for side, root in (('gold', os.getcwd()), ('gate', os.path.abspath(folder))):
        files = ' '.join(os.path.join(root, path) for path in sources)
        models = ' '.join(os.path.join(root, path) for path in macros)
        sections.append(f'[{side}]\nread_verilog -lib {models}\n'
                        f'read_verilog {include_args} {files}\nprep -top {module}\n')
    if whole:
        config = ''.join(sections) + ('\n[collect *]\ngroup *\n'
                                      '\n[strategy pdr]\nuse sby\nengine abc pdr\nxprop off\n')
    else:
        config = ''.join(sections) + '\n[strategy simple]\nuse sat\ndepth 5\n'
    open(os.path.join(folder, 'equiv.eqy'), 'w').write(config)
    code, output = run_group(['eqy', '-f', 'equiv.eqy'], folder, timeout)
    if code is None:
        return 'time-out'
    open(os.path.join(folder, 'equiv.log'), 'w').write(output)
    return 'proved equivalent' if code == 0 else 'not proved'


def prove_from_reset(row, folder, timeout):
    fields = row['test'].split(':')
    target = re.search(r'(\w+)\s*(?:\[[^\]]*\]\s*)?<?=(?!=)', row['old'])
    if target is None:
        return 'no register on the line'
    command = [sys.executable, 'dv/mutants/reset_equivalence.py', '--gold', os.getcwd(),
               '--gate', os.path.abspath(folder), '--module', fields[1],
               '--register', target.group(1), '--work', os.path.join(folder, 'reset_proof'),
               '--timeout', str(timeout), '--qualify'] + fields[2:]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    open(os.path.join(folder, 'reset_proof.log'), 'w').write(result.stdout)
    if result.returncode == 2:
        return 'time-out'
    return 'proved equivalent' if result.returncode == 0 else 'not proved'


def prove_from_start(row, folder, timeout):
    fields = row['test'].split(':')
    target = re.search(r'(\w+)\s*(?:\[[^\]]*\]\s*)?<?=(?!=)', row['old'])
    if target is None:
        return 'no register on the line'
    command = [sys.executable, 'dv/mutants/start_equivalence.py', '--gold', os.getcwd(),
               '--gate', os.path.abspath(folder), '--module', fields[1],
               '--register', target.group(1), '--work', os.path.join(folder, 'start_proof'),
               '--timeout', str(timeout)]
    for option in fields[2:]:
        key, _, value = option.partition('=')
        if key not in ('differ', 'free', 'idle', 'qualify', 'hold') or not value:
            return 'bad proof option'
        command += [f'--{key}', value.replace('/', ':')]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    open(os.path.join(folder, 'start_proof.log'), 'w').write(result.stdout)
    if result.returncode == 2:
        return 'time-out'
    return 'proved equivalent' if result.returncode == 0 else 'not proved'


def run_one(row, build, timeout):
    folder = os.path.join(build, f'm{int(row["id"]):02d}')
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    for part in ('rtl', 'dv', 'tools', 'sw'):
        shutil.copytree(part, os.path.join(folder, part))
    target = os.path.join(folder, row['file'])
    lines = open(target).read().split('\n')
    index = int(row['line']) - 1
    if index >= len(lines) or lines[index].strip() != row['old']:
        return 'line changed'
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row['new']
    open(target, 'w').write('\n'.join(lines))
    if row['test'].startswith('reset-equivalence:'):
        return prove_from_reset(row, folder, timeout)
    if row['test'].startswith('start-equivalence:'):
        return prove_from_start(row, folder, timeout)
    if row['test'].startswith('equivalence:'):
        fields = row['test'].split(':')
        return prove_equivalent(folder, fields[1], timeout, whole=fields[2:] == ['pdr'])
    list_path = find_test(row['test'])
    if list_path is None:
        return 'test not found'
    result = subprocess.run([sys.executable, 'dv/run_tests.py', '--build', 'build', '--jobs', '1',
                             '--timeout', str(timeout), '--build-check', '--stop-early',
                             '--exact', row['test'], list_path],
                            cwd=folder, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    output = result.stdout
    if 'wall-clock timeout' in output or 'wall-clock timeout' in open_log(folder, row['test']):
        return 'time-out'
    if 'did not build' in output:
        return 'does not build'
    if not open_log(folder, row['test']):
        return 'no simulation log'
    return 'killed' if result.returncode != 0 else 'survived'


def open_log(folder, test):
    path = os.path.join(folder, 'build', 'logs', test + '.log')
    return open(path).read() if os.path.exists(path) else ''


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--table', default='dv/mutants/mutants.csv')
    parser.add_argument('--live', default='dv/mutants/live_units.txt')
    parser.add_argument('--build', default='build/mutants')
    parser.add_argument('--timeout', type=int, default=1800)
    parser.add_argument('--jobs', type=int, default=os.cpu_count() or 2)
    parser.add_argument('--rows', nargs='+', help='run only these row ids')
    parser.add_argument('--kind', choices=('all', 'sim', 'proof'), default='all',
                        help='run the simulated rows, the proved rows or both')
    parser.add_argument('--record', action='store_true',
                        help='write each outcome into the result column of the table')
    args = parser.parse_args()

    rows = list(csv.DictReader(open(args.table)))
    live = {line.strip() for line in open(args.live) if line.strip() and not line.startswith('#')}
    waived = {row['id'] for row in rows if row['result'].startswith(('waived', 'retired'))}
    selected = [row for row in rows if row['unit'] in live and row['id'] not in waived]
    if args.rows:
        selected = [row for row in selected if row['id'] in args.rows]
    if args.kind != 'all':
        proved = ('equivalence:', 'reset-equivalence:', 'start-equivalence:')
        selected = [row for row in selected if row['test'].startswith(proved) == (args.kind == 'proof')]
    if not selected:
        sys.exit('no mutant selected')
    killed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_one(row, args.build, args.timeout), selected))
    for row, outcome in zip(selected, outcomes):
        # A row recorded as survived is a listed known issue, so it runs and
        # reports but does not fail the run
        if outcome in ('killed', 'proved equivalent'):
            word = 'PASS'
            killed += 1
        elif row['result'].startswith('survived'):
            word = 'FAIL (listed known issue)'
            known += 1
        else:
            word = 'FAIL'
            failed += 1
        print(f'{word:5s} mutant {row["id"]:>3s} {row["unit"]:10s} {outcome:15s} '
              f'{row["file"]}:{row["line"]}', flush=True)
    print(f'{known} listed known issues failed and were not counted')
    print(f'{killed} passed, {failed} failed')
    if args.record:
        outcome_of = {row['id']: outcome for row, outcome in zip(selected, outcomes)}
        for row in rows:
            # A proved row keeps the reason and time written after its outcome
            outcome = outcome_of.get(row['id'], row['result'])
            if row['result'].split(':')[0] != outcome:
                row['result'] = outcome
        with open(args.table, 'w', newline='') as handle:
            writer = csv.DictWriter(handle, fieldnames=list(rows[0].keys()), lineterminator='\n')
            writer.writeheader()
            writer.writerows(rows)
    sys.exit(1 if failed else 0)


if __name__ == '__main__':
    main()
