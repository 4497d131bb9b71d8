#!/usr/bin/env python3
"""Memory limit on a build step."""

import os
import signal
import subprocess
import sys
import time


def group_sizes(group):
    """Return {pid: resident kB} of every process in the group."""
    sizes = {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat", encoding="ascii") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
            if int(fields[2]) != group:
                continue
            with open(f"/proc/{entry}/status", encoding="ascii") as handle:
                for line in handle:
                    if line.startswith("VmRSS:"):
                        sizes[int(entry)] = int(line.split()[1])
        except (OSError, IndexError, ValueError):
            continue
    return sizes


def main():
    if len(sys.argv) < 4 or sys.argv[2] != "--":
        sys.exit("usage: mem_guard.py LIMIT_MB -- COMMAND...")
    limit = int(sys.argv[1]) * 1024
    command = sys.argv[3:]

    # Run the step in a group of its own, so that its compilers are watched and stopped with it
    start = time.time()
    process = subprocess.Popen(command, start_new_session=True)

    # Pass a stop from outside on to the group, which a time-out would otherwise miss
    def forward(number, _frame):
        os.killpg(process.pid, signal.SIGTERM)
        sys.exit(128 + number)

    signal.signal(signal.SIGTERM, forward)
    signal.signal(signal.SIGINT, forward)
    peak = 0
    stopped = False
    while process.poll() is None:
        sizes = group_sizes(process.pid)
        largest = max(sizes.values(), default=0)
        peak = max(peak, largest)
        if largest > limit and not stopped:
            print(f"mem_guard: a process passed {limit // 1024} MB, stopping {command[0]}",
                  flush=True)
            os.killpg(process.pid, signal.SIGTERM)
            stopped = True
        time.sleep(1)

    # Report the largest single process seen
    elapsed = time.time() - start
    print(f"mem_guard: {command[0]} ended with {process.returncode} after {elapsed:.0f} s, "
          f"largest process {peak / 1024 / 1024:.2f} GB", flush=True)
    if stopped:
        sys.exit(3)
    sys.exit(process.returncode)


if __name__ == "__main__":
    main()
