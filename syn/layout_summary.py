#!/usr/bin/env python3
# =============================================================================
# layout_summary.py : prints and checks the figures of a routed layout
# =============================================================================
import re
import sys
from pathlib import Path

build = Path(sys.argv[1])
design = sys.argv[2] if len(sys.argv) > 2 else 'kme_top'
reports = build / 'reports' / 'asap7' / design / 'base'
results = build / 'results' / 'asap7' / design / 'base'
logs = build / 'logs' / 'asap7' / design / 'base'

# Stage results
for name in ['5_2_route.odb', '6_final.odb', '6_final.v', '6_final.spef']:
    if not (results / name).is_file():
        print(f'missing result of the flow: {name}')
        sys.exit(1)

# Figures written at the end of the flow
figures_file = reports / 'kme_figures.rpt'
if not figures_file.is_file():
    print(f'missing report: {figures_file.name}')
    sys.exit(1)
figures = {}
for line in figures_file.read_text().splitlines():
    match = re.fullmatch(r'(\w+)\s+(.+?)\s*', line)
    if not match:
        print(f'unparsed line in {figures_file.name}: {line}')
        sys.exit(1)
    figures[match.group(1)] = match.group(2)

expected = ['setup_wns_wc_ps', 'setup_tns_wc_ps', 'setup_failing_wc', 'setup_wns_bc_ps',
            'hold_wns_bc_ps', 'hold_tns_bc_ps', 'hold_failing_bc', 'hold_wns_wc_ps',
            'cells', 'registers', 'macros', 'die_um', 'die_area_um2', 'core_area_um2',
            'cell_area_um2', 'macro_area_um2', 'utilization', 'unrouted_nets']
missing = [name for name in expected if name not in figures]
if missing:
    print('missing figures: ' + ', '.join(missing))
    sys.exit(1)

# Router violations, one block per violation in each report: the router's
# own report, written before the routed timing repair, and the check of the
# final database, which is the one that signs the layout off
def count_violations(name):
    path = reports / name
    if not path.is_file():
        print(f'missing report: {name}')
        sys.exit(1)
    count = 0
    for line in path.read_text().splitlines():
        if re.match(r'violation type:', line):
            count += 1
        elif not re.match(r'\s+(srcs:|bbox = )', line):
            print(f'unparsed line in {name}: {line}')
            sys.exit(1)
    return count


route_drc_count = count_violations('5_route_drc.rpt')
drc_count = count_violations('6_final_drc.rpt')
figures['drc_violations_router'] = str(route_drc_count)
figures['drc_violations'] = str(drc_count)
# The router lists at most 20,000 violations, drawn from all that it found.
if route_drc_count >= 20000:
    figures['drc_violations_router'] = f'{route_drc_count} or more'

# Stage time and peak memory, one line at the end of each stage's log
stage_seconds = 0.0
peak_kb = 0
stage_lines = 0
for log in sorted(logs.glob('*.log')):
    for match in re.finditer(r'Elapsed time: ([\d:.]+)\[h:\]min:sec\..*?Peak memory: (\d+)KB',
                             log.read_text(errors='replace')):
        seconds = 0.0
        for part in match.group(1).split(':'):
            seconds = seconds * 60 + float(part)
        stage_seconds += seconds
        peak_kb = max(peak_kb, int(match.group(2)))
        stage_lines += 1
if stage_lines == 0:
    print(f'no stage times in {logs}')
    sys.exit(1)
figures['stage_time_min'] = f'{stage_seconds / 60:.1f}'
figures['peak_memory_gb'] = f'{peak_kb / 1024 / 1024:.1f}'

for name in expected + ['drc_violations_router', 'drc_violations', 'stage_time_min', 'peak_memory_gb']:
    value = figures[name]
    if name.endswith('_ps') and re.fullmatch(r'-?\d+\.\d+', value):
        value = f'{float(value):.1f}'
    print(f'{name:22s} {value}')

# Release checks
failures = []
for name in ['setup_wns_wc_ps', 'hold_wns_bc_ps', 'hold_wns_wc_ps', 'setup_wns_bc_ps']:
    value = figures[name]
    if value == 'none':
        failures.append(f'{name} has no timed path')
    elif float(value) < 0:
        failures.append(f'{name} is negative')
if drc_count:
    failures.append('the final routed database has DRC violations')
if figures['unrouted_nets'] != '0':
    failures.append('nets are left unrouted')
for failure in failures:
    print('FAIL: ' + failure)
sys.exit(1 if failures else 0)
