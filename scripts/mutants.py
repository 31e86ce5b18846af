#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, or run them against their tests."""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time

from process_tree import run_tree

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
    # A drawn line is known by its text, because line numbers move with edits
    taken = {(row['file'], row['old']) for row in rows}
    quota = {}
    for spec in args.units:
        unit, count = spec.split('=')
        quota[unit] = int(count)
    next_id = max([int(row['id'][1:]) for row in rows] or [0]) + 1
    added = []
    for unit, count in quota.items():
        lines = []
        for path, number, kind in candidate_lines(unit):
            with open(os.path.join(ROOT, path)) as handle:
                text = handle.read().splitlines()[number - 1].strip()
            if (path, text) not in taken:
                lines.append((path, number, kind, text))
        control = shuf([line for line in lines if line[2] == 'control'], args.seed)
        datapath = shuf([line for line in lines if line[2] == 'datapath'], args.seed)
        # Half of a unit's share in control logic, the odd one too
        want_control, want_datapath = (count + 1) // 2, count // 2
        if len(control) < want_control or len(datapath) < want_datapath:
            sys.exit(f'{unit}: {len(control)} control and {len(datapath)} datapath lines left, '
                     f'{want_control} and {want_datapath} needed')
        for path, number, kind, text in control[:want_control] + datapath[:want_datapath]:
            added.append({'id': f'M{next_id:02d}', 'unit': unit, 'kind': kind, 'file': path,
                          'line': str(number), 'old': text, 'new': mutate(text).strip(),
                          'test': f'unit-{unit}', 'status': 'drawn'})
            taken.add((path, text))
            next_id += 1
    # Later draws only add rows, so the existing table text is kept as it is
    new_table = not os.path.exists(args.table)
    with open(args.table, 'a', newline='') as handle:
        if new_table:
            handle.write('# Deliberate test bugs: each row is applied to a copy of the repository, '
                         'never to the product\n')
        writer = csv.DictWriter(handle, FIELDS, delimiter='\t', lineterminator='\n')
        if new_table:
            writer.writeheader()
        writer.writerows(added)
    for row in added:
        print(f"{row['id']} {row['unit']:9s} {row['kind']:8s} {row['file']}:{row['line']} {row['old']}")


def locate(row, root):
    """Find a row's drawn text: at its line, at the nearest copy in its file, or in exactly
    one other file of its unit. Returns (file, line, note) or None when the text is gone."""
    def lines_of(path):
        with open(os.path.join(root, path)) as handle:
            return handle.read().split('\n')

    lines = lines_of(row['file']) if os.path.exists(os.path.join(root, row['file'])) else []
    number = int(row['line'])
    if number <= len(lines) and lines[number - 1].strip() == row['old']:
        return row['file'], number, ''
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row['old']]
    if matches:
        # A line moved by edits elsewhere in the file is followed to the nearest copy
        found = min(matches, key=lambda candidate: abs(candidate - number))
        return row['file'], found, f'moved from line {number}'
    # A line moved into another file of its unit when the file was split
    unit_dir = os.path.join('rtl', row['unit'])
    elsewhere = []
    for name in sorted(os.listdir(os.path.join(root, unit_dir))):
        path = os.path.join(unit_dir, name)
        if name.endswith('.sv') and path != row['file']:
            elsewhere += [(path, index + 1) for index, text in enumerate(lines_of(path))
                          if text.strip() == row['old']]
    if len(elsewhere) == 1:
        path, found = elsewhere[0]
        return path, found, f'moved from {row["file"]}:{number}'
    return None


def check(args):
    gone = []
    for row in read_table(args.table):
        found = locate(row, ROOT)
        if found is None:
            gone.append(row['id'])
            print(f"{row['id']} {row['unit']:9s} line gone: {row['file']}:{row['line']} "
                  f"no longer holds '{row['old']}'")
        elif found[2]:
            print(f"{row['id']} {row['unit']:9s} {found[0]}:{found[1]} ({found[2]})")
    if gone:
        print(f'rows whose line is gone, to leave the table: {" ".join(gone)}')
    return 1 if gone else 0


LINT_TIMEOUT = 300
# Rows of one unit that share a copy folder and run one after another
GROUP_ROWS = 3

