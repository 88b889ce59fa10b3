#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draws one-line RTL faults for the mutant table
# =============================================================================
"""Draw RTL lines with shuf and give each a fault from a fixed operator list.

The draw is made once. Later draws only add rows, so the script refuses to
overwrite rows that exist and appends new ones with the next free numbers.
Half of the lines are drawn from control logic and half from the datapath.
With --files and --per-file, each named file is topped up to that many live
rows, and the control share is spread over the files so that the whole draw
stays half control where the files have the lines for it.
"""
import argparse
import csv
import os
import re
import subprocess
import sys

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    (r'==', '!='),
    (r'!=', '=='),
    (r'&&', '||'),
    (r'\|\|', '&&'),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r'(?<![<>=!])>=', '>'),
    (r'(?<![<>=!])<(?![<=])', '<='),
    (r'(?<![<>=!-])>(?![>=])', '>='),
    (r' \+ ', ' - '),
    (r' - ', ' + '),
    (r'(?<![&|~!])&(?![&])', '|'),
    (r'(?<![&|~!])\|(?![|])', '&'),
    (r'!(?!=)', ''),
    (r'~', ''),
]

CONTROL_WORDS = re.compile(
    r'valid|ready|state|count|full|empty|done|stop|clear|release|claim|land|'
    r'busy|idle|flag|first|last|pointer|level|pending|grant|select|start')

# First test to run against a mutant of each unit, and of files whose unit
# test does not build them
TEST_OF_FILE = {
    'kme_ram_sp': 'unit_window_ram_sp',
}

TEST_OF = {
    'regs': 'unit_regs', 'job_ctrl': 'unit_job_ctrl', 'fetch': 'fetch_two_ref',
    'fetch_field': 'fetch_fields', 'window': 'unit_window', 'cur_buf': 'unit_cur_buf',
    'sad': 'unit_sad_s1', 'reuse': 'unit_reuse_s1', 'search': 'search_random_s1',
    'dispatch': 'dispatch_random_s1', 'pred': 'pred_random_s1', 'results': 'unit_results_s1',
    'frac_regs': 'unit_frac_regs', 'frac_input': 'unit_frac_input', 'frac_seq': 'frac_seq_random_s1',
    'frac_interp': 'unit_frac_interp_s1', 'frac_satd': 'unit_frac_satd_s1',
    'frac_lane': 'unit_frac_lane_random_s1', 'frac_bi': 'unit_frac_bi_random_s1',
    'frac_results': 'frac_results_s1',
    'la_intra': 'unit_la_intra_random10_s1', 'la_results': 'unit_la_results_s1',
    'la_write': 'la_write_random_10',
}

UNIT_OF = {
    'kme_regs': 'regs', 'kme_job_ctrl': 'job_ctrl', 'kme_ctu_walk': 'job_ctrl',
    'kme_fetch': 'fetch', 'kme_window': 'window', 'kme_ram_sp': 'window',
    'kme_cur_buf': 'cur_buf', 'kme_sad': 'sad', 'kme_reuse': 'reuse',
    'kme_search': 'search', 'kme_search_dispatch': 'dispatch', 'kme_pred': 'pred',
    'kme_fetch_field': 'fetch_field', 'kme_results': 'results',
    'kme_frac_regs': 'frac_regs', 'kme_frac_input': 'frac_input', 'kme_frac_seq': 'frac_seq',
    'kme_frac_interp': 'frac_interp', 'kme_frac_satd': 'frac_satd', 'kme_frac_hadamard8': 'frac_satd',
    'kme_frac_lane': 'frac_lane', 'kme_frac_bi': 'frac_bi', 'kme_frac_results': 'frac_results',
    'kme_la_intra': 'la_intra', 'kme_la_results': 'la_results', 'kme_la_write': 'la_write',
}


def unit_of(path):
    name = os.path.basename(path)
    for prefix, unit in sorted(UNIT_OF.items(), key=lambda item: -len(item[0])):
        if name.startswith(prefix):
            return unit
    return None


def test_of(path):
    name = os.path.basename(path)[:-len('.v')]
    return TEST_OF_FILE.get(name, TEST_OF[unit_of(path)])


