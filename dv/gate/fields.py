#!/usr/bin/env python3
"""Write a Verilator program that prints the bit range of each struct field in the control list."""
import argparse
import re


def read_control(path):
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split('#', 1)[0].split()
            if not words:
                continue
            if len(words) not in (2, 3) or ('.' in words[1]) != (len(words) == 3):
                raise SystemExit(f'{path}:{number}: expected "unit port" or "unit port.field type"')
            entries.append((words[0], words[1], words[2] if len(words) == 3 else None))
    return entries


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('control')
    parser.add_argument('out')
    args = parser.parse_args()

    lines = ['module ilm_gate_fields;', '  import ilm_pkg::*;', '', '  initial begin']
    for index, (unit, name, type_name) in enumerate(read_control(args.control)):
        if type_name is None:
            continue
        port, field = name.split('.', 1)
        if not re.fullmatch(r'[A-Za-z_][\w.]*', field):
            raise SystemExit(f'{args.control}: bad field {name}')
        lines += [
            f'    begin : g_field_{index}',
            f'      {type_name} value;',
            '      int lsb;',
            "      value = '0;",
            f"      value.{field} = '1;",
            '      lsb = -1;',
            '      for (int bit_index = $bits(value) - 1; bit_index >= 0; bit_index--) begin',
            '        if (value[bit_index]) lsb = bit_index;',
            '      end',
            f'      $display("field {unit} {name} %0d %0d", lsb + $bits(value.{field}) - 1, lsb);',
            '    end',
        ]
    lines += ['    $finish;', '  end', '', 'endmodule', '']
    with open(args.out, 'w') as handle:
        handle.write('\n'.join(lines))


if __name__ == '__main__':
    main()
