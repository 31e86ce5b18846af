#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, or run them against their tests."""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), '..'))
FIELDS = ['id', 'unit', 'kind', 'file', 'line', 'old', 'new', 'test', 'status']

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r'==', '!='), (r'!=', '=='), (r'&&', '||'), (r'\|\|', '&&'),
    (r'<=(?=\s*[^=])', None), (r'>=', '>'), (r'(?<![<>=!])<(?![<=])', '<='),
    (r'(?<![<>=-])>(?![>=])', '>='), (r"1'b1", "1'b0"), (r"1'b0", "1'b1"),
    (r'\+ 1\b', '- 1'), (r'- 1\b', '+ 1'), (r'(?<![&|])&(?![&])', '|'),
    (r'(?<![&|])\|(?![|])', '&'), (r'\^', '&'), (r'!(?!=)', ''), (r'~', ''),
]
CONTROL_WORDS = re.compile(r'state|valid|ready|count|busy|first|last|enable|pending|full|empty|'
                           r'drop|commit|timeout|lock|start|done|release|owner|slot|ptr|pointer')
SKIP = re.compile(r'^\s*(//|`|import|module|endmodule|parameter|localparam|typedef|input|output|'
                  r'logic|end|begin|else\s*begin|case|endcase|default|assert|assume|cover|a_|for\s*\(|.*rst_n|'
                  r'\)|\(|.*\$error|.*\$display)')


def candidate_lines(unit):
    rows = []
    for name in sorted(os.listdir(os.path.join(ROOT, 'rtl', unit))):
        if not name.endswith('.sv') or 'rom' in name or name.endswith('_pkg.sv'):
            continue
        path = os.path.join('rtl', unit, name)
        checks = False
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                # Assertion sections are checks, not design, so no fault is drawn there
                if text.startswith('`ifndef SYNTHESIS'):
                    checks = True
                elif text.startswith('`endif'):
                    checks = False
                if checks or SKIP.match(text) or not text.strip() or '|->' in text or '|=>' in text:
                    continue
                if mutate(text) is None:
                    continue
                kind = 'control' if CONTROL_WORDS.search(text) else 'datapath'
                rows.append((path, number, kind))
    return rows


def mutate(text):
    code = text.split('//', 1)[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if not match:
            continue
        if replacement is None:
            # Non-blocking assignments are never mutated; try the next operator
            continue
        return text[:match.start()] + replacement + text[match.end():]
    return None


def shuf(items, seed):
    """Order items with shuf and a fixed random source, so a draw can be repeated."""
    source = os.path.join(ROOT, 'build', 'mutants', 'random_source')
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, 'wb') as handle:
        handle.write((str(seed) * 4096).encode())
    lines = '\n'.join(f'{index}' for index in range(len(items))) + '\n'
    out = subprocess.run(['shuf', f'--random-source={source}'], input=lines, text=True,
                         capture_output=True, check=True).stdout.split()
    return [items[int(index)] for index in out]


def read_table(path):
    with open(path) as handle:
        return [row for row in csv.DictReader(
            (line for line in handle if not line.startswith('#')), delimiter='\t')]


