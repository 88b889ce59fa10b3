#!/usr/bin/env python3
# =============================================================================
# run_coverage.py : line and branch coverage of the shipped RTL
# =============================================================================
import argparse
import collections
import concurrent.futures
import fnmatch
import json
import os
import re
import shlex
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..'))
from run_tests import parse  # noqa: E402

CONFIG = 'dv/coverage/coverage.vlt'
SHIPPED_LIST = 'rtl/kme.f'
# The search bench calls its module tasks from many places, Verilator inlines
# every call, and gcc spends over ten minutes optimizing the one function that
# results. That bench is compiled unoptimized, which costs less than it saves.
UNOPTIMIZED = {'tb_search'}
SHIPPED = re.compile(r'^rtl/[^/]+\.v$')
FILES = re.compile(r'^rtl/')
KINDS = ('line', 'branch')
lock = threading.Lock()


def say(text):
    with lock:
        print(text, flush=True)


# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------
def build(bench, folder, threads, optimize):
    """Verilate, then compile with make, so that a later build with another
    job count finds its objects up to date."""
    flist, top, csrc = bench
    commands = [['verilator', '--main', '--exe', '--timing', '--assert', '--coverage-line', '--coverage-user',
                 '--x-initial', 'unique', '-Wno-fatal', '-Wno-lint', '-Wno-style',
                 '--top-module', top, '-Mdir', folder, CONFIG, '-f', flist]
                + csrc.split() + ['-CFLAGS', optimize],
                ['make', '-C', folder, '-f', f'V{top}.mk', '-j', str(threads)]]
    start = time.time()
    log = folder + '.log'
    code = 0
    with open(log, 'w') as handle:
        for command in commands:
            handle.write(shlex.join(command) + '\n')
            handle.flush()
            code = code or subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode
    say(f'{"BUILT" if code == 0 else "BUILD FAILED":28s} {top:40s} {time.time() - start:7.1f} s  {log}')
    return code == 0


def run(row, binary, build_dir, timeout):
    data = os.path.join(build_dir, 'data', row['name'] + '.dat')
    log = os.path.join(build_dir, 'logs', row['name'] + '.log')
    if os.path.exists(data):
        os.remove(data)

    # The simulator starts kme_top alone from a random two-state image, while
    # Verilator can only randomize every variable left uninitialized.
    plusargs = row['plusargs'].split()
    if '+random_init' in plusargs:
        plusargs.append('+verilator+rand+reset+2')
    command = [binary] + plusargs + [f'+verilator+seed+{row["seed"]}',
                                     f'+verilator+coverage+file+{data}']
    start = time.time()
    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, errors='replace', timeout=timeout)
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired:
        output, code = f'wall-clock timeout after {timeout} s\n', -1
    with open(log, 'w') as handle:
        handle.write(shlex.join(command) + '\n' + output)
    passed = code == 0 and 'TEST PASSED' in output and 'TEST FAILED' not in output
    return passed, log, time.time() - start


# -----------------------------------------------------------------------------
# Coverage file
# -----------------------------------------------------------------------------
def read_points(path):
    """Return {key without hierarchy: count} of the shipped RTL."""
    points = collections.Counter()
    with open(path, errors='replace') as handle:
        header = handle.readline()
        if not header.startswith('# SystemC::Coverage'):
            sys.exit(f'{path}: not a coverage file')
        for number, line in enumerate(handle, 2):
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip('\n'))
            if not match:
                sys.exit(f'{path}:{number}: unparsed line')
            fields = dict(item.split('\x02', 1) for item in match.group(1).split('\x01') if item)
            if fields.get('t') not in KINDS or not SHIPPED.match(fields.get('f', '')) \
                    or not FILES.match(fields.get('f', '')):
                continue
            key = (fields['f'], int(fields['l']), int(fields.get('n', 0)), fields['t'],
                   fields.get('o', ''))
            points[key] = max(points[key], int(match.group(2)))
    return points


