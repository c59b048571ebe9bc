#!/usr/bin/env python3
"""Prepare a unit netlist for the gate-level builds.

The unit's own submodules (a hierarchical synthesis keeps some) take the unit's name as a prefix,
so that they clash neither with the RTL nor with another unit's netlist. With --cfg the unit
module also takes the Cfg parameter that ilm_top passes, so that it replaces the unit's RTL.
"""
import argparse
import re

MODULE = re.compile(r'^module\s+(\\\S+|\w+)\s*\(', re.M)


def rename_submodules(text, unit):
    names = [name for name in MODULE.findall(text) if name != unit]
    renamed = {}
    for name in names:
        clean = re.sub(r'\W+', '_', name.lstrip('\\')).strip('_')
        new = f'{unit}__{clean}'
        while new in renamed.values():
            new += '_'
        renamed[name] = new
    for old, new in renamed.items():
        # a definition or an instance starts its line with the module name
        pattern = re.compile(r'^(\s*(?:module\s+)?)' + re.escape(old) + (r'(?=\s)' if old.startswith('\\')
                                                                      else r'(?=[\s(])'), re.M)
        text, count = pattern.subn(lambda match: match.group(1) + new + ' ', text)
        if count == 0:
            raise SystemExit(f'module {old} not found again when renaming it')
    return text, len(renamed)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('module')
    parser.add_argument('netlist')
    parser.add_argument('out')
    parser.add_argument('--cfg', action='store_true', help='give the unit module the Cfg parameter')
    args = parser.parse_args()

    text = open(args.netlist).read()
    found = [name for name in MODULE.findall(text) if name == args.module]
    if len(found) != 1:
        raise SystemExit(f'{args.netlist}: {len(found)} definitions of module {args.module}')
    text, _ = rename_submodules(text, args.module)

    if args.cfg:
        header = re.compile(r'^module\s+' + re.escape(args.module) + r'\s*\(', re.M)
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
