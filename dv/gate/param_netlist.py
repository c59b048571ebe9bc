#!/usr/bin/env python3
"""Give a unit netlist the Cfg parameter ilm_top passes, so that it replaces the unit's RTL."""
import argparse
import re


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('module')
    parser.add_argument('netlist')
    parser.add_argument('out')
    args = parser.parse_args()

    text = open(args.netlist).read()
    header = re.compile(r'^module\s+' + re.escape(args.module) + r'\s*\(', re.M)
    found = header.findall(text)
    if len(found) != 1:
        raise SystemExit(f'{args.netlist}: {len(found)} definitions of module {args.module}')
    start = header.search(text)
    end = text.find('\nendmodule', start.end())
    if end < 0:
        raise SystemExit(f'{args.netlist}: module {args.module} has no endmodule')

    # The netlist was mapped at the implementation configuration, so any other one stops the build.
    parameter = f'module {args.module} #(\n    parameter ilm_pkg::ilm_cfg_t Cfg = ilm_pkg::IlmCfgImpl\n) ('
    check = ('\n  if (Cfg != ilm_pkg::IlmCfgImpl) begin : g_cfg_check\n'
             f'    $error("{args.module} netlist is mapped at IlmCfgImpl only");\n  end')
    text = text[:start.start()] + parameter + text[start.end():end] + check + text[end:]
    with open(args.out, 'w') as handle:
        handle.write(text)


if __name__ == '__main__':
    main()
