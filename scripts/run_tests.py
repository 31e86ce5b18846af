#!/usr/bin/env python3
"""Run the test list and compare failures with the known-issues list."""
import argparse
import re
import shlex
import subprocess
import sys
import time


def read_tests(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split('#', 1)[0].strip()
            if not line:
                continue
            fields = line.split(None, 2)
            if len(fields) < 3:
                sys.exit(f'{path}:{number}: expected "name timeout command"')
            tests.append((fields[0], int(fields[1]), fields[2]))
    return tests


def read_known(path):
    with open(path) as handle:
        return set(re.findall(r'``test:([A-Za-z0-9_.-]+)``', handle.read()))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--list', required=True)
    parser.add_argument('--known', required=True)
    parser.add_argument('--only', nargs='*')
    args = parser.parse_args()

    tests = read_tests(args.list)
    known = read_known(args.known)
    names = {name for name, _, _ in tests}
    stale = sorted(known - names)
    if args.only:
        tests = [test for test in tests if test[0] in args.only]

    results = []
    for name, timeout, command in tests:
        print(f'=== {name}: {command}', flush=True)
        start = time.monotonic()
        try:
            status = subprocess.run(shlex.split(command), timeout=timeout).returncode
            outcome = 'pass' if status == 0 else f'fail (exit {status})'
        except subprocess.TimeoutExpired:
            outcome = f'fail (time-out after {timeout} s)'
        results.append((name, outcome, time.monotonic() - start))

    failed = False
    print('\n%-28s %-34s %8s' % ('test', 'result', 'seconds'))
    for name, outcome, seconds in results:
        note = ''
        if outcome != 'pass':
            if name in known:
                note = '  known issue'
            else:
                failed = True
        elif name in known:
            note = '  passes, still listed as a known issue'
        print('%-28s %-34s %8.1f%s' % (name, outcome, seconds, note))

    for name in stale:
        print(f'known-issues list names {name}, which is not in {args.list}')
        failed = True

    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
