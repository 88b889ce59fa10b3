#!/usr/bin/env python3
# =============================================================================
# slang_check.py : runs slang and holds its warnings to a waiver list
# =============================================================================
"""Run slang and pass only when every warning it prints is waived by name.

Usage: slang_check.py WAIVERS -- slang ARGS...

Each waiver line is: file, warning option without -W, quoted name, reason.
The name is the first quoted name in the warning, or the identifier at its
position when the message quotes none (an unused module, for example).
A warning that no waiver names, a waiver that no warning uses, an error, a
line that cannot be read, a warning count that differs from the summary, or a
nonzero exit each fail the check.
"""
import re
import subprocess
import sys

WARNING = re.compile(r"^(?P<file>[^:\s]+):(?P<line>\d+):(?P<column>\d+): warning: (?P<text>.*) "
                     r"\[-W(?P<option>[\w-]+)\]$")
NAME = re.compile(r"'([^']+)'")
IDENTIFIER = re.compile(r"[A-Za-z_][A-Za-z0-9_$]*")
SUMMARY = re.compile(r"^Build succeeded: 0 errors, (\d+) warnings?$")


def read_waivers(path):
    waivers = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split('#', 1)[0].strip()
            if not text:
                continue
            fields = text.split(None, 3)
            if len(fields) < 4:
                sys.exit(f'{path}:{number}: expected file, option, name and reason')
            waivers.append(dict(file=fields[0], option=fields[1], name=fields[2].strip("'"),
                                line=number, used=0))
    return waivers


def warned_name(match):
    quoted = NAME.search(match.group('text'))
    if quoted:
        return quoted.group(1)
    try:
        with open(match.group('file')) as handle:
            lines = handle.read().splitlines()
        text = lines[int(match.group('line')) - 1]
    except (OSError, IndexError):
        return None
    found = IDENTIFIER.match(text, int(match.group('column')) - 1)
    return found.group(0) if found else None


def main():
    if len(sys.argv) < 4 or sys.argv[2] != '--':
        sys.exit(__doc__)
    waivers = read_waivers(sys.argv[1])
    result = subprocess.run(sys.argv[3:], stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True)
    print(result.stdout, end='')

    problems = []
    warnings = 0
    summary = None
    for line in result.stdout.splitlines():
        if ' error: ' in line or line.startswith('error:'):
            problems.append(f'error: {line}')
            continue
        if ': warning: ' in line:
            match = WARNING.match(line)
            name = warned_name(match) if match else None
            if not match or not name:
                problems.append(f'unread warning: {line}')
                continue
            warnings += 1
            found = [w for w in waivers
                     if w['file'] == match.group('file') and w['option'] == match.group('option')
                     and w['name'] == name]
            if not found:
                problems.append(f'not waived: {line}')
            for waiver in found:
                waiver['used'] += 1
            continue
        match = SUMMARY.match(line.strip())
        if match:
            summary = int(match.group(1))

    if result.returncode != 0:
        problems.append(f'slang exited with {result.returncode}')
    if summary is None:
        problems.append('no summary line')
    elif summary != warnings:
        problems.append(f'summary gives {summary} warnings, {warnings} were read')
    for waiver in waivers:
        if waiver['used'] == 0:
            problems.append(f"{sys.argv[1]}:{waiver['line']}: waiver of '{waiver['name']}' "
                            'matched no warning')

    for problem in problems:
        print(f'slang_check: {problem}')
    if problems:
        sys.exit(1)
    print(f'slang_check: {warnings} warnings, each waived in {sys.argv[1]}')


if __name__ == '__main__':
    main()
