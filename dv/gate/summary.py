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
    seconds = float(seconds)
    return (f'{seconds:.1f} s' if seconds < 10 else f'{seconds:.0f} s'), f'{int(kilobytes) / 1048576:.2f} GB'


def cell_count(folder, unit):
    """Leaf cells of the unit's netlist, each submodule counted once per instance."""
    path = next((os.path.join(folder, name) for name in ('renamed.v', 'netlist.v')
                 if os.path.exists(os.path.join(folder, name))), None)
    if path is None:
        return '-'
    modules = {}
    for match in re.finditer(r'^module\s+(\S+?)\s*[#(].*?^endmodule', read(path), re.M | re.S):
        instances = re.findall(r'^\s*(\\\S+|\w+)\s+(?:\\\S+|\w+)\s*\(', match.group(0), re.M)
        modules[match.group(1)] = [name for name in instances if name != 'module']

    def total(name, depth=0):
        if depth > 64:
            raise SystemExit(f'{path}: module {name} nests too deep')
        return sum(total(child, depth + 1) if child in modules else 1 for child in modules[name])

    return f'{total(unit):,}' if unit in modules else '-'


def digest(folder):
    """Last output digest of the run, with its cycle."""
    logs = os.path.join(folder, 'logs')
    names = sorted(os.listdir(logs)) if os.path.isdir(logs) else []
    text = ''.join(read(os.path.join(logs, name)) or '' for name in names)
    found = re.findall(r'^output digest (0x[0-9a-f]+) over \d+ transfers and reads, cycle (\d+)$', text, re.M)
    return found[-1] if found else None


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
    rtl_passed = test_result(os.path.join(build, 'rtl'))[1]
    rtl_digest = digest(os.path.join(build, 'rtl')) if rtl_passed else None
    print('RTL run: ' + (f'digest {rtl_digest[0]} at cycle {rtl_digest[1]}' if rtl_digest else 'no passing run'))
    rows = [('unit', 'cells', 'test', 'digest', 'build', 'build peak', 'run', 'run peak',
             'reset check', 'Icarus compile', 'compile peak', 'Icarus run', 'run peak')]
    failed = []
    for unit in units:
        folder = os.path.join(build, unit)
        test, test_passed = test_result(folder)
        unit_digest = digest(folder) if test_passed else None
        same = bool(rtl_digest and unit_digest == rtl_digest)
        compared = 'as RTL' if same else ('differs' if rtl_digest and unit_digest else '-')
        reset, reset_passed = reset_result(folder)
        rows.append((unit, cell_count(folder, unit), test, compared, *timing(os.path.join(folder, 'build.time')),
                     *timing(os.path.join(folder, 'sim.time')), reset,
                     *timing(os.path.join(folder, 'reset-build.time')),
                     *timing(os.path.join(folder, 'reset.time'))))
        if not (test_passed and reset_passed and same):
            failed.append(unit)
    widths = [max(len(row[column]) for row in rows) for column in range(len(rows[0]))]
    for row in rows:
        print('  '.join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    print(f'{len(units) - len(failed)} passed, {len(failed)} failed' + (': ' + ' '.join(failed) if failed else ''))
    sys.exit(1 if failed else 0)


if __name__ == '__main__':
    main()
