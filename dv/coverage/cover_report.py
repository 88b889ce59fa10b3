#!/usr/bin/env python3
# =============================================================================
# cover_report.py : bin counts of the top-level functional cover points
# =============================================================================
"""List every bin of the top-level covergroups with its hit count.

The input is one or more coverage files written by the Verilator build of
the top-level testbench, or their merge, or with --logs the simulator's logs,
whose COVER lines the refinement engine's testbench prints at the end of each
run. Each bin must be hit or named in the waiver file with its reason. The
exit status is 1 when a bin is neither, when a waiver of a covergroup that
the input holds names no bin, or when a file cannot be read in full.
"""
import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
SOURCE = 'kme_tb_cover.sv'
HEADER = '# SystemC::Coverage-3'


def parse_key(text):
    fields = {}
    for item in text.split('\x01'):
        if not item:
            continue
        if '\x02' not in item:
            raise ValueError(f'field without a value: {item!r}')
        name, value = item.split('\x02', 1)
        fields[name] = value
    return fields


def read_log_counts(path, counts):
    found = False
    with open(path, errors='replace') as handle:
        for number, line in enumerate(handle, 1):
            if not line.startswith('COVER '):
                continue
            fields = line.split()
            if len(fields) != 3 or fields[1].count('.') < 2 or not fields[2].isdigit():
                raise ValueError(f'{path}:{number}: unparsed line')
            counts[fields[1]] = counts.get(fields[1], 0) + int(fields[2])
            found = True
    if not found:
        raise ValueError(f'{path}: no COVER line')


def read_counts(path, counts, source):
    with open(path, errors='replace') as handle:
        lines = handle.read().splitlines()
    if not lines or lines[0].strip() != HEADER:
        raise ValueError(f'{path}: not a coverage file (first line {lines[:1]})')
    for number, line in enumerate(lines[1:], 2):
        if not line.strip() or line.startswith('#'):
            continue
        if not line.startswith("C '") or "' " not in line:
            raise ValueError(f'{path}:{number}: unparsed line')
        key, count = line[3:].rsplit("' ", 1)
        try:
            fields = parse_key(key)
            hits = int(count)
        except ValueError as error:
            raise ValueError(f'{path}:{number}: {error}')
        if fields.get('t') != 'covergroup':
            continue
        if os.path.basename(fields.get('f', '')) != source:
            continue
        name = fields.get('h')
        if not name or name.count('.') < 2:
            raise ValueError(f'{path}:{number}: bin without a full name')
        counts[name] = counts.get(name, 0) + hits


def read_waivers(path):
    waivers = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split('#', 1)[0].strip()
            if not line:
                continue
            parts = line.split(None, 1)
            if len(parts) < 2:
                sys.exit(f'{path}:{number}: waiver of {parts[0]} gives no reason')
            if parts[0] in waivers:
                sys.exit(f'{path}:{number}: {parts[0]} waived twice')
            waivers[parts[0]] = parts[1]
    return waivers


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('coverage', nargs='+', help='coverage file (coverage.dat or a merge)')
    parser.add_argument('--waivers', default=os.path.join(HERE, 'cover_waivers.txt'))
    parser.add_argument('--source', default=SOURCE, help='file of the covergroups to read')
    parser.add_argument('--logs', action='store_true', help='read COVER lines of simulator logs')
    parser.add_argument('--rst', action='store_true', help='print the bins as a reStructuredText table')
    args = parser.parse_args()

    counts = {}
    for path in args.coverage:
        try:
            if args.logs:
                read_log_counts(path, counts)
            else:
                read_counts(path, counts, args.source)
        except (OSError, ValueError) as error:
            print(f'ERROR: {error}')
            return 1
    if not counts:
        print(f'ERROR: no bin of {args.source} in {" ".join(args.coverage)}')
        return 1
    waivers = read_waivers(args.waivers)

    # Bins in covergroup order, then as the file lists them
    rows = []
    missing = []
    for name in sorted(counts, key=lambda n: n.split('.')[0]):
        hits = counts[name]
        if hits:
            state = 'hit'
        elif name in waivers:
            state = 'waived'
        else:
            state = 'MISSING'
            missing.append(name)
        rows.append((name, hits, state))
    # The waiver file serves both engines' covergroups, so a waiver is
    # stale only where the input holds its covergroup
    groups = {name.split('.')[0] for name in counts}
    stale = sorted(name for name in waivers if name not in counts and name.split('.')[0] in groups)

    width = max(len(name) for name, _, _ in rows)
    if args.rst:
        groups = [name.split('.', 1) for name, _, _ in rows]
        group_width = max(len('Covergroup'), max(len(group) for group, _ in groups))
        bin_width = max(len(rest) for _, rest in groups)
        rule = f'{"=" * group_width}  {"=" * bin_width}  {"=" * 10}  {"=" * 7}'
        print(rule)
        print(f'{"Covergroup":{group_width}s}  {"Bin":{bin_width}s}  {"Hits":>10s}  State')
        print(rule)
        for (group, rest), (_, hits, state) in zip(groups, rows):
            print(f'{group:{group_width}s}  {rest:{bin_width}s}  {hits:10d}  {state}')
        print(rule)
    else:
        for name, hits, state in rows:
            reason = f'  {waivers[name]}' if state == 'waived' else ''
            print(f'{state:8s} {name:{width}s} {hits:10d}{reason}')

    hit = sum(1 for _, _, state in rows if state == 'hit')
    waived_hit = sorted(name for name, hits, _ in rows if hits and name in waivers)
    for name in waived_hit:
        print(f'NOTE: {name} is waived but was hit {counts[name]} times')
    for name in stale:
        print(f'ERROR: waiver of {name}, which is no bin of {args.source}')
    for name in missing:
        print(f'ERROR: {name} was not hit and has no waiver')
    print(f'{len(rows)} bins: {hit} hit, {len(rows) - hit - len(missing)} waived, '
          f'{len(missing)} missing')
    return 1 if missing or stale else 0


if __name__ == '__main__':
    sys.exit(main())
