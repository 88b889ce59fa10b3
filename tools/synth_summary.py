#!/usr/bin/env python3
# =============================================================================
# synth_summary.py : extracts the figures of a synthesis log
# =============================================================================
import re
import sys

text = open(sys.argv[1]).read()
figures = {}
patterns = {
    'wns_ps': r'^wns (-?[0-9.]+)',
    'tns_ps': r'^tns (-?[0-9.]+)',
    'cells': r'^\s+(\d+)\s+[0-9.]+ cells',
    'area_um2': r"Chip area for module '\\kme_top': ([0-9.]+)",
}
missing = []
for name, pattern in patterns.items():
    match = re.search(pattern, text, re.M)
    if match:
        figures[name] = match.group(1)
    else:
        missing.append(name)
for name, value in figures.items():
    print(f'{name:10s} {value}')
if missing:
    print('missing report sections: ' + ', '.join(missing))
    sys.exit(1)
if float(figures['wns_ps']) < 0:
    print('setup slack is negative at the slow corner')
    sys.exit(2)