# Signs that the test failed to build: a Verilator compile error, or make failing on
# the target that builds a simulation binary (V<top>) rather than on the run
BUILD_FAILURE = re.compile(r'%Error: Exiting due to|^%Error-[A-Z]|^%Error: Can\'t |'
                           r'\*\*\* \[[^\]]*(/|\b)V\w+(\.mk)?\] Error|testbench (build failed|did not build)',
                           re.M)


# A failed check as the test itself reports it: a FAIL verdict line, a result
# line that ends in a FAIL verdict, or an assertion, $error or $fatal of a
# running simulation, which Verilator stamps with the simulation time (compile
# errors carry no time)
TEST_FAILURE = re.compile(r'^[ \t]*(\S+:?[ \t]+)?FAIL(ED)?\b|[ \t:]FAIL[ \t]*$|^\[\d+\] %(Error|Fatal)\b', re.M)


def group_cpu(group):
    """CPU seconds of the live processes of a process group and of the children they reaped."""
    ticks = os.sysconf('SC_CLK_TCK')
    total = 0
    for entry in os.listdir('/proc'):
        if not entry.isdigit():
            continue
        try:
            with open(f'/proc/{entry}/stat') as handle:
                fields = handle.read().rsplit(')', 1)[1].split()
        except OSError:
            continue
        if int(fields[2]) == group:
            total += sum(int(value) for value in fields[11:15])
    return total / ticks


def quoted(whole, failure):
    """The whole output line on which a failure was found."""
    output = whole.decode(errors='replace')
    start = output.rfind('\n', 0, failure.start()) + 1
    return output[start:].split('\n', 1)[0].strip()


def run_to_failure(command, cwd, timeout, log_path):
    """Run a test and stop it at the first failed check it reports, because the
    checks after it cannot turn the failure into a pass. Returns the exit status
    (None after a wall-clock time-out), the CPU seconds and the failure line that
    stopped the test, if one did."""
    # A simulation writing into a file buffers its output in blocks, so a
    # failure would be seen only several checks later. Line buffering (stdbuf
    # for the C library, PYTHONUNBUFFERED for Python) shows it at once.
    if shutil.which('stdbuf'):
        command = 'stdbuf -oL -eL ' + command
    environment = dict(os.environ, PYTHONUNBUFFERED='1')
    with open(log_path, 'w') as log:
        process = subprocess.Popen(command, shell=True, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=environment)
        deadline = time.monotonic() + timeout
        seen = 0
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            with open(log_path, 'rb') as handle:
                handle.seek(seen)
                text = handle.read()
            # Only whole lines are searched, the rest is read again next time
            whole = text[:text.rfind(b'\n') + 1]
            seen += len(whole)
            failure = TEST_FAILURE.search(whole.decode(errors='replace'))
            if pid:
                # The test ended by itself. A failure line of its last output is
                # quoted only when the test failed and was built.
                line = None
                code = os.waitstatus_to_exitcode(status)
                with open(log_path, errors='replace') as handle:
                    built = not BUILD_FAILURE.search(handle.read())
                if failure and code != 0 and built:
                    line = quoted(whole, failure)
                return code, usage.ru_utime + usage.ru_stime, line
            if failure or time.monotonic() > deadline:
                cpu = group_cpu(process.pid)
                os.killpg(process.pid, signal.SIGKILL)
                os.wait4(process.pid, 0)
                if failure:
                    return 1, cpu, quoted(whole, failure)
                return None, cpu, None
            time.sleep(0.2)


def apply_row(row, root):
    """Put a row's fault into the tree at root. Returns where it went, as locate does."""
    found = locate(row, root)
    if found is None:
        return None
    path, number, _ = found
    target = os.path.join(root, path)
    with open(target) as handle:
        lines = handle.read().split('\n')
    lines[number - 1] = lines[number - 1].replace(row['old'], row['new'])
    with open(target, 'w') as handle:
        handle.write('\n'.join(lines))
    return found


