#!/usr/bin/env python3
"""Summarize a synthesis log and fail if one of its report sections is missing."""
import argparse
import re
import sys

SECTIONS = ["RESULTS", "WORST SETUP SLACK", "WORST PATHS BY UNIT", "COUNTS", "CELL USAGE", "END"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("--period", type=float, required=True)
    args = parser.parse_args()

    text = open(args.log, errors="replace").read()
    sections = {}
    for match in re.finditer(r"^#### ([^\n]+)\n(.*?)(?=^#### |\Z)", text, re.M | re.S):
        sections[match.group(1).strip()] = match.group(2)
    missing = [name for name in SECTIONS if name not in sections]

    slack = re.search(r"^worst_setup_slack_ps (\S+)", sections.get("WORST SETUP SLACK", ""), re.M)
    units = re.findall(r"^unit (\S+) +worst_slack_ps +(\S+) endpoint (\S+)",
                       sections.get("WORST PATHS BY UNIT", ""), re.M)
    counts = dict(re.findall(r"^(cells|flops|macros) (\d+)$", sections.get("COUNTS", ""), re.M))
    if not slack:
        missing.append("worst setup slack value")
    if not units:
        missing.append("unit paths")
    missing += [name for name in ("cells", "flops", "macros") if name not in counts]

    print(f"clock period         {args.period:.0f} ps")
    if slack:
        worst = float(slack.group(1))
        state = "met" if worst >= 0 else "VIOLATED"
        print(f"worst setup slack    {worst:.1f} ps ({state})")
    for name in ("cells", "flops", "macros"):
        if name in counts:
            print(f"{name:20} {counts[name]}")
    if units:
        print("worst endpoint of each unit:")
        for unit, unit_slack, endpoint in units:
            print(f"  {unit:12} {float(unit_slack):9.1f} ps  {endpoint}")
    if missing:
        print("missing in the synthesis report: " + ", ".join(missing))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
