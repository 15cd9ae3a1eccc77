#!/usr/bin/env python3
"""Line and branch coverage of rtl/ over every test run, and the cover points of the test plan."""
import argparse
import collections
import glob
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import testflow  # noqa: E402

TARGET_PERCENT = 90.0
RTL_ROOT = "rtl/"
EXCLUSIONS = "dv/coverage_exclusions.txt"
COVER_FLAGS = "--coverage-line --coverage-user"

# Cover points of the test plan (Cover points section), all in the bound checker of htm_top.
# "each" must be hit at every generate index found, "any" at one index at least.
PLAN_CHECKER = "dv/sva/htm_top_sva.sv"
PLAN_COVERS = [
    ("c_truncated", "each", "a truncated frame on each uplink"),
    ("c_uplink_stall", "any", "an uplink stall"),
    ("c_ready_and_down", "any", "ready and down in the same cycle"),
    ("c_back_to_back", "any", "back-to-back frames on an uplink"),
    ("c_packet_path_frame", "any", "a frame on the packet path"),
    ("c_xoff", "any", "a rise of XOFF"),
    ("c_slverr", "any", "a PSLVERR"),
    ("c_irq", "any", "irq"),
]


# RUNS
def build_key(scope, params):
    return scope + ("." + "_".join(p.replace("=", "") for p in params) if params else "")


