#!/usr/bin/env python3
"""Read the reports of one layout run and fail on a violation or on a missing report or section."""
import argparse
import glob
import json
import os
import re
import sys


def load(path, problems):
    if not os.path.isfile(path):
        problems.append(f"missing report {path}")
        return {}
    return json.load(open(path))


def sections(path, problems):
    """Sections of a report written by syn/layout/signoff.tcl, each a dict of its key and value lines."""
    if not os.path.isfile(path):
        problems.append(f"missing report {path}")
        return {}
    found = {}
    current = None
    for line in open(path, errors="replace"):
        words = line.split()
        if line.startswith("#### "):
            current = found.setdefault(line[5:].strip(), {})
        elif current is not None and len(words) == 2:
            current[words[0]] = words[1]
    if "END" not in found:
        problems.append(f"{path} ends early")
    return found


def number(section, key, source, problems):
    try:
        return float(section[key])
    except (KeyError, ValueError):
        problems.append(f"missing or unreadable {key} in {source}")
        return None


def port_delays(def_path, sdc_path, problems):
    """Ports (clk excluded) that lack a minimum or a maximum input or output delay."""
    if not os.path.isfile(def_path) or not os.path.isfile(sdc_path):
        problems.append(f"missing {def_path} or {sdc_path}")
        return None, []
    text = open(def_path, errors="replace").read()
    pins = re.search(r"^PINS \d+ ;(.*?)^END PINS", text, re.M | re.S)
    if not pins:
        problems.append(f"no PINS section in {def_path}")
        return None, []
    ports = {}
    for entry in pins.group(1).split(";"):
        name = re.search(r"^\s*-\s+(\S+)", entry)
        direction = re.search(r"\+ DIRECTION (\w+)", entry)
        if not name or not direction or re.search(r"\+ USE (POWER|GROUND)", entry):
            continue
        ports[name.group(1).replace("\\", "")] = direction.group(1)
    delays = {}
    line_form = re.compile(r"^set_(input|output)_delay .* -(min|max) .*\[get_ports \{([^}]*)\}\]", re.M)
    for kind, bound, names in line_form.findall(open(sdc_path, errors="replace").read()):
        for name in names.split():
            delays.setdefault(name.replace("\\", ""), set()).add(f"{kind}_{bound}")
    lacking = []
    for name, direction in ports.items():
        if name == "clk":
            continue
        kind = "input" if direction == "INPUT" else "output"
        if not {f"{kind}_min", f"{kind}_max"} <= delays.get(name, set()):
            lacking.append(name)
    return len(ports) - ("clk" in ports), lacking


def metric(data, key, source, problems):
    if key not in data:
        problems.append(f"missing metric {key} in {source}")
        return None
    return data[key]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", help="WORK_HOME of the flow run")
    parser.add_argument("--design", required=True)
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--corners", default="WC BC")
    args = parser.parse_args()

    base = f"{args.work}/%s/{args.platform}/{args.design}/base"
    logs, reports, results = base % "logs", base % "reports", base % "results"
    problems = []
    route = load(f"{logs}/5_2_route.json", problems)
    final = load(f"{logs}/6_report.json", problems)

    # ROUTING
    drc = metric(route, "detailedroute__route__drc_errors", "5_2_route.json", problems)
    antenna = metric(route, "detailedroute__antenna__violating__nets", "5_2_route.json", problems)
    nets = metric(route, "detailedroute__route__net", "5_2_route.json", problems)

    # TIMING
    setup_ws = metric(final, "finish__timing__setup__ws", "6_report.json", problems)
    hold_ws = metric(final, "finish__timing__hold__ws", "6_report.json", problems)
    signoff_rpt = f"{reports}/6_signoff.rpt"
    signoff = sections(signoff_rpt, problems)
    corners = {}
    for corner in args.corners.split():
        section = signoff.get(f"CORNER {corner}")
        if section is None:
            problems.append(f"corner {corner} not in {signoff_rpt}")
            continue
        corners[corner] = {key: number(section, key, f"corner {corner}", problems)
                           for key in ("setup_ws", "setup_tns", "hold_ws", "hold_tns")}
    routing = signoff.get("ROUTING")
    if routing is None:
        problems.append(f"no routing section in {signoff_rpt}")
        routing = {}
    unrouted = number(routing, "unrouted_nets", "routing section", problems)

    # PORT DELAYS
    ports, lacking = port_delays(f"{results}/6_final.def", f"{results}/6_final.sdc", problems)

    # OUTPUTS
    for name in ("6_final.odb", "6_final.v", "6_final.gds"):
        if not glob.glob(f"{results}/{name}"):
            problems.append(f"missing result {name}")

    cells = final.get("finish__design__instance__count__stdcell")
    macros = final.get("finish__design__instance__count__macros")
    print(f"layout of {args.design}")
    print(f"  standard cells       {cells}")
    print(f"  macros               {macros}")
    print(f"  routed nets          {nets}")
    print(f"  route DRC errors     {drc}")
    print(f"  antenna nets         {antenna}")
    print(f"  unrouted nets        {'-' if unrouted is None else f'{unrouted:.0f}'}")
    print(f"  ports, delays        {ports} ports, {len(lacking)} lacking a min or max delay")
    print(f"  setup / hold WS ps   {setup_ws} / {hold_ws} (worst of all corners)")
    for corner, figures in corners.items():
        shown = {key: "-" if value is None else f"{value:.1f}" for key, value in figures.items()}
        print(f"  corner {corner:<4}       setup WS {shown['setup_ws']} TNS {shown['setup_tns']}, "
              f"hold WS {shown['hold_ws']} TNS {shown['hold_tns']} ps")

    if drc not in (None, 0):
        problems.append(f"{drc} route DRC errors")
    if antenna not in (None, 0):
        problems.append(f"{antenna} nets with antenna violations")
    if unrouted:
        problems.append(f"{unrouted:.0f} unrouted nets")
    if lacking:
        problems.append(f"no min and max delay on {len(lacking)} ports, such as {lacking[0]}")
    if setup_ws is not None and setup_ws < 0:
        problems.append(f"negative setup slack {setup_ws} ps")
    if hold_ws is not None and hold_ws < 0:
        problems.append(f"negative hold slack {hold_ws} ps")
    for corner, figures in corners.items():
        for check in ("setup", "hold"):
            slack = figures[f"{check}_ws"]
            if slack is not None and slack < 0:
                problems.append(f"negative {check} slack {slack} ps at corner {corner}")
    for problem in problems:
        print(f"  FAIL {problem}")
    print(f"{'FAIL' if problems else 'PASS'} pnr {args.design}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
