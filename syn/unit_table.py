#!/usr/bin/env python3
"""Print cells, flops, macros and area per unit from the flow's hierarchical synth_stat.txt."""
import re
import sys

FLOP = re.compile(r'DFF|SDF|DHL|DLL')
MODULE = re.compile(r'^=== (\S+) ===$')
# Nested entries (cell types, submodules) sit two spaces further right
COUNT = re.compile(r'^\s+(\d+)\s+(\S+) (\s*)(\S+)$')
AREA = re.compile(r"^\s+Chip area for module '\\?(\S+)': ([0-9.]+)")


def parse(path):
    """Local cells, flops, macros, area and submodule counts of every module."""
    modules = {}
    current = None
    section = None
    with open(path) as handle:
        for line in handle:
            line = line.rstrip('\n')
            match = MODULE.match(line)
            if match:
                name = match.group(1).lstrip('\\')
                if name == 'design':
                    current = None
                    continue
                current = {'cells': 0, 'flops': 0, 'macros': 0, 'area': None, 'subs': {}}
                modules[name] = current
                section = None
                continue
            if line.startswith('=== design hierarchy ==='):
                current = None
                continue
            if current is None:
                continue
            match = AREA.match(line)
            if match:
                current['area'] = float(match.group(2))
                continue
            match = COUNT.match(line)
            if not match:
                continue
            count, _, nested, label = match.groups()
            if not nested:
                section = label
                if label == 'cells':
                    current['cells'] = int(count)
                continue
            label = label.strip()
            if section == 'cells':
                if FLOP.search(label):
                    current['flops'] += int(count)
                if label.startswith('fake'):
                    current['macros'] += int(count)
            elif section == 'submodules':
                current['subs'][label.lstrip('\\')] = int(count)
    return modules


def totals(modules, name, memo):
    if name not in memo:
        local = modules[name]
        if local['area'] is None:
            sys.exit(f'no chip area reported for module {name}')
        total = [local['cells'], local['flops'], local['macros'], local['area']]
        for sub, count in local['subs'].items():
            if sub not in modules:
                sys.exit(f'module {sub} instantiated in {name} has no statistics')
            for index, value in enumerate(totals(modules, sub, memo)):
                total[index] += count * value
        memo[name] = total
    return memo[name]


def main():
    path, top = sys.argv[1], sys.argv[2]
    modules = parse(path)
    if top not in modules:
        sys.exit(f'{path}: no statistics for the top module {top}')
    memo = {}
    rows = []
    for sub, count in sorted(modules[top]['subs'].items()):
        # The flow names a specialized module after its first instance: module$top.path
        module, _, path = sub.partition('$')
        label = f"{module} ({path.split('.', 1)[-1]})" if path else module
        rows.append((label, count, *totals(modules, sub, memo)))
    local = modules[top]
    rows.append((f'{top} (own cells)', 1, local['cells'], local['flops'], local['macros'],
                 local['area']))
    grand = totals(modules, top, memo)

    print(f"{'unit (first instance)':48s} {'inst':>4s} {'cells':>9s} {'flops':>8s} {'macros':>6s} {'area um2':>11s}")
    for name, count, cells, flops, macros, area in rows:
        print(f'{name[:48]:48s} {count:4d} {cells:9d} {flops:8d} {macros:6d} {area:11.1f}')
    print(f"{'total':48s} {'':4s} {grand[0]:9d} {grand[1]:8d} {grand[2]:6d} {grand[3]:11.1f}")


if __name__ == '__main__':
    main()