def apply(args):
    """Copy rtl/ into a folder of its own and put one row's fault into the copy."""
    rows = {row['id']: row for row in read_table(args.table)}
    if args.id not in rows:
        print(f'{args.id} is not in {args.table}')
        return 1
    row = rows[args.id]
    shutil.rmtree(args.into, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, 'rtl'), os.path.join(args.into, 'rtl'))
    found = apply_row(row, args.into)
    if found is None:
        print(f"{row['id']} line gone: {row['file']}:{row['line']} no longer holds '{row['old']}'")
        return 1
    print(f"{row['id']} applied at {found[0]}:{found[1]} in {args.into}")
    return 0


def run_row(row, tests, folder):
    """Apply one row to a fresh copy in its group's folder and run its test.
    Returns (outcome, message, CPU seconds)."""
    copy = os.path.join(ROOT, 'build', 'mutants', folder)
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns('build', '.git'))
    found = apply_row(row, copy)
    if found is None:
        return 'gone', (f"{row['id']} {row['unit']:9s} line gone: {row['file']}:{row['line']} "
                        f"no longer holds '{row['old']}', so the row must leave the table"), 0.0
    path, number, note = found
    where = f'{path}:{number}' + (f' ({note})' if note else '')
    unit_list = os.path.join('rtl', row['unit'], row['unit'] + '.f')
    os.makedirs(os.path.join(copy, 'build'), exist_ok=True)
    started = time.monotonic()
    lint, cpu = run_tree(['verilator', '--lint-only', '-Wno-fatal', '-Wno-lint', '-Wno-style',
                          'rtl/pkg/scv_pkg.sv', *sorted(
                              os.path.join('rtl', 'wrap', name)
                              for name in os.listdir(os.path.join(copy, 'rtl', 'wrap'))),
                          '-f', unit_list, '--top-module', 'scv_' + row['unit']],
                         copy, LINT_TIMEOUT, os.path.join(copy, 'build', 'lint.log'))
    if lint != 0:
        return 'unbuilt', (f"{row['id']} {row['unit']:9s} {where} does not build, "
                           f"so the row must leave the table"), cpu
    timeout, command = test_command(row['test'], tests)
    log_path = os.path.join(copy, 'build', 'mutant.log')
    status, test_cpu, failure = run_to_failure(command, copy, timeout, log_path)
    cpu += test_cpu
    shutil.copyfile(log_path, os.path.join(ROOT, 'build', 'mutants', row['id'] + '.log'))
    with open(log_path, errors='replace') as handle:
        output = handle.read()
    # Only the test's own checks kill: a build failure or a wall-clock time-out does not
    detail = ''
    if failure:
        verdict = 'killed'
        detail = f" at '{failure}'"
    elif status is None:
        verdict = 'survived (wall-clock time-out, not a kill)'
    elif status == 0:
        verdict = 'survived'
    elif BUILD_FAILURE.search(output):
        verdict = 'survived (the test did not build, not a kill)'
    else:
        verdict = 'killed'
    return verdict, (f"{row['id']} {row['unit']:9s} {row['kind']:8s} {where} {verdict}{detail} "
                     f"({time.monotonic() - started:.0f} s, {cpu:.0f} CPU s)"), cpu


def test_command(entry, tests):
    """A test of dv/tests.txt, with any make variables that the table adds to
    it (unit-ctrl TESTS=reset_values runs one scenario of unit-ctrl)."""
    name, *variables = entry.split()
    timeout, command = tests[name]
    return timeout, ' '.join([command, *variables])


def skipped(row):
    """Rows that are not run: at most two waived, and those proved equivalent."""
    return row['status'].startswith(('waived', 'equivalent'))


