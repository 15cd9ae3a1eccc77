#!/usr/bin/env python3
"""Test list, single runs and the summary of `make test`."""
import argparse
import fnmatch
import glob
import os
import re
import signal
import subprocess
import sys
import time

BUILD = os.path.join(os.environ.get("BUILD", "build"), "test")
TOP_FILES = "-f rtl/htm.f {sva} -f dv/tb/tb.f"
PASS_LINE = re.compile(r"\b([0-9]+) passed, 0 failed\b")
FAIL_COUNT = re.compile(r"\b[0-9]+ passed, [1-9][0-9]* failed\b")
ERROR_LINE = re.compile(r"^(ERROR:|%Error|.*Assertion failed)", re.M)
SIMULATORS = ("sim", "vl")


def parse_line(line, index):
    """Split a test line into name, parameter overrides and plusargs."""
    words = line.split()
    if words[0].startswith("+"):
        return f"t{index}", [], words
    name, rest = words[0], words[1:]
    params = []
    if rest and (rest[0] == "-" or re.fullmatch(r"\w+=[^,\s]+(,\w+=[^,\s]+)*", rest[0])):
        if rest[0] != "-":
            params = rest[0].split(",")
        rest = rest[1:]
    return name, params, rest


def read_tests(path, default):
    if not os.path.isfile(path):
        return [default]
    tests = []
    for index, raw in enumerate(open(path)):
        line = raw.split("#")[0].strip()
        if line:
            tests.append(parse_line(line, index))
    return tests


def seed_of(plusargs):
    for arg in plusargs:
        match = re.fullmatch(r"\+seed=([0-9]+)", arg)
        if match:
            return match.group(1)
    return "1"


def unit_bench(unit):
    """Files and top of a unit testbench: files.f, plus tb_htm_<unit>.sv if the list lacks it.

    The top is tb_htm_<unit>, or tb where the bench file declares that name instead.
    """
    folder = f"dv/unit/{unit}"
    bench = f"{folder}/tb_htm_{unit}.sv"
    files = f"-f {folder}/files.f"
    listed = open(f"{folder}/files.f").read().split()
    if os.path.isfile(bench) and bench not in listed:
        files += f" {bench}"
    top = f"tb_htm_{unit}"
    if os.path.isfile(bench) and not re.search(rf"^\s*module\s+{top}\b", open(bench).read(), re.M):
        if re.search(r"^\s*module\s+tb\b", open(bench).read(), re.M):
            top = "tb"
    return files, top


def collect():
    """Every run as (run name, scope, files, top, params, plusargs)."""
    runs = []
    for files_f in sorted(glob.glob("dv/unit/*/files.f")):
        unit = os.path.basename(os.path.dirname(files_f))
        files, top = unit_bench(unit)
        tests = read_tests(os.path.join(os.path.dirname(files_f), "tests.txt"),
                           ("seed1", [], ["+seed=1"]))
        for name, params, plusargs in tests:
            runs.append((f"{unit}.{name}", unit, files, top, params, plusargs))
    if os.path.isfile("dv/tb/tb.f"):
        sva = " ".join(sorted(glob.glob("dv/sva/*.sv")))
        top_tests = []
        for path in sorted(glob.glob("dv/tb/tests*.txt")):
            top_tests += read_tests(path, None)
        for name, params, plusargs in top_tests:
            runs.append((f"top.{name}", "top", TOP_FILES.format(sva=sva), "tb_htm_top", params, plusargs))
    return runs


def build_key(scope, params):
    return scope + ("." + "_".join(p.replace("=", "") for p in params) if params else "")


def simulators_of(scope, params, plusargs):
    """Top-level sweep builds run in the simulator only: each would add a long Verilator build
    for two or three short runs, and coverage is taken at the default build. A test line with
    +sim_only runs in the simulator only."""
    if (scope == "top" and params) or "+sim_only" in plusargs:
        return ("sim",)
    return SIMULATORS


def coverage_file(run):
    """Coverage data of one Verilator run, next to its status."""
    return f"{BUILD}/run/{run}.dat"


