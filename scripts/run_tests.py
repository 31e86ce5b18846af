#!/usr/bin/env python3
"""Run the test list in parallel and compare failures with the known-issues list."""
import argparse
import os
import re
import shlex
import sys
import threading
import time

from process_tree import run_tree

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), '..'))
LOG_DIR = os.path.join(ROOT, 'build', 'tests')
TOP_MAKEFILE = 'dv/tb/Makefile'
TOP_BUILD = ['make', '--no-print-directory', '-f', TOP_MAKEFILE, 'build']
TOP_BUILD_TIMEOUT = 1800
FAILURE_LINES = 200
SECONDS_FILE = os.path.join(ROOT, 'dv', 'test_seconds.txt')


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


def read_seconds(path):
    """Wall and CPU seconds of each test in an earlier run. The wall time orders the
    tests; the CPU time (none for an older entry) estimates a run on fewer cores."""
    seconds = {}
    if os.path.isfile(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split('#', 1)[0].split()
                if len(fields) in (2, 3):
                    seconds[fields[0]] = (float(fields[1]), float(fields[2]) if len(fields) == 3 else None)
    return seconds


def write_seconds(path, results):
    """Update the times of the tests that ran and keep the others, so that --only can refresh a few."""
    seconds = read_seconds(path)
    seconds.update({name: (wall, cpu) for name, _, wall, cpu in results})
    with open(path, 'w') as handle:
        handle.write('# wall and CPU seconds per test (user and system of the whole process tree)\n'
                     '# from the latest run that timed it, to start the costliest tests first\n')
        for name, (wall, cpu) in sorted(seconds.items(), key=lambda item: -(item[1][1] or item[1][0])):
            handle.write(f'{name:28s} {wall:7.1f}' + (f' {cpu:7.1f}' if cpu is not None else '') + '\n')


def uses_top_binary(command):
    return TOP_MAKEFILE in command


def build_folder(command):
    """Unit tests run by one makefile with the same variables share their binaries."""
    words = shlex.split(command)
    if words[0] != 'make' or uses_top_binary(command):
        return None
    return tuple(word for index, word in enumerate(words)
                 if index == 0 or '=' in word or word.startswith('-') or words[index - 1] in ('-C', '-f'))


def run_logged(command, timeout, log_path):
    """Run one command with its output in its own log, and kill its whole group on a time-out.
    Returns the outcome and the CPU seconds of the command and of every process it waited for."""
    status, cpu = run_tree(command, ROOT, timeout, log_path, header=f'$ {shlex.join(command)}')
    if status is None:
        return f'fail (time-out after {timeout} s)', cpu
    return ('pass' if status == 0 else f'fail (exit {status})'), cpu


def print_log(title, log_path):
    with open(log_path, errors='replace') as handle:
        lines = handle.read().splitlines()
    print(f'--- {title}: {os.path.relpath(log_path, ROOT)}'
          + (f', last {FAILURE_LINES} of {len(lines)} lines' if len(lines) > FAILURE_LINES else ''))
    print('\n'.join(lines[-FAILURE_LINES:]))
    print(f'--- end of {title}', flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--list', required=True)
    parser.add_argument('--known', required=True)
    parser.add_argument('--other', nargs='*', default=[],
                        help='further test lists whose names the known-issues list may also hold')
    parser.add_argument('--only', nargs='*')
    parser.add_argument('--seconds', default=SECONDS_FILE,
                        help='test times of an earlier run, to start the longest tests first')
    parser.add_argument('--write-seconds', action='store_true',
                        help='write the times of this run into the --seconds file')
    parser.add_argument('-j', '--jobs', type=int, default=len(os.sched_getaffinity(0)),
                        help='tests run at once (default: the cores this process may use)')
    args = parser.parse_args()

    # The model's BLAS threads would only spin, so every test starts with one
    os.environ.setdefault('OPENBLAS_NUM_THREADS', '1')

    started = time.monotonic()
    tests = read_tests(args.list)
    known = read_known(args.known)
    names = {name for name, _, _ in tests}
    listed = names.union(*({name for name, _, _ in read_tests(path)} for path in args.other))
    stale = sorted(known - listed)
    if args.only:
        unknown = sorted(set(args.only) - names)
        if unknown:
            sys.exit(f'not in {args.list}: {" ".join(unknown)}')
        tests = [test for test in tests if test[0] in args.only]
    os.makedirs(LOG_DIR, exist_ok=True)
    print_lock = threading.Lock()

    # The top-level tests share one simulation binary, so it is built once
    # before any of them starts, and a failed build fails all of them.
    need_top = any(uses_top_binary(command) for _, _, command in tests)
    top_state = {'built': not need_top, 'failure': None, 'seconds': (0.0, 0.0)}
    top_log = os.path.join(LOG_DIR, 'top-build.log')
    condition = threading.Condition()

    # Longest first, so the last test to start is a short one and the jobs
    # finish together. CPU time is the better measure where a test runs
    # simulations in parallel itself, and a test without a recorded time
    # counts as its time-out.
    seconds = read_seconds(args.seconds)

    def expected(test):
        wall, cpu = seconds.get(test[0], (test[1], None))
        return cpu if cpu is not None else wall

    pending = sorted(tests, key=lambda test: -expected(test))
    results = {}

    def build_top():
        start = time.monotonic()
        outcome, cpu = run_logged(TOP_BUILD, TOP_BUILD_TIMEOUT, top_log)
        top_state['seconds'] = (time.monotonic() - start, cpu)
        with print_lock:
            print(f'=== top-level testbench build: {outcome}, {top_state["seconds"][0]:.1f} s, '
                  f'{cpu:.1f} CPU s', flush=True)
        with condition:
            if outcome != 'pass':
                top_state['failure'] = 'testbench build ' + outcome.replace('fail', 'failed', 1)
                with print_lock:
                    print_log('top-level testbench build', top_log)
            top_state['built'] = True
            condition.notify_all()

    # Two tests of one unit folder would build the same binary at once, so
    # they run one after the other and the second reuses the first one's build
    busy = set()

    def next_test():
        with condition:
            while pending:
                for index, test in enumerate(pending):
                    folder = build_folder(test[2])
                    if ((top_state['built'] or not uses_top_binary(test[2]))
                            and (folder is None or folder not in busy)):
                        if folder is not None:
                            busy.add(folder)
                        return pending.pop(index)
                condition.wait()
            return None

    def finished(command):
        with condition:
            busy.discard(build_folder(command))
            condition.notify_all()

    def run_test(name, timeout, command):
        if uses_top_binary(command) and top_state['failure']:
            return name, f"fail ({top_state['failure']})", 0.0, 0.0
        log_path = os.path.join(LOG_DIR, f'{name}.log')
        start = time.monotonic()
        outcome, cpu = run_logged(shlex.split(command), timeout, log_path)
        seconds = time.monotonic() - start
        with print_lock:
            print(f'=== {name}: {outcome}, {seconds:.1f} s, {cpu:.1f} CPU s', flush=True)
            if outcome != 'pass':
                print_log(name, log_path)
        return name, outcome, seconds, cpu

    def worker(builds):
        if builds:
            build_top()
        while (test := next_test()) is not None:
            results[test[0]] = run_test(*test)
            finished(test[2])

    jobs = max(1, args.jobs)
    print(f'running {len(tests)} tests, {jobs} at a time, logs in {os.path.relpath(LOG_DIR, ROOT)}',
          flush=True)
    workers = [threading.Thread(target=worker, args=(index == 0 and need_top,))
               for index in range(jobs)]
    for thread in workers:
        thread.start()
    for thread in workers:
        thread.join()
    results = [results[name] for name, _, _ in tests]

    failed = False
    print('\n%-28s %-34s %8s %8s' % ('test', 'result', 'seconds', 'CPU s'))
    for name, outcome, seconds, cpu in results:
        note = ''
        if outcome != 'pass':
            if name in known:
                note = '  known issue'
            else:
                failed = True
        elif name in known:
            note = '  passes, still listed as a known issue'
        print('%-28s %-34s %8.1f %8.1f%s' % (name, outcome, seconds, cpu, note))

    for name in stale:
        print(f'known-issues list names {name}, which is in no test list')
        failed = True

    if args.write_seconds:
        write_seconds(args.seconds, results)

    # CPU time is steadier than wall time on a shared machine, so it gives the
    # estimate for a run on this many otherwise idle cores. The jobs cannot
    # finish before the testbench build and the longest top-level test after
    # it, nor before the longest test of all.
    build_cpu = top_state['seconds'][1]
    test_cpu = sum(result[3] for result in results)
    longest_top = max([result[3] for result, test in zip(results, tests) if uses_top_binary(test[2])] or [0.0])
    longest = max([result[3] for result in results] or [0.0])
    estimate = max((build_cpu + test_cpu) / jobs, build_cpu + longest_top, longest)
    print(f'\ntotal wall time {time.monotonic() - started:.1f} s with {jobs} jobs')
    print(f'CPU time {build_cpu + test_cpu:.0f} s ({build_cpu:.0f} s testbench build, {test_cpu:.0f} s tests), '
          f'longest test {longest:.0f} s, about {estimate / 60:.1f} min on {jobs} idle cores')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
