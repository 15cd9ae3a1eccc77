#!/usr/bin/env python3
"""Read the reports of one layout run and fail on a violation or on a missing report."""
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
    route_log = f"{logs}/5_2_route.log"
    unrouted = None
    if os.path.isfile(route_log):
        unrouted = len(re.findall(r"unrouted", open(route_log, errors="replace").read(), re.I))
    else:
        problems.append(f"missing log {route_log}")

    # TIMING
    setup_ws = metric(final, "finish__timing__setup__ws", "6_report.json", problems)
    hold_ws = metric(final, "finish__timing__hold__ws", "6_report.json", problems)
    setup_tns = metric(final, "finish__timing__setup__tns", "6_report.json", problems)
    hold_tns = metric(final, "finish__timing__hold__tns", "6_report.json", problems)
    finish_rpt = f"{reports}/6_finish.rpt"
    corners_seen = set()
    if os.path.isfile(finish_rpt):
        corners_seen = set(re.findall(r"^Corner: (\w+)", open(finish_rpt, errors="replace").read(), re.M))
    else:
        problems.append(f"missing report {finish_rpt}")
    for corner in args.corners.split():
        if corner not in corners_seen:
            problems.append(f"corner {corner} not in {finish_rpt}")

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
    print(f"  unrouted mentions    {unrouted}")
    print(f"  setup WNS / TNS ps   {setup_ws} / {setup_tns}")
    print(f"  hold WNS / TNS ps    {hold_ws} / {hold_tns}")
    print(f"  corners reported     {' '.join(sorted(corners_seen)) or '-'}")

    if drc not in (None, 0):
        problems.append(f"{drc} route DRC errors")
    if antenna not in (None, 0):
        problems.append(f"{antenna} nets with antenna violations")
    if unrouted:
        problems.append("the route log reports unrouted nets")
    if setup_ws is not None and setup_ws < 0:
        problems.append(f"negative setup slack {setup_ws} ps")
    if hold_ws is not None and hold_ws < 0:
        problems.append(f"negative hold slack {hold_ws} ps")
    for problem in problems:
        print(f"  FAIL {problem}")
    print(f"{'FAIL' if problems else 'PASS'} pnr {args.design}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