def write_makefile(out):
    """Rules for every run in both simulators, for the main Makefile to include."""
    runs = collect()
    names = [run[0] for run in runs]
    if len(set(names)) != len(names):
        sys.exit("testflow: two tests have the same name")
    lines = []
    all_status = []
    all_runs = []
    models = {}
    for name, scope, files, top, params, plusargs in runs:
        gargs = " ".join(f"-G{p}" for p in params)
        key = build_key(scope, params)
        seed = seed_of(plusargs)
        plus = " ".join(plusargs)
        model = f"{BUILD}/vl/{key}/V{top}"
        simulators = simulators_of(scope, params, plusargs)
        all_runs += [f"{name}.{simulator}" for simulator in simulators]
        if "vl" in simulators and key not in models:
            models[key] = (model, scope == "top", not params)
            optimize = "$(VL_CXX_OPT_TOP)" if scope == "top" else ""
            lines += [f"{model}: $(TEST_SOURCES)",
                      f"\t@mkdir -p {BUILD}/vl/{key}",
                      f"\t+@$(TESTFLOW) build --dir {BUILD}/vl/{key} --timeout $(BUILD_TIMEOUT) -- "
                      f"'$(call vl_build,{files},{top},{gargs},{BUILD}/vl/{key},{optimize})'",
                      ""]
        for simulator in simulators:
            run = f"{name}.{simulator}"
            status = f"{BUILD}/run/{run}.status"
            all_status.append((scope != "top", simulator != "vl", status))
            if simulator == "sim":
                command = f"$(call sim_run,{files},{top},{seed},{gargs},{plus},{BUILD}/cache/{key})"
                deps = ""
                clean = ""
            else:
                data = coverage_file(run)
                command = f"$(call vl_run,{model},{seed},{plus} +verilator+coverage+file+{data})"
                deps = model
                clean = f"\t@rm -f {data}\n"
            lines += [f"{status}: {deps}",
                      f"{clean}\t@$(TESTFLOW) run --name {run} --timeout $(TEST_TIMEOUT) -- {command}",
                      ""]

    # The top-level models take longest to build and the top-level runs in Verilator longest to
    # run, so the pool starts them first
    order = sorted(models.values(), key=lambda m: (not m[1], not m[2]))
    head = [".PHONY: test-models test-runs",
            "test-models: " + " ".join(m[0] for m in order),
            "test-runs: " + " ".join(status[2] for status in sorted(all_status)), ""]
    with open(out, "w") as handle:
        handle.write("\n".join(head + lines) + "\n")
    with open(f"{BUILD}/runs.txt", "w") as handle:
        handle.write("\n".join(all_runs) + "\n")


def judge(returncode, log):
    if returncode == 124:
        return "FAIL", "timed out"
    if returncode != 0:
        return "FAIL", f"exit {returncode}"
    if ERROR_LINE.search(log):
        return "FAIL", "error reported"
    if FAIL_COUNT.search(log):
        return "FAIL", "failed checks"
    passed = PASS_LINE.findall(log)
    if not passed or int(passed[-1]) == 0:
        return "FAIL", "no pass line"
    return "PASS", f"{passed[-1]} passed"


def execute(command, log, timeout):
    """Run a shell command in its own process group; on the wall-clock limit the whole group
    is killed and the return code is 124, as with timeout(1)."""
    # The descriptors stay open so that a sub-make can reach the job server of the pool
    process = subprocess.Popen(command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                               start_new_session=True, close_fds=False)

    # An interrupt of make no longer reaches the group, so it is passed on
    def stop(signum, _frame):
        os.killpg(process.pid, signal.SIGKILL)
        sys.exit(128 + signum)

    for signum in (signal.SIGINT, signal.SIGTERM, signal.SIGHUP):
        signal.signal(signum, stop)
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return 124


def run(args):
    os.makedirs(f"{BUILD}/run", exist_ok=True)
    log_path = f"{BUILD}/{args.name}.log"
    command = " ".join(args.command)
    start = time.time()
    with open(log_path, "w") as log:
        log.write(f"# {command}\n")
        log.flush()
        returncode = execute(command, log, args.timeout)
    elapsed = time.time() - start
    text = open(log_path, errors="replace").read()
    verdict, detail = judge(returncode, text)
    with open(f"{BUILD}/run/{args.name}.status", "w") as handle:
        handle.write(f"{verdict}\t{elapsed:.1f}\t{detail}\n")
    print(f"{verdict:4} {args.name} ({detail}, {elapsed:.0f} s)")


