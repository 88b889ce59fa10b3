#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draws one-line RTL faults for the mutant table
# =============================================================================
"""Draw RTL lines with shuf and give each a fault from a fixed operator list.

The draw is made once. Later draws only add rows, so the script refuses to
overwrite rows that exist and appends new ones with the next free numbers.
Half of the lines are drawn from control logic and half from the datapath.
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

# First test to run against a mutant of each unit
TEST_OF = {
    'regs': 'unit_regs', 'job_ctrl': 'unit_job_ctrl', 'fetch': 'fetch_two_ref',
    'window': 'unit_window', 'cur_buf': 'unit_cur_buf', 'sad': 'unit_sad_s1',
    'reuse': 'unit_reuse_s1', 'search': 'search_random_s1', 'results': 'unit_results_s1',
}

UNIT_OF = {
    'kme_regs': 'regs', 'kme_job_ctrl': 'job_ctrl', 'kme_ctu_walk': 'job_ctrl',
    'kme_fetch': 'fetch', 'kme_window': 'window', 'kme_ram_sp': 'window',
    'kme_cur_buf': 'cur_buf', 'kme_sad': 'sad', 'kme_reuse': 'reuse',
    'kme_search': 'search', 'kme_results': 'results',
}


def unit_of(path):
    name = os.path.basename(path)
    for prefix, unit in sorted(UNIT_OF.items(), key=lambda item: -len(item[0])):
        if name.startswith(prefix):
            return unit
    return None


def candidate_lines(rtl_dir):
    control, data = [], []
    for name in sorted(os.listdir(rtl_dir)):
        if not name.endswith('.v') or name == 'kme_top.v':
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


def mutate(text):
    code, _, comment = text.partition('//')
    for pattern, replacement in OPERATORS:
        new_code, count = re.subn(pattern, replacement, code, count=1)
        if count and new_code != code:
            return new_code + (('//' + comment) if comment else '')
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--table', default='dv/mutants/mutants.csv')
    parser.add_argument('--count', type=int, default=30)
    parser.add_argument('--seed', default='kme-mutants-1')
    args = parser.parse_args()

    rows = []
    if os.path.exists(args.table):
        rows = list(csv.DictReader(open(args.table)))
    taken = {(row['file'], row['line']) for row in rows}

    control, data = candidate_lines('rtl')
    control = [entry for entry in control if tuple(entry.split(':')) not in taken]
    data = [entry for entry in data if tuple(entry.split(':')) not in taken]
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
                         old=old.strip(), new=new.strip(), test=TEST_OF[unit], result='not run'))
        next_id += 1

    fields = ['id', 'unit', 'kind', 'file', 'line', 'old', 'new', 'test', 'result']
    with open(args.table, 'w', newline='') as handle:
        writer = csv.DictWriter(handle, fieldnames=fields)
        writer.writeheader()
        writer.writerows(rows)
    print(f'{len(drawn)} lines drawn, table has {len(rows)} rows')


if __name__ == '__main__':
    sys.exit(main())
