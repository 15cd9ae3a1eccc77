#!/usr/bin/env python3
"""Run a command in its own process group and stop it past a memory or wall-clock limit."""
import argparse
import os
import signal
import subprocess
import sys
import time


def group_rss_kb(group):
    """Resident memory of every process in the group, in kB."""
    total = 0
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
            if int(fields[2]) != group:
                continue
            with open(f"/proc/{entry}/status") as handle:
                for line in handle:
                    if line.startswith("VmRSS:"):
                        total += int(line.split()[1])
                        break
        except (OSError, IndexError, ValueError):
            continue
    return total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mem-gb", type=float, required=True)
    parser.add_argument("--timeout", type=float, default=0, help="seconds, 0 for none")
    parser.add_argument("--name", default="job")
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    if not command:
        parser.error("no command")

    start = time.time()
    child = subprocess.Popen(command, start_new_session=True)
    limit_kb = args.mem_gb * 1024 * 1024
    peak_kb = 0
    reason = None
    while child.poll() is None:
        rss_kb = group_rss_kb(child.pid)
        peak_kb = max(peak_kb, rss_kb)
        if rss_kb > limit_kb:
            reason = f"memory {rss_kb / 1048576:.1f} GB above {args.mem_gb:g} GB"
        elif args.timeout and time.time() - start > args.timeout:
            reason = f"wall time above {args.timeout:.0f} s"
        if reason:
            os.killpg(child.pid, signal.SIGTERM)
            try:
                child.wait(timeout=30)
            except subprocess.TimeoutExpired:
                os.killpg(child.pid, signal.SIGKILL)
                child.wait()
            break
        time.sleep(1)

    status = child.returncode
    wall = time.time() - start
    print(f"{args.name}: exit {status}, {wall:.0f} s, peak {peak_kb / 1048576:.2f} GB", file=sys.stderr)
    if reason:
        print(f"{args.name}: stopped, {reason}", file=sys.stderr)
        return 1
    return status if status >= 0 else 128 - status


if __name__ == "__main__":
    sys.exit(main())