def build(args):
    """One Verilator model: build.log and build.time in its folder, exit 1 on failure."""
    command = " ".join(args.command)
    start = time.time()
    with open(f"{args.dir}/build.log", "w") as log:
        log.write(f"# {command}\n")
        log.flush()
        returncode = execute(command, log, args.timeout)
    elapsed = time.time() - start
    result = "built" if returncode == 0 else ("timed out" if returncode == 124 else f"exit {returncode}")
    with open(f"{args.dir}/build.time", "w") as handle:
        handle.write(f"{result}\t{elapsed:.1f}\n")
    print(f"{'BUILD' if returncode == 0 else 'FAIL'} {args.dir} ({result}, {elapsed:.0f} s)")
    return 0 if returncode == 0 else 1


KNOWN_ISSUES = "doc/known_issues.rst"
KNOWN_RUN = re.compile(r"^\*\s+``([\w.*?-]+\.(?:sim|vl|\*))``\s*(.*)")


def known_failing():
    """Runs listed in the known-issues list: bullets that start with a run name in literals."""
    known = {}
    if os.path.isfile(KNOWN_ISSUES):
        for raw in open(KNOWN_ISSUES):
            match = KNOWN_RUN.match(raw.strip())
            if match:
                known[match.group(1)] = match.group(2).strip() or "listed in the known issues"
    return known


def summary(_args):
    runs = open(f"{BUILD}/runs.txt").read().split() if os.path.isfile(f"{BUILD}/runs.txt") else []
    known = known_failing()
    rows = []
    failed = 0
    for name in runs:
        status = f"{BUILD}/run/{name}.status"
        if os.path.isfile(status):
            verdict, elapsed, detail = open(status).read().rstrip("\n").split("\t")
        else:
            verdict, elapsed, detail = "FAIL", "-", "not run (build failed)"
        reason = next((r for p, r in known.items()
                       if fnmatch.fnmatchcase(name, p) or fnmatch.fnmatchcase(name, p + ".*")), None)
        if reason is not None:
            if verdict == "PASS":
                verdict, detail = "KNOWN FAIL PASSED", "passes now, take it off the list"
            else:
                verdict, detail = "KNOWN FAIL", f"{detail}; {reason}"
        elif verdict != "PASS":
            failed += 1
        rows.append((name, verdict, elapsed, detail))
    width = max([len(r[0]) for r in rows] + [4])
    lines = [f"{'run':{width}}  {'result':17}  {'time s':>7}  detail", "-" * (width + 40)]
    lines += [f"{n:{width}}  {v:17}  {e:>7}  {d}" for n, v, e, d in rows]
    counts = {v: sum(1 for r in rows if r[1] == v) for v in
              ("PASS", "FAIL", "KNOWN FAIL", "KNOWN FAIL PASSED")}
    lines.append(f"{len(rows)} runs: {counts['PASS']} passed, {counts['FAIL']} failed, "
                 f"{counts['KNOWN FAIL']} known failing, "
                 f"{counts['KNOWN FAIL PASSED']} known failing that passed")
    builds = []
    for path in sorted(glob.glob(f"{BUILD}/vl/*/build.time")):
        result, seconds = open(path).read().rstrip("\n").split("\t")
        builds.append(f"{os.path.basename(os.path.dirname(path)):{width}}  {result:17}  {seconds:>7}")
    if builds:
        lines += ["", f"{'Verilator model':{width}}  {'build':17}  {'time s':>7}"] + builds
    text = "\n".join(lines)
    print(text)
    with open(f"{BUILD}/summary.txt", "w") as handle:
        handle.write(text + "\n")
    if not rows:
        print("no test runs were found")
        return 1
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="action", required=True)
    rules = sub.add_parser("rules")
    rules.add_argument("output")
    one = sub.add_parser("run")
    one.add_argument("--name", required=True)
    one.add_argument("--timeout", type=int, default=900)
    one.add_argument("command", nargs=argparse.REMAINDER)
    model = sub.add_parser("build")
    model.add_argument("--dir", required=True)
    model.add_argument("--timeout", type=int, default=1800)
    model.add_argument("command", nargs=argparse.REMAINDER)
    sub.add_parser("summary")
    bench = sub.add_parser("unit-bench")
    bench.add_argument("unit")
    args = parser.parse_args()
    if args.action == "unit-bench":
        files, top = unit_bench(args.unit)
        print(f"{files} --top {top}")
        return
    os.makedirs(BUILD, exist_ok=True)
    if args.action == "rules":
        write_makefile(args.output)
    elif args.action in ("run", "build"):
        if args.command and args.command[0] == "--":
            args.command = args.command[1:]
        if args.action == "run":
            run(args)
        else:
            sys.exit(build(args))
    else:
        sys.exit(summary(args))


if __name__ == "__main__":
    main()
