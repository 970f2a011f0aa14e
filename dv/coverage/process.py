"""A child process with its wall and CPU time."""
import os
import signal
import subprocess
import time


def run_timed(command, out, cwd, env=None, timeout=None):
    """Return the exit status (None after a time-out), the wall seconds and
    the user plus system seconds of the command and every child it waited for."""
    start = time.time()
    process = subprocess.Popen(command, cwd=cwd, env=env, stdout=out, stderr=subprocess.STDOUT,
                               start_new_session=True)
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = result = os.waitstatus_to_exitcode(status)
            break
        if timeout is not None and time.time() - start > timeout:
            os.killpg(process.pid, signal.SIGKILL)
            _, status, usage = os.wait4(process.pid, 0)
            process.returncode = os.waitstatus_to_exitcode(status)
            result = None
            break
        time.sleep(0.2)
    return result, time.time() - start, usage.ru_utime + usage.ru_stime
