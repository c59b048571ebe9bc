#!/usr/bin/env python3
"""Table of the gate-level runs of each unit; fails unless every one passed."""
import os
import re
import sys


def read(path):
    return open(path).read() if os.path.exists(path) else None


def timing(path):
    text = read(path)
    if not text:
        return '-', '-'
    # GNU time leaves a status line ahead of its figures when the command failed
    seconds, kilobytes = text.strip().splitlines()[-1].split()
    return f'{float(seconds):.0f} s', f'{int(kilobytes) / 1048576:.2f} GB'


def test_result(folder):
    text = read(os.path.join(folder, 'sim.result'))
    if text is None:
        return 'not run', False
    line = next((line for line in text.splitlines() if re.match(r'(PASS|FAIL) ', line)), None)
    totals = re.search(r'^(\d+) passed, (\d+) failed$', text, re.M)
    passed = bool(line and line.startswith('PASS') and totals and totals.group(1) != '0'
                  and totals.group(2) == '0')
    if line and line.startswith('PASS'):
        line = 'PASS'
    return (line or 'no result'), passed


def reset_result(folder):
    text = read(os.path.join(folder, 'reset.result'))
    if not text or not text.strip():
        return 'not run', False
    line = text.strip().splitlines()[-1]
    counted = re.search(r': (\d+) control outputs|: (\d+) unknown samples', line)
    if line.startswith('PASS') and counted:
        return f'PASS, {counted.group(1)} outputs', True
    if counted:
        return f'FAIL, {counted.group(2)} unknown samples', False
    return line, False


def main():
    build, units = sys.argv[1], sys.argv[2:]
    rows = [('unit', 'test', 'build', 'build peak', 'run', 'run peak',
             'reset check', 'Icarus compile', 'compile peak', 'Icarus run', 'run peak')]
    failed = []
    for unit in units:
        folder = os.path.join(build, unit)
        test, test_passed = test_result(folder)
        reset, reset_passed = reset_result(folder)
        rows.append((unit, test, *timing(os.path.join(folder, 'build.time')),
                     *timing(os.path.join(folder, 'sim.time')), reset,
                     *timing(os.path.join(folder, 'reset-build.time')),
                     *timing(os.path.join(folder, 'reset.time'))))
        if not (test_passed and reset_passed):
            failed.append(unit)
    widths = [max(len(row[column]) for row in rows) for column in range(len(rows[0]))]
    for row in rows:
        print('  '.join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    print(f'{len(units) - len(failed)} passed, {len(failed)} failed' + (': ' + ' '.join(failed) if failed else ''))
    sys.exit(1 if failed else 0)


if __name__ == '__main__':
    main()
