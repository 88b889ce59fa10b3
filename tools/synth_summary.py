#!/usr/bin/env python3
# =============================================================================
# synth_summary.py : extracts the figures of a synthesis log
# =============================================================================
"""Print the figures of a synthesis log and fail on a miss or a gap.

The pass figure is the slack of the layout estimate (wires, clock tree and
the buffers that repair adds). The slack of the netlist as written, before
any buffering of high-fanout nets, is printed beside it for information.
The ten worst paths of the estimate for the whole design are listed by
start and end point, with the logic depth of each path and its largest
fanout, so that deep logic can be told from a high-fanout net.
"""
import re
import sys

text = open(sys.argv[1]).read()
top_name = sys.argv[2] if len(sys.argv) > 2 else 'kme_top'
patterns = {
    'estimate': r'the clock of (\d+) ps is (met|missed) (?:with|by) (-?[0-9.]+) ps',
    'wns_ps': r'^wns (-?[0-9.]+)',
    'tns_ps': r'^tns (-?[0-9.]+)',
    'cells': r'^\s+(\d+)\s+[0-9.]+ cells',
    'area_um2': r"Chip area for module '\\" + top_name + r"': ([0-9.]+)",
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
# Ten worst paths of the layout estimate of the top module
top = re.search(r'^Module ' + top_name + r': period.*?(?=^Module |^Operators that were built|\Z)', text,
                re.M | re.S)
if not top:
    print('missing report section: path estimate of ' + top_name)
    sys.exit(1)
paths = []
for block in re.split(r'^(?=Path from )', top.group(0), flags=re.M)[1:]:
    head = re.match(r'Path from (\S+) to (\S+): .*slack (-?[0-9.]+)', block)
    if not head:
        print('unparsed path line: ' + block.splitlines()[0])
        sys.exit(1)
    cells = re.findall(r'^\s+[0-9.]+\s+[0-9.]+\s+[0-9.]+\s+(\d+)\s+\S+', block, re.M)
    paths.append((float(head.group(3)), head.group(1), head.group(2), len(cells),
                  max([int(pins) for pins in cells] or [0])))
if not paths:
    print('missing report section: no estimated paths of ' + top_name)
    sys.exit(1)
paths.sort()
print('worst estimated paths (slack ps, cells, largest fanout, start, end):')
for slack_ps, start, end, depth, fanout in paths[:10]:
    print(f'  {slack_ps:8.0f} {depth:4d} {fanout:4d}  {start}  ->  {end}')

# Ten worst endpoints of the netlist before buffering
ends = re.findall(r'^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)', text, re.M)
if not ends:
    print('missing report section: endpoints of the netlist before buffering')
    sys.exit(1)
print('worst endpoints before buffering (slack ps, start, end):')
for end, slack_ps, start in sorted(ends, key=lambda item: float(item[1]))[:10]:
    print(f'  {float(slack_ps):8.0f}  {start}  ->  {end}')

if slack < 0:
    print('setup slack of the layout estimate is negative at the slow corner')
    sys.exit(2)
