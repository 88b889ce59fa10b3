#!/usr/bin/env python3
# =============================================================================
# layout_summary.py : prints and checks the figures of a routed layout
# =============================================================================
import re
import sys
from pathlib import Path

build = Path(sys.argv[1])
reports = build / 'reports' / 'asap7' / 'kme_top' / 'base'
results = build / 'results' / 'asap7' / 'kme_top' / 'base'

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
            'cell_area_um2', 'macro_area_um2', 'utilization']
missing = [name for name in expected if name not in figures]
if missing:
    print('missing figures: ' + ', '.join(missing))
    sys.exit(1)

# Router violations, one block per violation in the report
drc_file = reports / '5_route_drc.rpt'
if not drc_file.is_file():
    print(f'missing report: {drc_file.name}')
    sys.exit(1)
drc_count = len(re.findall(r'^\s*violation type:', drc_file.read_text(), re.M))
figures['drc_violations'] = str(drc_count)
# The router lists at most 20,000 violations, drawn from all that it found.
if drc_count >= 20000:
    figures['drc_violations'] = f'{drc_count} or more'

for name in expected + ['drc_violations']:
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
    failures.append('the router left DRC violations')
for failure in failures:
    print('FAIL: ' + failure)
sys.exit(1 if failures else 0)
