#!/usr/bin/env python3
"""Summarize a synthesis log and fail on a missing report section or a line that does not parse."""
import argparse
import re
import sys

SECTIONS = ["WORST SETUP SLACK", "WORST PATHS BY UNIT", "COUNTS", "CELL USAGE", "END"]
NUMBER = r"-?[0-9.]+(?:e[-+]?[0-9]+)?"
SLACK_LINE = re.compile(rf"^(worst_setup_slack_ps|total_negative_slack_ps) ({NUMBER}|none)$")
UNIT_LINE = re.compile(rf"^unit (\S+) +worst_slack_ps +({NUMBER}|none) cells +(\d+) flops +(\d+) "
                       rf"macros +(\d+) endpoint (\S+)$")
COUNT_LINE = re.compile(r"^(cells|flops|macros) (\d+)$")


def parse(lines, pattern, section, problems, skip=None):
    """Matches of every line of a section up to its first path report, which must all parse."""
    found = []
    for line in lines:
        if line.startswith("--- "):
            break
        if not line.strip() or (skip and skip.match(line)):
            continue
        match = pattern.match(line.strip())
        if match:
            found.append(match.groups())
        else:
            problems.append(f"unparsed line in {section}: {line.strip()[:80]}")
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("--period", type=float, required=True)
    parser.add_argument("--brief", metavar="NAME", help="one line for a unit synthesized alone")
    parser.add_argument("--skip", metavar="REGEX", help="progress notes of the tool to pass over")
    args = parser.parse_args()
    skip = re.compile(args.skip) if args.skip else None

    text = open(args.log, errors="replace").read()
    sections = {}
    for match in re.finditer(r"^#### ([^\n]+)\n(.*?)(?=^#### |\Z)", text, re.M | re.S):
        sections[match.group(1).strip()] = match.group(2).splitlines()
    problems = [f"missing section {name}" for name in SECTIONS if name not in sections]

    slack = dict(parse(sections.get("WORST SETUP SLACK", []), SLACK_LINE, "WORST SETUP SLACK", problems, skip))
    units = parse(sections.get("WORST PATHS BY UNIT", []), UNIT_LINE, "WORST PATHS BY UNIT", problems, skip)
    counts = dict(parse(sections.get("COUNTS", []), COUNT_LINE, "COUNTS", problems, skip))
    if "worst_setup_slack_ps" not in slack:
        problems.append("no worst setup slack")
    elif slack["worst_setup_slack_ps"] == "none":
        problems.append("no timed path")
    if not units:
        problems.append("no unit lines")
    problems += [f"no count of {name}" for name in ("cells", "flops", "macros") if name not in counts]

    worst = None
    if slack.get("worst_setup_slack_ps", "none") != "none":
        worst = float(slack["worst_setup_slack_ps"])
    state = "-" if worst is None else ("met" if worst >= 0 else "VIOLATED")
    if args.brief:
        shown = "-" if worst is None else f"{worst:.1f} ps"
        print(f"{args.brief:10} alone: worst setup slack {shown} ({state}), "
              f"{counts.get('cells', '-')} cells, {counts.get('flops', '-')} flops, "
              f"{counts.get('macros', '-')} macros")
    else:
        print(f"clock period         {args.period:.0f} ps")
        if worst is not None:
            print(f"worst setup slack    {worst:.1f} ps ({state})")
        if slack.get("total_negative_slack_ps", "none") != "none":
            print(f"total negative slack {float(slack['total_negative_slack_ps']):.1f} ps")
        for name in ("cells", "flops", "macros"):
            if name in counts:
                print(f"{name:20} {counts[name]}")
        if units:
            print(f"{'unit':12} {'worst slack ps':>14} {'cells':>9} {'flops':>8} {'macros':>6}  worst endpoint")
            for unit, unit_slack, cells, flops, macros, endpoint in units:
                shown = unit_slack if unit_slack == "none" else f"{float(unit_slack):.1f}"
                print(f"{unit:12} {shown:>14} {cells:>9} {flops:>8} {macros:>6}  {endpoint}")
    for problem in problems:
        print(f"FAIL {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
