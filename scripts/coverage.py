#!/usr/bin/env python3
"""Line and branch coverage of the RTL per unit, from Verilator's coverage counts."""
import argparse
import collections
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), '..'))
COV_DIR = os.path.join(ROOT, 'build', 'cov')
DATA_DIR = os.path.join(COV_DIR, 'data')
BAR = 90.0

# Simulation models of the macros stand in for hard IP and are not design
SIM_ONLY = re.compile(r'rtl/wrap/scv_(fakeram|regfile)_model\.sv$')


def read_points(paths):
    """Sum the counts of each source point over every run and instance, and keep the
    lines each point stands for."""
    points = collections.defaultdict(int)
    spans = {}
    for path in paths:
        with open(path, encoding='utf-8', errors='replace') as handle:
            for text in handle:
                if not text.startswith('C '):
                    continue
                quoted, count = text[2:].rsplit(' ', 1)
                keys = dict(field.split('\x02', 1) for field in quoted.strip("'").split('\x01')
                            if '\x02' in field)
                if keys.get('t') not in ('line', 'branch'):
                    continue
                key = (os.path.relpath(os.path.join(ROOT, keys['f']), ROOT), int(keys['l']),
                       keys.get('n', ''), keys['t'], keys.get('o', ''))
                points[key] += int(count)
                spans[key] = keys.get('S', keys['l'])
    return points, spans


def check_regions(path, cache={}):
    """Line numbers of assertion sections, which are checks, not design."""
    if path not in cache:
        lines = set()
        inside = False
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                if text.startswith('`ifndef SYNTHESIS'):
                    inside = True
                if inside:
                    lines.add(number)
                if inside and text.startswith('`endif'):
                    inside = False
        cache[path] = lines
    return cache[path]


def source_lines(path, cache={}):
    if path not in cache:
        with open(os.path.join(ROOT, path)) as handle:
            cache[path] = handle.read().split('\n')
    return cache[path]


def source_line(path, number):
    return source_lines(path)[number - 1]


def ends_in_return(path, label, span):
    """Verilator 5.052 never counts the arm of an if or case that leaves its function
    through a return, however often the arm runs. Such arms (a return last, or a case last
    whose every item returns) are left out of the figures and listed apart."""
    if label not in ('if', 'elsif', 'else', 'case'):
        return False
    number = max(int(value) for value in re.split(r'[,-]', span))
    text = source_line(path, number)
    if re.search(r'\breturn\b', text):
        return True
    if not re.match(r'\s*(unique\s+|priority\s+)?case\b', text):
        return False
    items = 0
    while True:
        number += 1
        text = source_line(path, number).strip()
        if text.startswith('endcase'):
            return items > 0
        if text and not re.search(r'\breturn\b', text):
            return False
        items += bool(text)


def elaboration_functions(path, cache={}):
    """Lines of the functions that only constants call (a localparam, or another such
    function), which Verilator evaluates while it builds the model, so their points
    never count. A function of a package is never taken, because other files call it."""
    if path not in cache:
        text = source_lines(path)
        lines = set()
        if not re.search(r'^\s*package\b', '\n'.join(text), re.M):
            bodies = {}
            for index, line in enumerate(text):
                match = re.match(r'\s*function\b.*?(?<![$\w])(\w+)\s*\(', line)
                if match:
                    end = next(number for number in range(index, len(text))
                               if text[number].strip().startswith('endfunction'))
                    bodies[match.group(1)] = (index + 1, end + 1)
            callers = {}
            for name, (first, last) in bodies.items():
                calls = callers[name] = []
                for number, line in enumerate(text, 1):
                    if first <= number <= last or not re.search(rf'\b{name}\s*\(', line):
                        continue
                    if number in check_regions(path):
                        continue
                    inside = [other for other, (start, end) in bodies.items() if start <= number <= end]
                    if inside:
                        calls.append(inside[0])
                    elif re.match(r'\s*(localparam|parameter)\b', line):
                        calls.append(None)
                    else:
                        calls.append('')
            constant = {name for name, calls in callers.items() if calls}
            while True:
                keep = {name for name in constant
                        if all(call is None or call in constant for call in callers[name])}
                if keep == constant:
                    break
                constant = keep
            for name in constant:
                lines.update(range(bodies[name][0], bodies[name][1] + 1))
        cache[path] = lines
    return cache[path]


