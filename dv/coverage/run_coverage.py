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
# The search and record input benches call their module tasks from many
# places, Verilator inlines every call, and gcc spends over ten minutes
# optimizing the one function that results. Those benches are compiled
# unoptimized, which costs less than it saves.
UNOPTIMIZED = {'tb_search', 'tb_frac_input'}
# Benches compiled with every job rather than one
LARGE = {'tb_top', 'tb_frac_top', 'tb_system'}
SHIPPED = re.compile(r'^rtl/[^/]+\.v$')
FILES = re.compile(r'^rtl/')
KINDS = ('line', 'branch')
lock = threading.Lock()


def say(text):
    with lock:
        print(text, flush=True)


# -----------------------------------------------------------------------------
# Rows and file lists
# -----------------------------------------------------------------------------
def select(spec):
    """Rows of a test list, or of LIST:NAME,NAME the named rows alone."""
    path, _, names = spec.partition(':')
    rows = parse(path)
    if not names:
        return rows
    wanted = names.split(',')
    unknown = sorted(set(wanted) - {row['name'] for row in rows})
    if unknown:
        sys.exit(f'{path}: no row named {", ".join(unknown)}')
    return [row for row in rows if row['name'] in wanted]


def names_file(flist, name):
    """Whether a file list, or one that it includes, names a file of this name."""
    for line in open(flist):
        words = line.split('//', 1)[0].split()
        if len(words) == 2 and words[0] == '-f':
            if names_file(words[1], name):
                return True
        elif len(words) == 1 and os.path.basename(words[0]) == name:
            return True
    return False


# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------
def build(bench, folder, threads, optimize, config):
    """Verilate, then compile with make, so that a later build with another
    job count finds its objects up to date."""
    flist, top, csrc = bench
    # Only the code that runs every cycle is optimized. The cold code holds
    # one coverage set-up function with a call per point (over 10,000 in a
    # refinement lane), and gcc takes many minutes on it at -O1 but seconds
    # at -O0.
    commands = [['verilator', '--main', '--exe', '--timing', '--assert', '--coverage-line', '--coverage-user',
                 '--x-initial', 'unique', '-Wno-fatal', '-Wno-lint', '-Wno-style',
                 '--top-module', top, '-Mdir', folder, config, '-f', flist]
                + csrc.split(),
                ['make', '-C', folder, '-f', f'V{top}.mk', '-j', str(threads),
                 f'OPT_FAST={optimize}', 'OPT_SLOW=-O0']]
    log = folder + '.log'
    code = 0
    steps = []
    with open(log, 'w') as handle:
        for command in commands:
            handle.write(shlex.join(command) + '\n')
            handle.flush()
            start = time.time()
            code = code or subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode
            steps.append(time.time() - start)
    say(f'{"BUILT" if code == 0 else "BUILD FAILED":28s} {top:40s} {sum(steps):7.1f} s  {log} '
        f'(Verilator {steps[0]:.0f} s, compiler {steps[1]:.0f} s)')
    return code == 0, sum(steps)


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
    parser.add_argument('lists', nargs='+', help='test lists, each as LIST or LIST:NAME,NAME')
    parser.add_argument('--build', default='build/coverage')
    parser.add_argument('--jobs', type=int, default=os.cpu_count() or 2)
    parser.add_argument('--optimize', default='-O1')
    parser.add_argument('--timeout', type=int, default=1800)
    parser.add_argument('--exclusions', default='dv/coverage/exclusions.txt')
    parser.add_argument('--config', default=CONFIG, help='Verilator configuration file of the coverage points')
    parser.add_argument('--target', type=float, default=90.0)
    parser.add_argument('--shipped', default=SHIPPED_LIST,
                        help='file list of the block whose RTL is measured')
    parser.add_argument('--files', default='^rtl/',
                        help='pattern of the measured files of that list')
    parser.add_argument('--cover-report', default='dv/coverage/cover_report.py',
                        help='bin report of the functional cover points')
    parser.add_argument('--cover-top', default='tb_top',
                        help='bench whose covergroups the report reads')
    parser.add_argument('--cover-source', default=None,
                        help='file of those covergroups, the report\'s own default when not given')
    parser.add_argument('--merge-only', action='store_true',
                        help='report on the coverage files of an earlier run')
    args = parser.parse_args()
    SHIPPED_LIST = args.shipped
    FILES = re.compile(args.files)
    for folder in ('logs', 'data', 'obj'):
        os.makedirs(os.path.join(args.build, folder), exist_ok=True)

    rows = [row for spec in args.lists for row in select(spec)]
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
    order = sorted(benches, key=lambda bench: (bench[1] not in LARGE, -len(benches[bench])))
    large_build = threading.Lock()
    build_times = {}

    def build_and_queue(bench):
        # Benches that share a top but not a file list build apart
        folder = os.path.join(args.build, 'obj', bench[1] + '_' + re.sub(r'\W', '_', bench[0]))
        optimize = '-O0' if bench[1] in UNOPTIMIZED else args.optimize
        if bench[1] in LARGE:
            # One large build at a time, to bound the compiler's memory
            with large_build:
                built, seconds = build(bench, folder, args.jobs, optimize, args.config)
        else:
            built, seconds = build(bench, folder, 1, optimize, args.config)
        build_times[bench] = seconds
        if not built:
            return False
        binary = os.path.join(folder, 'V' + bench[1])
        for row in sorted(benches[bench], key=lambda row: -history.get(row['name'], 0)):
            pending.append((row, pool.submit(run, row, binary, args.build, args.timeout)))
        return True

    # Every build and run takes one job from one pool. A top-level bench is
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
        say(f'Builds {sum(build_times.values()):.0f} s, runs {sum(durations.values()):.0f} s, '
            f'summed over {len(build_times)} benches and {len(durations)} rows')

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

    # Functional cover points of the top-level testbench. A bench whose file
    # list names no covergroup file has no bin to count, which is said.
    covered = [bench for bench in benches if bench[1] == args.cover_top]
    source = args.cover_source or 'kme_tb_cover.sv'
    if covered and not any(names_file(bench[0], source) for bench in covered):
        say(f'\nFunctional cover points: {args.cover_top} does not read {source}, so no bin is counted')
    elif covered:
        command = [sys.executable, args.cover_report] + (['--source', source] if args.cover_source else [])
        code = subprocess.run(command + [merged]).returncode
        if code != 0:
            failures.append('functional cover points: a bin is neither hit nor waived, or the file is unreadable')

    say(f'\nWall time {time.time() - start:.0f} s, points not hit in '
        f'{os.path.join(args.build, "missed.txt")}')
    for failure in failures:
        say(f'ERROR: {failure}')
    sys.exit(1 if failures else 0)


if __name__ == '__main__':
    main()