def test_seconds():
    """CPU seconds of each test in an earlier run, to start the costliest units first."""
    seconds = {}
    path = os.path.join(ROOT, 'dv', 'test_seconds.txt')
    if os.path.isfile(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split('#', 1)[0].split()
                if len(fields) >= 2:
                    seconds[fields[0]] = float(fields[-1])
    return seconds


def run(args):
    rows = read_table(args.table)
    tests = {}
    with open(os.path.join(ROOT, 'dv', 'tests.txt')) as handle:
        for line in handle:
            fields = line.split('#', 1)[0].split(None, 2)
            if len(fields) == 3:
                tests[fields[0]] = (int(fields[1]), fields[2].strip())
    waived = [row['id'] for row in rows if row['status'].startswith('waived')]
    if len(waived) > 2:
        print(f'at most two rows may be waived, the table waives {len(waived)}')
        return 1
    missing = sorted({row['test'].split()[0] for row in rows} - set(tests))
    if missing:
        print(f'tests named in the table but not in dv/tests.txt: {" ".join(missing)}')
        return 1
    selected = [row for row in rows if not args.units or row['unit'] in args.units]

    # The rows of one unit run one after another in the same copy folder, so
    # Verilator writes the same file names into its code, and a testbench
    # binary that the fault does not reach is linked from cached objects. A
    # unit with many rows is split into groups of at most GROUP_ROWS, each in
    # a folder of its own, so that its rows do not decide the phase's time
    # on two cores.
    os.environ.setdefault('CCACHE_DIR', os.path.join(ROOT, 'build', 'ccache'))
    os.environ.setdefault('OPENBLAS_NUM_THREADS', '1')
    units = {}
    for row in selected:
        if not skipped(row):
            units.setdefault(row['unit'], []).append(row)
    groups = []
    for unit, rows_of_unit in units.items():
        count = -(-len(rows_of_unit) // GROUP_ROWS)
        for index in range(count):
            groups.append((f'{unit}_{index}' if count > 1 else unit, rows_of_unit[index::count]))
    seconds = test_seconds()
    order = sorted(groups, key=lambda group: -len(group[1]) * seconds.get(group[1][0]['test'].split()[0], 60.0))

    def run_group(folder, group):
        return {row['id']: run_row(row, tests, folder) for row in group}

    survivors, gone, unbuilt = [], [], []
    started = time.monotonic()
    total_cpu = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {}
        for folder, group in order:
            future = pool.submit(run_group, folder, group)
            futures.update({row['id']: future for row in group})
        for row in selected:
            if skipped(row):
                # An equivalent mutant cannot be killed, so its run would only
                # cost time. Its line is still looked up, because a row whose
                # line is gone must leave the table.
                if locate(row, ROOT) is None:
                    gone.append(row['id'])
                    print(f"{row['id']} {row['unit']:9s} line gone: {row['file']}:{row['line']} "
                          f"no longer holds '{row['old']}'", flush=True)
                else:
                    print(f"{row['id']} {row['unit']:9s} not run, {row['status']}", flush=True)
                continue
            outcome, message, cpu = futures[row['id']].result()[row['id']]
            total_cpu += cpu
            print(message, flush=True)
            if outcome == 'gone':
                gone.append(row['id'])
            elif outcome == 'unbuilt':
                unbuilt.append(row['id'])
            elif outcome != 'killed':
                survivors.append(row['id'])

    known = set()
    if args.known:
        with open(args.known) as handle:
            known = set(re.findall(r'``mutant:(M[0-9]+)``', handle.read()))
    for name in survivors:
        if name in known:
            print(f'{name} survives, listed as a known issue')
    # Neither kind is a kill: both stay failures until the row leaves the table
    if gone:
        print(f'rows whose line is gone: {" ".join(gone)}')
    if unbuilt:
        print(f'rows that do not build: {" ".join(unbuilt)}')
    print(f'{len(selected)} rows in {time.monotonic() - started:.0f} s with {args.jobs} jobs, '
          f'{total_cpu:.0f} CPU s')
    return 1 if (set(survivors) - known) or gone or unbuilt else 0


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
    run_parser.add_argument('-j', '--jobs', type=int, default=len(os.sched_getaffinity(0)),
                            help='rows run at once (default: the cores this process may use)')
    run_parser.add_argument('--known', help='file whose ``mutant:Mnn`` entries list known survivors')
    check_parser = sub.add_parser('check', help='locate every row without running it')
    check_parser.add_argument('--table', required=True)
    apply_parser = sub.add_parser('apply', help='copy rtl/ into a folder and apply one row there')
    apply_parser.add_argument('--table', required=True)
    apply_parser.add_argument('--into', required=True)
    apply_parser.add_argument('id')
    args = parser.parse_args()
    if args.verb == 'draw':
        draw(args)
        return 0
    if args.verb == 'check':
        return check(args)
    if args.verb == 'apply':
        return apply(args)
    return run(args)


if __name__ == '__main__':
    sys.exit(main())
