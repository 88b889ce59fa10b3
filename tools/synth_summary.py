#!/usr/bin/env python3
# =============================================================================
# synth_summary.py : extracts the figures of a synthesis log
# =============================================================================
"""Print the figures of a synthesis log and fail on a miss or a gap.

The pass figure is the slack of the layout estimate (wires, clock tree and
the buffers that repair adds). The slack of the netlist as written, before
any buffering of high-fanout nets, is printed beside it for information.
"""
import re
import sys

text = open(sys.argv[1]).read()
patterns = {
    'estimate': r'the clock of (\d+) ps is (met|missed) (?:with|by) (-?[0-9.]+) ps',
    'wns_ps': r'^wns (-?[0-9.]+)',
    'tns_ps': r'^tns (-?[0-9.]+)',
    'cells': r'^\s+(\d+)\s+[0-9.]+ cells',
    'area_um2': r"Chip area for module '\\kme_top': ([0-9.]+)",
    'registers': r'FLOW-040\] \d+ cells, (\d+) of them registers',
}
found = {}
missing = []
for name, pattern in patterns.items():
    match = re.search(pattern, text, re.M)
    if match:
        found[name] = match.groups()
    else:
        missing.append(name)
if missing:
    print('missing report sections: ' + ', '.join(missing))
    sys.exit(1)

period, verdict, amount = found['estimate']
slack = float(amount) if verdict == 'met' else -abs(float(amount))
print(f'period_ps            {period}')
print(f'estimated_slack_ps   {slack:.0f}')
print(f'unbuffered_wns_ps    {float(found["wns_ps"][0]):.0f}')
print(f'unbuffered_tns_ps    {float(found["tns_ps"][0]):.0f}')
print(f'cells                {found["cells"][0]}')
print(f'registers            {found["registers"][0]}')
print(f'area_um2             {float(found["area_um2"][0]):.0f}')
if slack < 0:
    print('setup slack of the layout estimate is negative at the slow corner')
    sys.exit(2)
