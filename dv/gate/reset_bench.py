#!/usr/bin/env python3
"""Write the Icarus bench that starts a netlist from X, resets it and checks its control outputs."""
import argparse
import re

from fields import read_control


def module_ports(netlist, module):
    """Ports of one module of a Yosys netlist, in order, as (direction, name, width)."""
    text = open(netlist).read()
    start = re.search(r'^module\s+' + re.escape(module) + r'\s*\(', text, re.M)
    if not start:
        raise SystemExit(f'{netlist}: no module {module}')
    end = text.find('\nendmodule', start.end())
    body = text[start.end():end]
    ports = []
    for match in re.finditer(r'^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;', body, re.M):
        direction, msb, lsb, name = match.groups()
        width = int(msb) - int(lsb) + 1 if msb is not None else 1
        if msb is not None and int(lsb) != 0:
            raise SystemExit(f'{netlist}: port {name} does not start at bit 0')
        ports.append((direction, name, width))
    if not ports:
        raise SystemExit(f'{netlist}: module {module} has no ports')
    return ports, body


def unit_instances(body, units):
    """Instance paths of the unit modules in the glue netlist."""
    paths = {}
    for match in re.finditer(r'^\s*(\w+)\s+(\\\S+ |\w+)\s*\(', body, re.M):
        module, name = match.group(1), match.group(2).strip()
        if module in units:
            paths.setdefault(module, []).append(name + ' ' if name.startswith('\\') else name)
    return paths


def read_fields(path):
    fields = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) == 5 and words[0] == 'field':
                fields[(words[1], words[2])] = (int(words[3]), int(words[4]))
    return fields


def flop_counts(netlist):
    text = open(netlist).read()
    with_reset = len(re.findall(r'^\s*DFFASRHQN\w+\s', text, re.M))
    without = len(re.findall(r'^\s*(?:DFFHQN|DFFHQ|DFFLQN|DFFLQ)\w+\s', text, re.M))
    return with_reset, without


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--module', required=True)
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--control', required=True)
    parser.add_argument('--fields', required=True)
    parser.add_argument('--units', nargs='*', default=[], help='unit netlists joined under the top')
    parser.add_argument('--reset-cycles', type=int, default=8)
    parser.add_argument('--check-cycles', type=int, default=32)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()

    ports, body = module_ports(args.netlist, args.module)
    entries = read_control(args.control)
    fields = read_fields(args.fields)
    instances = unit_instances(body, args.units)

    # each checked signal as (label, expression)
    checks = []
    scopes = [(args.module, 'dut')]
    for unit in args.units:
        if unit not in instances:
            raise SystemExit(f'{args.netlist}: no instance of {unit}')
        scopes += [(unit, 'dut.' + path) for path in instances[unit]]
    for unit, scope in scopes:
        listed = [entry for entry in entries if entry[0] == unit]
        if not listed:
            raise SystemExit(f'{args.control}: no control outputs listed for {unit}')
        for _, name, type_name in listed:
            port = name.split('.', 1)[0]
            expression = f'{scope}.{port}'
            if type_name is not None:
                if (unit, name) not in fields:
                    raise SystemExit(f'{args.fields}: no bit range of {unit} {name}')
                msb, lsb = fields[(unit, name)]
                expression += f'[{msb}:{lsb}]'
            where = unit if scope == 'dut' else scope[len('dut.'):].replace('\\', '').strip()
            checks.append((f'{where} {name}', expression))
    if args.module != 'ilm_top' or not args.units:
        names = {name for _, name, _ in ports}
        for label, expression in checks:
            port = expression.split('.')[1].split('[')[0]
            if port not in names:
                raise SystemExit(f'{args.netlist}: {args.module} has no port {port}')

    inputs = [(name, width) for direction, name, width in ports if direction == 'input']
    outputs = [(name, width) for direction, name, width in ports if direction == 'output']
    for needed in ('clk', 'rst_n'):
        if needed not in {name for name, _ in inputs}:
            raise SystemExit(f'{args.netlist}: {args.module} has no input {needed}')

    lines = ['`timescale 1ns / 10ps', '', 'module ilm_gate_reset_bench;', '']
    lines += [f'  reg [{width - 1}:0] {name};' for name, width in inputs]
    lines += [f'  wire [{width - 1}:0] {name};' for name, width in outputs]
    lines += ['', f'  {args.module} dut (']
    lines += [f'      .{name}({name}){"," if index < len(ports) - 1 else ""}'
              for index, (_, name, _) in enumerate(ports)]
    lines += ['  );', '', '  integer cycle;', '  integer unknown;', '  integer bits;', '  integer index;', '']

    # each control output counts its unknown samples and keeps the first
    lines += [f'  integer unknown_{index};' for index in range(len(checks))]
    lines += [f'  integer first_{index};' for index in range(len(checks))]
    lines += ['', '  task check_controls;', '    begin']
    for index, (label, expression) in enumerate(checks):
        lines += [f"      if ((^{expression}) === 1'bx) begin",
                  f'        if (unknown_{index} == 0) first_{index} = cycle;',
                  f'        unknown_{index} = unknown_{index} + 1;',
                  '        unknown = unknown + 1;',
                  '      end']
    lines += ['    end', '  endtask', '']

    # idle inputs, reset held, then the clock with rst_n released at a falling edge
    lines += ['  initial begin']
    lines += [f'    {name} = 0;' for name, _ in inputs if name != 'rst_n']
    lines += [f'    unknown_{index} = 0;' for index in range(len(checks))]
    lines += ['    rst_n = 0;', '    unknown = 0;', '    cycle = 0;',
              f'    repeat ({args.reset_cycles}) begin', '      #5 clk = 1;', '      #5 clk = 0;', '    end',
              '    rst_n = 1;',
              f'    for (cycle = 1; cycle <= {args.check_cycles}; cycle = cycle + 1) begin',
              '      #5 clk = 1;', '      #3 check_controls;', '      #2 clk = 0;', '    end']

    for index, (label, expression) in enumerate(checks):
        lines += [f'    if (unknown_{index} > 0)',
                  f'      $display("unknown {label}: %0d of {args.check_cycles} cycles, first in cycle %0d '
                  'after reset", unknown_' + str(index) + ', first_' + str(index) + ');']

    # outputs still unknown at the end, for the record
    for name, width in outputs:
        lines += ['    bits = 0;',
                  f'    for (index = 0; index < {width}; index = index + 1)',
                  f'      if ({name}[index] !== 1\'b0 && {name}[index] !== 1\'b1) bits = bits + 1;',
                  f'    if (bits > 0) $display("output {name}: %0d of {width} bits unknown at the end", bits);']
    with_reset, without = flop_counts(args.netlist)
    lines += [f'    $display("flops with reset {with_reset}, without {without} (top netlist only)");',
              '    if (unknown == 0)',
              f'      $display("PASS reset check {args.module}: {len(checks)} control outputs known in each of '
              f'{args.check_cycles} cycles after reset");',
              '    else',
              f'      $display("FAIL reset check {args.module}: %0d unknown samples of control outputs", unknown);',
              '    $finish;', '  end', '', 'endmodule', '']
    with open(args.out, 'w') as handle:
        handle.write('\n'.join(lines))


if __name__ == '__main__':
    main()
