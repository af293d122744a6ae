"""Runs one make target and appends its wall and CPU seconds to a table.

Usage: python3 scripts/timed.py TABLE make TARGET [ARGS...]
The CPU time is the user and system time of the target and every process it
waited for, from wait4.
"""

import os
import subprocess
import sys
import time


def main():
    table, command = sys.argv[1], sys.argv[2:]
    start = time.time()
    process = subprocess.Popen(command)
    _, status, usage = os.wait4(process.pid, 0)
    code = os.waitstatus_to_exitcode(status)
    wall = time.time() - start
    cpu = usage.ru_utime + usage.ru_stime
    with open(table, "a") as handle:
        handle.write(f"{' '.join(command[1:]):24s} {wall:8.0f} {cpu:8.0f} {code:5d}\n")
    return code


if __name__ == "__main__":
    sys.exit(main())