def report(points, spans, out_path):
    units = collections.defaultdict(lambda: {'line': [0, 0], 'branch': [0, 0]})
    missed = []
    uncountable = []
    broken_rule = False
    for (path, line, column, kind, label), count in sorted(points.items()):
        if not path.startswith('rtl/') or SIM_ONLY.search(path):
            continue
        if not os.path.exists(os.path.join(ROOT, path)) or line in check_regions(path):
            continue
        span = spans[path, line, column, kind, label]
        reason = ('constant function' if line in elaboration_functions(path)
                  else 'arm ends in a return' if ends_in_return(path, label, span) else None)
        if reason:
            uncountable.append(f'{path}:{line}:{column} {kind} {label} lines {span} ({reason})')
            if count:
                # A count here means the rule no longer holds for this Verilator
                print(f'coverage: {path}:{line} left out ({reason}) but counted {count}')
                broken_rule = True
            continue
        unit = path.split('/')[1]
        units[unit][kind][1] += 1
        if count:
            units[unit][kind][0] += 1
        else:
            missed.append(f'{path}:{line}:{column} {kind} {label} lines {span}')

    if not units:
        sys.exit('coverage: no RTL coverage points were read')
    failed = broken_rule
    print('%-10s %18s %18s' % ('unit', 'lines', 'branches'))
    for unit in sorted(units):
        cells = []
        for kind in ('line', 'branch'):
            hit, total = units[unit][kind]
            percent = 100.0 * hit / total if total else 100.0
            failed |= percent < BAR
            cells.append('%5d/%-5d %5.1f%%' % (hit, total, percent))
        print('%-10s %18s %18s' % (unit, *cells))
    with open(out_path, 'w') as handle:
        handle.write('\n'.join(missed) + '\n')
    print(f'{len(missed)} uncovered points listed in {os.path.relpath(out_path, ROOT)}')
    apart_path = os.path.join(os.path.dirname(out_path), 'uncountable.txt')
    with open(apart_path, 'w') as handle:
        handle.write('\n'.join(uncountable) + '\n')
    print(f'{len(uncountable)} points that Verilator cannot count left out, listed in '
          f'{os.path.relpath(apart_path, ROOT)}')
    print(f'bar {BAR:.0f} % of lines and branches per unit: {"missed" if failed else "met"}')
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--report-only', action='store_true',
                        help='read the counts of an earlier run instead of running the tests')
    parser.add_argument('-j', '--jobs', type=int, default=len(os.sched_getaffinity(0)))
    args = parser.parse_args()

    status = 0
    if not args.report_only:
        for path in glob.glob(os.path.join(DATA_DIR, '*.dat')):
            os.remove(path)
        os.makedirs(DATA_DIR, exist_ok=True)
        env = dict(os.environ, COVERAGE='1')
        status = subprocess.call([sys.executable, os.path.join(ROOT, 'scripts', 'run_tests.py'),
                                  '--list', 'dv/tests.txt', '--other', 'dv/tests_seeds.txt',
                                  '--known', 'README.rst',
                                  '-j', str(args.jobs)], cwd=ROOT, env=env)
    paths = sorted(glob.glob(os.path.join(DATA_DIR, '*.dat')))
    if not paths:
        sys.exit('coverage: no coverage data was written')
    failed = report(*read_points(paths), os.path.join(COV_DIR, 'uncovered.txt'))
    if status:
        print('coverage: the test run under coverage reported failures')
    return 1 if failed or status else 0


if __name__ == '__main__':
    sys.exit(main())
