"""Run a command in its own process group and account for the CPU time of its whole tree."""
import os
import signal
import subprocess
import time


def run_tree(command, cwd, timeout, log_path, shell=False, header=None):
    """Run a command with its output in a log, after an optional header line. Returns the
    exit status (None after a time-out, which kills the group) and the CPU seconds of the
    command and of every process it waited for. Processes killed on a time-out are not
    waited for, so their CPU time is missing."""
    with open(log_path, 'w') as log:
        if header is not None:
            log.write(header + '\n')
            log.flush()
        process = subprocess.Popen(command, shell=shell, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        deadline = time.monotonic() + timeout
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                return os.waitstatus_to_exitcode(status), usage.ru_utime + usage.ru_stime
            if time.monotonic() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                _, status, usage = os.wait4(process.pid, 0)
                return None, usage.ru_utime + usage.ru_stime
            time.sleep(0.2)