def candidate_lines(rtl_dir):
    control, data = [], []
    for name in sorted(os.listdir(rtl_dir)):
        if not name.endswith('.v') or name in ('kme_top.v', 'kme_frac_top.v'):
            continue
        path = os.path.join(rtl_dir, name)
        if unit_of(path) is None:
            continue
        for number, text in enumerate(open(path), 1):
            code = text.split('//', 1)[0]
            stripped = code.strip()
            if not stripped or stripped.startswith(('input', 'output', 'wire', 'reg',
                                                    'localparam', 'parameter', '`', 'module')):
                continue
            if not any(re.search(pattern, code) for pattern, _ in OPERATORS):
                continue
            entry = f'{path}:{number}'
            (control if CONTROL_WORDS.search(code) else data).append(entry)
    return control, data


def added_lines(commit):
    """Lines of rtl/ added or changed since the given commit, as path:number."""
    diff = subprocess.run(['git', 'diff', '-U0', commit, '--', 'rtl'], stdout=subprocess.PIPE,
                          text=True, check=True).stdout
    added, path = set(), None
    for line in diff.splitlines():
        if line.startswith('+++ '):
            path = line[6:] if line.startswith('+++ b/') else None
        elif line.startswith('@@') and path:
            span = re.search(r'\+(\d+)(?:,(\d+))?', line)
            start, length = int(span.group(1)), int(span.group(2) or '1')
            added.update(f'{path}:{number}' for number in range(start, start + length))
    return added


def shuf(entries, count, seed):
    source = subprocess.run(['openssl', 'enc', '-aes-256-ctr', '-pass', f'pass:{seed}',
                             '-nosalt', '-pbkdf2'], input=b'\0' * 65536,
                            stdout=subprocess.PIPE, check=True).stdout
    random_file = f'/tmp/kme_mutant_random_{os.getpid()}'
    with open(random_file, 'wb') as handle:
        handle.write(source)
    try:
        result = subprocess.run(['shuf', '-n', str(count), f'--random-source={random_file}'],
                                input='\n'.join(entries) + '\n', stdout=subprocess.PIPE,
                                text=True, check=True)
    finally:
        os.remove(random_file)
    return [line for line in result.stdout.splitlines() if line]