def draw(args):
    rows = read_table(args.table) if os.path.exists(args.table) else []
    taken = {(row['file'], row['line']) for row in rows}
    quota = {}
    for spec in args.units:
        unit, count = spec.split('=')
        quota[unit] = int(count)
    next_id = max([int(row['id'][1:]) for row in rows] or [0]) + 1
    for unit, count in quota.items():
        lines = [line for line in candidate_lines(unit) if (line[0], str(line[1])) not in taken]
        control = shuf([line for line in lines if line[2] == 'control'], args.seed)
        datapath = shuf([line for line in lines if line[2] == 'datapath'], args.seed)
        picked = control[:(count + 1) // 2] + datapath[:count // 2]
        for path, number, kind in picked:
            with open(os.path.join(ROOT, path)) as handle:
                old = handle.read().splitlines()[number - 1]
            rows.append({'id': f'M{next_id:02d}', 'unit': unit, 'kind': kind, 'file': path,
                         'line': str(number), 'old': old.strip(), 'new': mutate(old).strip(),
                         'test': f'unit-{unit}', 'status': 'drawn'})
            next_id += 1
    with open(args.table, 'w', newline='') as handle:
        handle.write('# Deliberate test bugs: each row is applied to a copy of the repository, never to the product\n')
        writer = csv.DictWriter(handle, FIELDS, delimiter='\t', lineterminator='\n')
        writer.writeheader()
        writer.writerows(rows)


def run(args):
    rows = read_table(args.table)
    tests = {}
    with open(os.path.join(ROOT, 'dv', 'tests.txt')) as handle:
        for line in handle:
            fields = line.split('#', 1)[0].split(None, 2)
            if len(fields) == 3:
                tests[fields[0]] = (int(fields[1]), fields[2])
    survivors = []
    waived = [row['id'] for row in rows if row['status'].startswith('waived')]
    if len(waived) > 2:
        print(f'at most two rows may be waived, the table waives {len(waived)}')
        return 1
    for row in rows:
        if args.units and row['unit'] not in args.units:
            continue
        if row['status'].startswith('waived'):
            print(f"{row['id']} {row['unit']:9s} {row['status']}")
            continue
        copy = os.path.join(ROOT, 'build', 'mutants', row['id'])
        shutil.rmtree(copy, ignore_errors=True)
        shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns('build', '.git'))
        target = os.path.join(copy, row['file'])
        with open(target) as handle:
            lines = handle.read().split('\n')
        number = int(row['line'])
        if number > len(lines) or lines[number - 1].strip() != row['old']:
            # A line moved by edits elsewhere in the file is followed to the
            # nearest line that holds the same text
            matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row['old']]
            if not matches:
                print(f"{row['id']}: {row['file']} no longer holds the drawn text")
                survivors.append(row['id'])
                continue
            number = min(matches, key=lambda candidate: abs(candidate - number))
        lines[number - 1] = lines[number - 1].replace(row['old'], row['new'])
        with open(target, 'w') as handle:
            handle.write('\n'.join(lines))
        unit_list = os.path.join('rtl', row['unit'], row['unit'] + '.f')
        lint = subprocess.run(['verilator', '--lint-only', '-Wno-fatal', '-Wno-lint', '-Wno-style',
                               'rtl/pkg/scv_pkg.sv', *sorted(
                                   os.path.join('rtl', 'wrap', name)
                                   for name in os.listdir(os.path.join(copy, 'rtl', 'wrap'))),
                               '-f', unit_list, '--top-module', 'scv_' + row['unit']],
                              cwd=copy, capture_output=True)
        if lint.returncode != 0:
            print(f"{row['id']}: does not build, so it leaves the table")
            survivors.append(row['id'])
            continue
        timeout, command = tests[row['test']]
        try:
            status = subprocess.run(command, shell=True, cwd=copy, timeout=timeout,
                                    capture_output=True).returncode
            verdict = 'killed' if status != 0 else 'survived'
        except subprocess.TimeoutExpired:
            verdict = 'time-out (not a kill)'
        print(f"{row['id']} {row['unit']:9s} {row['kind']:8s} {row['file']}:{number} {verdict}")
        if verdict != 'killed':
            survivors.append(row['id'])
    known = set()
    if args.known:
        with open(args.known) as handle:
            known = set(re.findall(r'``mutant:(M[0-9]+)``', handle.read()))
    for name in survivors:
        if name in known:
            print(f'{name} survives, listed as a known issue')
    return 1 if set(survivors) - known else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest='verb', required=True)
    draw_parser = sub.add_parser('draw')
    draw_parser.add_argument('--table', required=True)
    draw_parser.add_argument('--seed', default='20261220')
    draw_parser.add_argument('units', nargs='+', help='unit=count')
    run_parser = sub.add_parser('run')
    run_parser.add_argument('--table', required=True)
    run_parser.add_argument('--units', nargs='*')
    run_parser.add_argument('--known', help='file whose ``mutant:Mnn`` entries list known survivors')
    args = parser.parse_args()
    if args.verb == 'draw':
        draw(args)
        return 0
    return run(args)


if __name__ == '__main__':
    sys.exit(main())
