#!/usr/bin/env python3
# =============================================================================
# run_tests.py : runs a test list in the simulator
# =============================================================================
"""Run the rows of a test list and print one summary line.

Each non-comment row is: name, file list, top, C sources (or -), seed,
plusargs (or -), status (pass or known). A known row is a listed known issue:
it runs and reports, but its failure does not fail the run. A row counts as
passed only when the simulator exits 0 and the log holds 'TEST PASSED'.
"""
import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import time


def parse(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split('#', 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 7:
                sys.exit(f'{path}:{number}: expected 7 fields, got {len(fields)}')
            name, flist, top, csrc, seed, plusargs = fields[:6]
            status = fields[6]
            if status not in ('pass', 'known'):
                sys.exit(f'{path}:{number}: status must be pass or known')
            rows.append(dict(name=name, flist=flist, top=top,
                             csrc='' if csrc == '-' else csrc.replace(',', ' '),
                             seed=seed,
                             plusargs='' if plusargs == '-' else plusargs.replace(',', ' '),
                             status=status))
    return rows


def builds(row):
    template = os.environ.get('SIM_LINT_TEMPLATE')
    if not template:
        return False
    command = template.format(flist=row['flist'], csrc=row['csrc'], top=row['top'])
    result = subprocess.run(shlex.split(command), stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    return result.returncode == 0


def run(row, build, timeout, build_check=False, stop_early=False):
    if build_check and not builds(row):
        return row, False, 'did not build', 0.0
    template = os.environ.get('SIM_TEMPLATE')
    if not template:
        return row, False, 'SIM_TEMPLATE is not set', 0.0
    plusargs = row['plusargs']
    if stop_early:
        if not os.environ.get('SIM_STOP_OPTIONS'):
            return row, False, 'SIM_STOP_OPTIONS is not set', 0.0
        plusargs = os.environ['SIM_STOP_OPTIONS'] + ' ' + plusargs
    # +random_init starts kme_top from a random image, +random_init=MODULE
    # another top
    words = plusargs.split()
    module = 'kme_top' if '+random_init' in words else None
    for word in words:
        if word.startswith('+random_init='):
            module = word.split('=', 1)[1]
    if module:
        plusargs = plusargs + ' ' + os.environ.get('SIM_RANDOM_INIT', '').format(seed=row['seed'],
                                                                               module=module)
    command = template.format(flist=row['flist'], csrc=row['csrc'], top=row['top'],
                              seed=row['seed'], cache=os.path.join(build, 'cache', row['top']),
                              plusargs=plusargs)
    log_path = os.path.join(build, 'logs', row['name'] + '.log')
    start = time.time()
    try:
        result = subprocess.run(shlex.split(command), stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, timeout=timeout, text=True)
        output = result.stdout
        code = result.returncode
    except subprocess.TimeoutExpired as error:
        output = (error.stdout or b'').decode(errors='replace') if isinstance(error.stdout, bytes) else (error.stdout or '')
        output += f'\nwall-clock timeout after {timeout} s\n'
        code = -1
    with open(log_path, 'w') as handle:
        handle.write(command + '\n' + output)
    passed = code == 0 and 'TEST PASSED' in output and 'TEST FAILED' not in output
    return row, passed, log_path, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('lists', nargs='+')
    parser.add_argument('--build', default='build')
    parser.add_argument('--jobs', type=int, default=os.cpu_count() or 2)
    parser.add_argument('--timeout', type=int, default=1800)
    parser.add_argument('--only', default=None, help='run rows whose name contains this')
    parser.add_argument('--exact', default=None, help='run the row of this name')
    parser.add_argument('--build-check', action='store_true', help='check that each row builds first')
    parser.add_argument('--stop-early', action='store_true',
                        help='end each simulation at the error limit of SIM_STOP_OPTIONS')
    args = parser.parse_args()
    os.makedirs(os.path.join(args.build, 'logs'), exist_ok=True)
    rows = [row for path in args.lists for row in parse(path)]
    if args.only:
        rows = [row for row in rows if args.only in row['name']]
    if args.exact:
        rows = [row for row in rows if row['name'] == args.exact]
    if not rows:
        sys.exit('no test selected')
    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run, row, args.build, args.timeout, args.build_check,
                               args.stop_early) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, ok, log, seconds = future.result()
            if ok:
                word = 'PASS' if row['status'] == 'pass' else 'PASS (listed known issue)'
                passed += 1
            elif row['status'] == 'known':
                word = 'FAIL (listed known issue)'
                known += 1
            else:
                word = 'FAIL'
                failed += 1
            print(f'{word:28s} {row["name"]:40s} {seconds:7.1f} s  {log}', flush=True)
    print(f'{known} listed known issues failed and were not counted')
    print(f'{passed} passed, {failed} failed')
    sys.exit(1 if failed else 0)


if __name__ == '__main__':
    main()