def write_rules(runs, out_dir, rules_path):
    """Make rules that build each model with coverage and run every test on it."""
    lines = []
    statuses = []
    built = set()
    # Long top-level builds and runs go first in the pool
    ordered = sorted(runs, key=lambda run: run[1] != "top")
    for name, scope, files, top, params, plusargs in ordered:
        key = build_key(scope, params)
        gargs = " ".join(f"-G{p}" for p in params)
        model_dir = f"{out_dir}/vl/{key}"
        model = f"{model_dir}/V{top}"
        if key not in built:
            built.add(key)
            lines += [f"{model}: $(TEST_SOURCES)",
                      f"\t@mkdir -p {model_dir}",
                      f"\t@$(call vl_build,{files},{top},{gargs} {COVER_FLAGS},{model_dir}) "
                      f"> {model_dir}/build.log 2>&1 || "
                      f"(echo 'build failed: {model_dir}/build.log'; exit 1)",
                      ""]
        run = f"{name}.vl"
        data = f"{out_dir}/data/{run}.dat"
        status = f"{out_dir}/test/run/{run}.status"
        statuses.append(status)
        plus = " ".join(plusargs + [f"+verilator+coverage+file+{data}"])
        lines += [f"{status}: {model}",
                  f"\t@rm -f {data}",
                  f"\t@$(TESTFLOW) run --name {run} --timeout $(TEST_TIMEOUT) -- "
                  f"$(call vl_run,{model},{testflow.seed_of(plusargs)},{plus})",
                  ""]
    lines.insert(0, ".PHONY: coverage-runs\ncoverage-runs: " + " ".join(statuses) + "\n")
    with open(rules_path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def run_all(runs, out_dir, jobs):
    os.makedirs(f"{out_dir}/data", exist_ok=True)
    os.makedirs(f"{out_dir}/test/run", exist_ok=True)
    for stale in glob.glob(f"{out_dir}/test/run/*.status") + glob.glob(f"{out_dir}/data/*.dat"):
        os.remove(stale)
    rules = f"{out_dir}/runs.mk"
    write_rules(runs, out_dir, rules)
    # The run rules take the log and status folders of testflow from BUILD
    env = dict(os.environ, BUILD=out_dir)
    with open(f"{out_dir}/jobs.log", "w") as log:
        subprocess.run(["make", "--no-print-directory", "-k", f"-j{jobs}", "-f", "Makefile",
                        "-f", rules, f"BUILD={out_dir}", "coverage-runs"],
                       stdout=log, stderr=subprocess.STDOUT, env=env, check=False)


def run_results(runs, out_dir):
    """Verdict of every run and the coverage files of the passing ones."""
    results = []
    for name, *_ in runs:
        run = f"{name}.vl"
        status = f"{out_dir}/test/run/{run}.status"
        data = f"{out_dir}/data/{run}.dat"
        if os.path.isfile(status):
            verdict, _, detail = open(status).read().rstrip("\n").split("\t")
        else:
            verdict, detail = "FAIL", "not run (build failed)"
        has_data = os.path.isfile(data) and os.path.getsize(data) > 0
        if verdict == "PASS" and not has_data:
            verdict, detail = "FAIL", "no coverage data written"
        results.append((run, verdict, detail, data if verdict == "PASS" else None))
    return results


# COVERAGE DATABASE
def parse_points(path):
    """Points of a coverage file as (fields, count)."""
    entry = re.compile(r"^C '(.*)' ([0-9]+)$")
    points = []
    for raw in open(path, errors="replace"):
        match = entry.match(raw.rstrip("\n"))
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def line_set(spec, fallback):
    lines = set()
    for part in spec.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {fallback}


def rtl_path(name):
    path = os.path.relpath(os.path.abspath(name))
    return path if path.startswith(RTL_ROOT) else None


# EXCLUSIONS
def read_exclusions(path):
    """Exclusions as (file, first line, last line, reason, source line); malformed ones are errors."""
    exclusions, errors = [], []
    if not os.path.isfile(path):
        return exclusions, errors
    for number, raw in enumerate(open(path), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split(None, 2)
        match = re.fullmatch(r"([0-9]+)(?:-([0-9]+))?", words[1]) if len(words) > 1 else None
        if len(words) < 3 or not match:
            errors.append(f"{path}:{number}: expected <file> <line or range> <reason>")
            continue
        first, last = int(match.group(1)), int(match.group(2) or match.group(1))
        if not os.path.isfile(words[0]) or last < first:
            errors.append(f"{path}:{number}: no such file or bad range")
            continue
        exclusions.append((os.path.relpath(words[0]), first, last, words[2], number))
    return exclusions, errors


def excluded_by(exclusions, path, line):
    for exclusion in exclusions:
        if exclusion[0] == path and exclusion[1] <= line <= exclusion[2]:
            return exclusion
    return None


# MEASUREMENT
def measure(points, exclusions):
    """Hit counts per RTL line and per branch, merged over instances, and exclusion use."""
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    used = collections.defaultdict(int)
    excluded_hit = collections.defaultdict(int)
    for fields, count in points:
        path = rtl_path(fields.get("f", ""))
        if path is None or fields.get("t") not in ("line", "branch"):
            continue
        first = int(fields.get("l", "0"))
        body = line_set(fields.get("S", ""), first) if "S" in fields or fields["t"] == "line" else set()
        for number in body:
            exclusion = excluded_by(exclusions, path, number)
            if exclusion:
                used[exclusion[4]] += 1
                excluded_hit[exclusion[4]] += count
            else:
                lines[(path, number)] += count
        # Branches: both arms of if and ?:, and every case item
        if fields["t"] == "branch" or fields.get("o") == "case":
            exclusion = excluded_by(exclusions, path, first)
            if exclusion:
                used[exclusion[4]] += 1
                excluded_hit[exclusion[4]] += count
            else:
                key = (path, first, fields.get("n", ""), fields.get("o", ""))
                branches[key] += count
    return lines, branches, used, excluded_hit


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def file_table(lines, branches):
    files = sorted({key[0] for key in lines} | {key[0] for key in branches})
    rows = []
    for path in files:
        line_hits = [count for key, count in lines.items() if key[0] == path]
        branch_hits = [count for key, count in branches.items() if key[0] == path]
        rows.append((path, sum(1 for c in line_hits if c), len(line_hits),
                     sum(1 for c in branch_hits if c), len(branch_hits)))
    return rows


def format_table(rows):
    width = max([len(row[0]) for row in rows] + [5])
    out = [f"{'file':{width}}  {'lines':>13}  {'%':>6}  {'branches':>13}  {'%':>6}",
           "-" * (width + 46)]
    for path, line_hit, line_total, branch_hit, branch_total in rows:
        out.append(f"{path:{width}}  {line_hit:>6}/{line_total:<6}  "
                   f"{percent(line_hit, line_total):6.1f}  {branch_hit:>6}/{branch_total:<6}  "
                   f"{percent(branch_hit, branch_total):6.1f}")
    totals = [sum(row[i] for row in rows) for i in range(1, 5)]
    out.append("-" * (width + 46))
    out.append(f"{'total':{width}}  {totals[0]:>6}/{totals[1]:<6}  {percent(totals[0], totals[1]):6.1f}  "
               f"{totals[2]:>6}/{totals[3]:<6}  {percent(totals[2], totals[3]):6.1f}")
    return out, totals


def ranges(numbers):
    numbers = sorted(numbers)
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans)


def uncovered_report(lines, branches):
    missed_lines = collections.defaultdict(set)
    for (path, number), count in lines.items():
        if not count:
            missed_lines[path].add(number)
    missed_branches = collections.defaultdict(list)
    for (path, number, column, kind), count in sorted(branches.items()):
        if not count:
            missed_branches[path].append(f"{number}:{kind}")
    out = []
    for path in sorted(set(missed_lines) | set(missed_branches)):
        out.append(path)
        if missed_lines[path]:
            out.append(f"  lines    {ranges(missed_lines[path])}")
        if missed_branches[path]:
            out.append(f"  branches {' '.join(missed_branches[path])}")
    return out


# COVER POINTS
def cover_points(points):
    """Hits of every user cover point as {(file, name): {index: count}}."""
    covers = collections.defaultdict(lambda: collections.defaultdict(int))
    for fields, count in points:
        if fields.get("t") != "user":
            continue
        path = os.path.relpath(os.path.abspath(fields.get("f", "")))
        name = fields.get("o", "")
        # Generate indices show as [N], or as __BRA__N__KET__ when escaped; Verilator merges
        # the points of a cover inside a generate loop into one with index "*".
        index = re.findall(r"(?:\[|__BRA__)([0-9]+|\*)(?:\]|__KET__)", fields.get("h", ""))
        covers[(path, name)][index[-1] if index else "-"] += count
    return covers


def check_plan_covers(covers):
    out, failed = [], False
    declared = set(re.findall(r"^\s*(c_\w+)\s*:", open(PLAN_CHECKER).read(), re.M))
    for name, rule, meaning in PLAN_COVERS:
        hits = covers.get((PLAN_CHECKER, name))
        if name not in declared or not hits:
            out.append(f"MISSING {name:22} {meaning} (not found in {PLAN_CHECKER} or the database)")
            failed = True
            continue
        missed = sorted((i for i, c in hits.items() if not c), key=lambda i: (len(i), i))
        total = sum(hits.values())
        merged = rule == "each" and not any(i.isdigit() for i in hits)
        ok = total > 0 and (rule == "any" or not missed) and not merged
        failed |= not ok
        detail = f"{total} hits"
        if merged:
            detail += ", but the database merges the generate instances, so each one cannot be checked"
        if len(hits) > 1:
            detail += " at " + " ".join(f"[{i}]={c}" for i, c in
                                        sorted(hits.items(), key=lambda item: (len(item[0]), item[0])))
        out.append(f"{'PASS' if ok else 'FAIL':7} {name:22} {meaning}: {detail}")
    return out, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--report-only", action="store_true",
                        help="measure the coverage files of the last run again")
    args = parser.parse_args()
    out_dir = os.path.join(os.environ.get("BUILD", "build"), "coverage")
    os.makedirs(out_dir, exist_ok=True)

    runs = testflow.collect()
    if not runs:
        sys.exit("coverage: no test runs were found")
    if not args.report_only:
        run_all(runs, out_dir, args.jobs)
    results = run_results(runs, out_dir)
    failed = False
    report = ["run                        result  detail"]
    for run, verdict, detail, _ in results:
        report.append(f"{run:26} {verdict:6}  {detail}")
        if detail.startswith("not run") or detail == "no coverage data written":
            failed = True
    counted = [data for *_, data in results if data]
    report.append(f"{len(counted)} of {len(results)} runs passed and are counted; "
                  "failing runs are left out of the figures")
    if not counted:
        print("\n".join(report))
        print("FAIL coverage: no passing run wrote coverage data")
        return 1

    merged = f"{out_dir}/merged.dat"
    tool = subprocess.run(["verilator_coverage", "--write", merged] + counted,
                          capture_output=True, text=True, check=False)
    if tool.returncode != 0 or not os.path.isfile(merged):
        print(tool.stdout + tool.stderr)
        print("FAIL coverage: the coverage files could not be merged")
        return 1
    subprocess.run(["verilator_coverage", "--annotate", f"{out_dir}/annotated", "--annotate-min", "1",
                    merged], capture_output=True, check=False)

    points = parse_points(merged)
    exclusions, errors = read_exclusions(EXCLUSIONS)
    lines, branches, used, excluded_hit = measure(points, exclusions)
    for path, first, last, reason, number in exclusions:
        if not used[number]:
            errors.append(f"{EXCLUSIONS}:{number}: {path} {first}-{last} holds no coverage point")
        elif excluded_hit[number]:
            errors.append(f"{EXCLUSIONS}:{number}: {path} {first}-{last} is excluded as unreachable "
                          f"but was hit {excluded_hit[number]} times")

    rows, totals = file_table(lines, branches)
    table, totals = format_table(rows)
    report += ["", f"Coverage of {RTL_ROOT} ({len(exclusions)} exclusions)"] + table
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])

    covers = cover_points(points)
    plan_lines, plan_failed = check_plan_covers(covers)
    report += ["", "Cover points of the test plan"] + plan_lines
    others = sorted(key for key in covers if key[0] != PLAN_CHECKER)
    if others:
        report += ["", "Other cover points (not part of the target)"]
        for path, name in others:
            hits = covers[(path, name)]
            missed = sum(1 for c in hits.values() if not c)
            report.append(f"        {path} {name}: {sum(hits.values())} hits, "
                          f"{len(hits) - missed} of {len(hits)} instances hit")

    with open(f"{out_dir}/uncovered.txt", "w") as handle:
        handle.write("\n".join(uncovered_report(lines, branches)) + "\n")
    report += ["", f"Uncovered lines and branches: {out_dir}/uncovered.txt, "
               f"annotated sources: {out_dir}/annotated"]

    if errors:
        report += [""] + errors
        failed = True
    verdicts = []
    if line_percent < TARGET_PERCENT:
        verdicts.append(f"lines {line_percent:.1f}% below {TARGET_PERCENT:.0f}%")
    if branch_percent < TARGET_PERCENT:
        verdicts.append(f"branches {branch_percent:.1f}% below {TARGET_PERCENT:.0f}%")
    if plan_failed:
        verdicts.append("a cover point of the test plan was not hit or not found")
    if errors:
        verdicts.append("exclusion errors")
    if failed and not errors:
        verdicts.append("a test could not be built or wrote no coverage data")
    failed |= bool(verdicts)
    report.append("")
    report.append(("FAIL coverage: " + ", ".join(verdicts)) if failed else
                  f"PASS coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%")
    text = "\n".join(report)
    print(text)
    with open(f"{out_dir}/summary.txt", "w") as handle:
        handle.write(text + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