def split_by_file(control, data, rows, files, per_file):
    """Control and data counts per named file that top each up to per_file rows.

    A file lacking control lines takes data lines instead and the other way
    round. Control draws then move to the files that have data to spare
    until the whole draw is half control or no file can move further.
    """
    live = {}
    for row in rows:
        if not row['result'].startswith('retired'):
            live[row['file']] = live.get(row['file'], 0) + 1
    plan = {}
    for path in files:
        have_control = sum(entry.startswith(path + ':') for entry in control)
        have_data = sum(entry.startswith(path + ':') for entry in data)
        wanted = min(max(per_file - live.get(path, 0), 0), have_control + have_data)
        low = max(wanted - have_data, 0)
        high = min(wanted, have_control)
        plan[path] = dict(wanted=wanted, low=low, high=high, control=max(low, min(wanted // 2, high)))
    target = sum(part['wanted'] for part in plan.values()) // 2
    while sum(part['control'] for part in plan.values()) < target:
        open_files = [path for path, part in plan.items() if part['control'] < part['high']]
        if not open_files:
            break
        path = max(open_files, key=lambda name: (plan[name]['wanted'] - 2 * plan[name]['control'],
                                                 -files.index(name)))
        plan[path]['control'] += 1
    while sum(part['control'] for part in plan.values()) > target:
        open_files = [path for path, part in plan.items() if part['control'] > part['low']]
        if not open_files:
            break
        path = max(open_files, key=lambda name: (2 * plan[name]['control'] - plan[name]['wanted'],
                                                 -files.index(name)))
        plan[path]['control'] -= 1
    return {path: (part['control'], part['wanted'] - part['control']) for path, part in plan.items()}


def mutate(text):
    code, _, comment = text.partition('//')
    for pattern, replacement in OPERATORS:
        new_code, count = re.subn(pattern, replacement, code, count=1)
        if count and new_code != code:
            return new_code + (('//' + comment) if comment else '')
    return None


def relocate(rows):
    """Follow each row's line after edits, and retire the rows whose line is gone.

    A line that moved, or that only changed its spacing, is found again by
    its text with spacing ignored when that text occurs once in the file. A
    line whose text no longer occurs, or occurs more than once, is gone. Its
    row stays in the table as retired, so that its number is never reused,
    and is no longer run.
    """
    def squeeze(text):
        return ' '.join(text.split())

    kept = []
    for row in rows:
        if row['result'].startswith('retired'):
            kept.append(row)
            continue
        lines = [line.strip() for line in open(row['file']).read().split('\n')] \
            if os.path.exists(row['file']) else []
        index = int(row['line']) - 1
        if index < len(lines) and lines[index] == row['old']:
            kept.append(row)
            continue
        matches = [number for number, text in enumerate(lines, 1)
                   if squeeze(text) == squeeze(row['old'])]
        if len(matches) != 1:
            print(f'row {row["id"]}: {row["file"]} line {row["line"]} is gone, row retired')
            row['result'] = 'retired: line gone'
            kept.append(row)
            continue
        text = lines[matches[0] - 1]
        if text != row['old']:
            new = mutate(text)
            if new is None or squeeze(new) != squeeze(row['new']):
                print(f'row {row["id"]}: {row["file"]} line {row["line"]} is gone, row retired')
                row['result'] = 'retired: line gone'
                kept.append(row)
                continue
            row['old'], row['new'] = text, new.strip()
        print(f'row {row["id"]}: {row["file"]} line {row["line"]} moved to {matches[0]}')
        row['line'] = str(matches[0])
        kept.append(row)
    return kept


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--table', default='dv/mutants/mutants.csv')
    parser.add_argument('--count', type=int, default=30)
    parser.add_argument('--seed', default='kme-mutants-1')
    parser.add_argument('--since', help='draw only from lines added since this commit')
    parser.add_argument('--files', nargs='+', help='draw only from these RTL files')
    parser.add_argument('--per-file', type=int,
                        help='with --files, top each file up to this many live rows')
    parser.add_argument('--relocate', action='store_true',
                        help='only follow moved lines and drop rows whose line is gone')
    args = parser.parse_args()

    rows = []
    if os.path.exists(args.table):
        rows = list(csv.DictReader(open(args.table)))
    fields = ['id', 'unit', 'kind', 'file', 'line', 'old', 'new', 'test', 'result']
    if args.relocate:
        rows = relocate(rows)
        with open(args.table, 'w', newline='') as handle:
            writer = csv.DictWriter(handle, fieldnames=fields, lineterminator='\n')
            writer.writeheader()
            writer.writerows(rows)
        return 0
    taken = {(row['file'], row['line']) for row in rows}

    control, data = candidate_lines('rtl')
    if args.since:
        fresh = added_lines(args.since)
        control = [entry for entry in control if entry in fresh]
        data = [entry for entry in data if entry in fresh]
    control = [entry for entry in control if tuple(entry.split(':')) not in taken]
    data = [entry for entry in data if tuple(entry.split(':')) not in taken]
    if args.files and args.per_file:
        drawn = []
        for path, (control_count, data_count) in split_by_file(control, data, rows, args.files,
                                                               args.per_file).items():
            own_control = [entry for entry in control if entry.startswith(path + ':')]
            own_data = [entry for entry in data if entry.startswith(path + ':')]
            if control_count:
                drawn += [(entry, 'control') for entry in
                          shuf(own_control, control_count, f'{args.seed}-{path}-control')]
            if data_count:
                drawn += [(entry, 'data') for entry in
                          shuf(own_data, data_count, f'{args.seed}-{path}-data')]
    else:
        if args.files:
            control = [entry for entry in control if entry.split(':')[0] in args.files]
            data = [entry for entry in data if entry.split(':')[0] in args.files]
        half = args.count // 2
        drawn = [(entry, 'control') for entry in shuf(control, half, args.seed + '-control')]
        drawn += [(entry, 'data') for entry in shuf(data, args.count - half, args.seed + '-data')]

    next_id = 1 + max([int(row['id']) for row in rows] or [0])
    for entry, kind in drawn:
        path, number = entry.rsplit(':', 1)
        old = open(path).read().splitlines()[int(number) - 1]
        new = mutate(old)
        if new is None:
            continue
        unit = unit_of(path)
        rows.append(dict(id=str(next_id), unit=unit, kind=kind, file=path, line=number,
                         old=old.strip(), new=new.strip(), test=test_of(path), result='not run'))
        next_id += 1

    with open(args.table, 'w', newline='') as handle:
        writer = csv.DictWriter(handle, fieldnames=fields, lineterminator='\n')
        writer.writeheader()
        writer.writerows(rows)
    print(f'{len(drawn)} lines drawn, table has {len(rows)} rows')


if __name__ == '__main__':
    sys.exit(main())