def read_exclusions(path):
    entries = []
    for number, line in enumerate(open(path), 1):
        line = line.split('#', 1)[0].strip()
        if not line:
            continue
        fields = line.split(None, 3)
        if len(fields) < 4 or not fields[1].isdigit():
            sys.exit(f'{path}:{number}: expected file, line, point and reason')
        entries.append(dict(where=f'{path}:{number}', file=fields[0], line=int(fields[1]),
                            point=fields[2], reason=fields[3]))
    return entries


def apply_exclusions(points, entries):
    problems = []
    say('')
    say('Exclusions (points removed, of which hit)')
    for entry in entries:
        removed = [key for key in points
                   if key[0] == entry['file'] and key[1] == entry['line']
                   and fnmatch.fnmatch(f'{key[3]}:{key[4]}', entry['point'])]
        hit = sum(1 for key in removed if points[key] > 0)
        place = f'{entry["file"]}:{entry["line"]}'
        say(f'  {place:30s} {entry["point"]:16s} {len(removed):3d} {hit:3d}')
        if not removed:
            problems.append(f'{entry["where"]}: exclusion matches no point')
        # A random start can take a default arm before the first reset, so a
        # reached exclusion is shown in the table rather than failed.
        for key in removed:
            del points[key]
    return problems


def report(points, target):
    totals = {kind: [0, 0] for kind in KINDS}
    files = collections.defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    for line in open(SHIPPED_LIST):
        if SHIPPED.match(line.strip()) and FILES.match(line.strip()):
            files[line.strip()]
    for key, count in points.items():
        for table in (files[key[0]], totals):
            table[key[3]][0] += count > 0
            table[key[3]][1] += 1

    def figure(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    say('')
    say(f'{"File":32s} {"Lines":>13s} {"%":>6s} {"Branches":>13s} {"%":>6s}')
    for name in sorted(files) + ['Total']:
        table = totals if name == 'Total' else files[name]
        line, branch = table['line'], table['branch']
        flag = '' if min(figure(line), figure(branch)) >= target else '  under target'
        shown = [f'{figure(pair):6.1f}' if pair[1] else '     -' for pair in (line, branch)]
        say(f'{name:32s} {line[0]:6d}/{line[1]:<6d} {shown[0]} '
            f'{branch[0]:6d}/{branch[1]:<6d} {shown[1]}{flag}')
    return [f'total {kind} coverage {figure(totals[kind]):.1f} % is under {target} %'
            for kind in KINDS if figure(totals[kind]) < target]


def missed(points, path):
    with open(path, 'w') as handle:
        for key in sorted(key for key, count in points.items() if count == 0):
            handle.write(f'{key[0]}:{key[1]}:{key[2]} {key[3]} {key[4]}\n')


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    global SHIPPED_LIST, FILES
    parser = argparse.ArgumentParser()
    parser.add_argument('lists', nargs='+')
    parser.add_argument('--build', default='build/coverage')
    parser.add_argument('--jobs', type=int, default=os.cpu_count() or 2)
    parser.add_argument('--optimize', default='-O1')
    parser.add_argument('--timeout', type=int, default=1800)
    parser.add_argument('--exclusions', default='dv/coverage/exclusions.txt')
    parser.add_argument('--target', type=float, default=90.0)
    parser.add_argument('--shipped', default=SHIPPED_LIST,
                        help='file list of the block whose RTL is measured')
    parser.add_argument('--files', default='^rtl/',
                        help='pattern of the measured files of that list')
    parser.add_argument('--cover-report', default='dv/coverage/cover_report.py',
                        help='bin report of the functional cover points, run when tb_top is built')
    parser.add_argument('--merge-only', action='store_true',
                        help='report on the coverage files of an earlier run')
    args = parser.parse_args()
    SHIPPED_LIST = args.shipped
    FILES = re.compile(args.files)
    for folder in ('logs', 'data', 'obj'):
        os.makedirs(os.path.join(args.build, folder), exist_ok=True)

    rows = [row for path in args.lists for row in parse(path)]
    benches = collections.defaultdict(list)
    for row in rows:
        benches[(row['flist'], row['top'], row['csrc'])].append(row)

    # Longest runs first, by the times of the last run
    history_path = os.path.join(args.build, 'durations.json')
    history = json.load(open(history_path)) if os.path.exists(history_path) else {}
    durations = {}
    start = time.time()
    failures = []
    passed = known = 0
    pending = []
    order = sorted(benches, key=lambda bench: -len(benches[bench]))

    def build_and_queue(bench):
        # Benches that share a top but not a file list build apart
        folder = os.path.join(args.build, 'obj', bench[1] + '_' + re.sub(r'\W', '_', bench[0]))
        threads = args.jobs if bench[1] == 'tb_top' else 1
        optimize = '-O0' if bench[1] in UNOPTIMIZED else args.optimize
        if not build(bench, folder, threads, optimize):
            return False
        binary = os.path.join(folder, 'V' + bench[1])
        for row in sorted(benches[bench], key=lambda row: -history.get(row['name'], 0)):
            pending.append((row, pool.submit(run, row, binary, args.build, args.timeout)))
        return True

    # Every build and run takes one job from one pool. The top-level bench is
    # compiled with every job, so the runs of the small benches fill the cores
    # while it compiles.
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
    built = {} if args.merge_only else {bench: pool.submit(build_and_queue, bench) for bench in order}
    failures += [f'{bench[1]} ({bench[0]}) did not build' for bench, future in built.items()
                 if not future.result()]

    data_files = []
    if args.merge_only:
        data_files = [path for path in (os.path.join(args.build, 'data', row['name'] + '.dat')
                                        for row in rows) if os.path.exists(path)]
        say(f'{len(data_files)} coverage files of {len(rows)} rows')
    for row, future in pending:
        ok, log, seconds = future.result()
        durations[row['name']] = round(seconds, 1)
        data = os.path.join(args.build, 'data', row['name'] + '.dat')
        if ok:
            word = 'PASS' if row['status'] == 'pass' else 'PASS (listed known issue)'
            passed += 1
        elif row['status'] == 'known':
            word = 'FAIL (listed known issue)'
            known += 1
        else:
            word = 'FAIL'
            failures.append(f'{row["name"]} failed, see {log}')
        if os.path.exists(data):
            data_files.append(data)
        elif row['status'] == 'pass':
            failures.append(f'{row["name"]} wrote no coverage file')
        else:
            say(f'{row["name"]} wrote no coverage file, not counted')
        say(f'{word:28s} {row["name"]:40s} {seconds:7.1f} s  {log}')
    pool.shutdown()
    if not args.merge_only:
        history.update(durations)
        json.dump(history, open(history_path, 'w'), indent=0, sort_keys=True)
        say(f'{known} listed known issues failed and were not counted')
        say(f'{passed} passed, {len(failures)} failed')

    # Merge, then fold the instances and benches of each point together
    merged = os.path.join(args.build, 'coverage.dat')
    if not data_files:
        sys.exit('no coverage file was written')
    code = subprocess.run(['verilator_coverage', '--write', merged] + data_files,
                          stdout=subprocess.DEVNULL).returncode
    if code != 0 or not os.path.exists(merged):
        sys.exit('verilator_coverage could not merge the coverage files')
    points = read_points(merged)
    if not points:
        sys.exit(f'{merged}: no line or branch point of the shipped RTL')
    failures += apply_exclusions(points, read_exclusions(args.exclusions))
    missed(points, os.path.join(args.build, 'missed.txt'))
    failures += report(points, args.target)

    # Functional cover points of the top-level testbench
    if any(bench[1] == 'tb_top' for bench in benches):
        code = subprocess.run([sys.executable, args.cover_report, merged]).returncode
        if code != 0:
            failures.append('functional cover points: a bin is neither hit nor waived, or the file is unreadable')

    say(f'\nWall time {time.time() - start:.0f} s, points not hit in '
        f'{os.path.join(args.build, "missed.txt")}')
    for failure in failures:
        say(f'ERROR: {failure}')
    sys.exit(1 if failures else 0)


if __name__ == '__main__':
    main()
