#!/usr/bin/env python3
"""Test list, single runs and the summary of `make test`."""
import argparse
import fnmatch
import glob
import os
import re
import resource
import signal
import subprocess
import sys
import time

BUILD = os.path.join(os.environ.get("BUILD", "build"), "test")
STEPS = os.path.join(os.environ.get("BUILD", "build"), "steps")
TOP_FILES = "-f rtl/htm.f {sva} -f dv/tb/tb.f"
# Top-level tests also run in the synthesis view: macro wrappers and the macro models
SYN_FILES = "-f {build}/syn/htm_syn.f {sva} -f dv/models/models.f -f dv/tb/tb.f"
SYN_TESTS = ("smoke", "mix65", "backpressure", "sched_sinks")
WATCHDOG = "+define+HTM_TB_TOP={top} dv/common/htm_tb_watchdog.sv"
PASS_LINE = re.compile(r"\b([0-9]+) passed, 0 failed\b")
FAIL_COUNT = re.compile(r"\b[0-9]+ passed, [1-9][0-9]* failed\b")
ERROR_LINE = re.compile(r"^(ERROR:|%Error|.*Assertion failed)", re.M)
SIMULATORS = ("sim", "vl")
WATCHDOG_LINE = re.compile(r"^WATCHDOG: (.*)$", re.M)
CYCLES_LINE = re.compile(r"^watchdog: ([0-9]+) cycles", re.M)

# Cycle limits of runs whose test line gives none
MAX_CYCLES_TOP = 400000
MAX_CYCLES_UNIT = 1000000
ONE_SIMULATOR = {"+sim_only": ("sim",), "+vl_only": ("vl",)}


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
    """Test lines as (name, params, plusargs, comment). A line that runs in one simulator only
    must give its reason in the comment after it."""
    if not os.path.isfile(path):
        return [default]
    tests = []
    for index, raw in enumerate(open(path)):
        line, _, comment = raw.partition("#")
        if not line.strip():
            continue
        name, params, plusargs = parse_line(line.strip(), index)
        if any(marker in plusargs for marker in ONE_SIMULATOR) and not comment.strip():
            sys.exit(f"testflow: {path}:{index + 1}: {name} runs in one simulator, give the reason "
                     "in a comment after the line")
        tests.append((name, params, plusargs, comment.strip()))
    return tests


def max_cycles_of(scope, plusargs):
    top = scope in ("top", "syn")
    return int(plusarg(plusargs, "max_cycles", MAX_CYCLES_TOP if top else MAX_CYCLES_UNIT))


def plusarg(plusargs, name, default):
    """Value of a numeric plusarg +name=N of a test line, or the default."""
    for arg in plusargs:
        match = re.fullmatch(rf"\+{name}=([0-9]+)", arg)
        if match:
            return match.group(1)
    return default


def seed_of(plusargs):
    return plusarg(plusargs, "seed", "1")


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
    """Every run as (run name, scope, files, top, params, plusargs, comment)."""
    runs = []
    for files_f in sorted(glob.glob("dv/unit/*/files.f")):
        unit = os.path.basename(os.path.dirname(files_f))
        files, top = unit_bench(unit)
        tests = read_tests(os.path.join(os.path.dirname(files_f), "tests.txt"),
                           ("seed1", [], ["+seed=1"], ""))
        for name, params, plusargs, comment in tests:
            runs.append((f"{unit}.{name}", unit, files, top, params, plusargs, comment))
    if os.path.isfile("dv/tb/tb.f"):
        sva = " ".join(sorted(glob.glob("dv/sva/*.sv")))
        top_tests = []
        for path in sorted(glob.glob("dv/tb/tests*.txt")):
            top_tests += read_tests(path, None)
        for name, params, plusargs, comment in top_tests:
            runs.append((f"top.{name}", "top", TOP_FILES.format(sva=sva), "tb_htm_top", params,
                         plusargs, comment))
            if name in SYN_TESTS:
                plain = [arg for arg in plusargs if arg not in ONE_SIMULATOR] + ["+sim_only"]
                files = SYN_FILES.format(build=os.path.dirname(BUILD), sva=sva)
                runs.append((f"syn.{name}", "syn", files, "tb_htm_top", params, plain,
                             "synthesis view, built in the simulator only"))
    return runs


def build_key(scope, params):
    return scope + ("." + "_".join(p.replace("=", "") for p in params) if params else "")


def simulators_of(scope, params, plusargs):
    """Sweep builds, top-level and unit, run in the simulator only: each would add a Verilator
    build for one or a few short runs, and coverage is taken at the default build. A test line
    with +sim_only or +vl_only runs in that simulator only."""
    for marker, simulators in ONE_SIMULATOR.items():
        if marker in plusargs:
            return simulators
    if params:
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
    rules = set()
    one_simulator = []
    for name, scope, files, top, params, plusargs, comment in runs:
        gargs = " ".join(f"-G{p}" for p in params)
        key = build_key(scope, params)
        seed = seed_of(plusargs)
        files = f"{files} {WATCHDOG.format(top=top)}"
        limit = max_cycles_of(scope, plusargs)
        plusargs = [arg for arg in plusargs if not arg.startswith("+max_cycles=")]
        plusargs.append(f"+max_cycles={limit}")
        plus = " ".join(plusargs)
        model = f"{BUILD}/vl/{key}/V{top}"
        simulators = simulators_of(scope, params, plusargs)
        all_runs += [f"{name}.{simulator}" for simulator in simulators]
        if len(simulators) == 1:
            reason = comment or "sweep build, simulator only"
            one_simulator.append(f"{name}.{simulators[0]}\t{reason}")
        # Rules are written for a marked line in the other simulator too, for make test-one and
        # the mutant flow, but CI builds and runs only what the line asks for
        runnable = ("sim",) if (scope == "top" and params) or scope == "syn" else SIMULATORS
        if "vl" in runnable and key not in rules:
            rules.add(key)
            if "vl" in simulators:
                models[key] = (model, scope == "top", not params)
            optimize = f"$(if $(filter {scope},$(VL_OPTIMIZED)),$(VL_CXX_OPT_RUN))"
            lines += [f"{model}: $(TEST_SOURCES)",
                      f"\t@mkdir -p {BUILD}/vl/{key}",
                      f"\t+@$(TESTFLOW) build --dir {BUILD}/vl/{key} --timeout $(BUILD_TIMEOUT) -- "
                      f"'$(call vl_build,{files},{top},{gargs},{BUILD}/vl/{key},{optimize})'",
                      ""]
        for simulator in runnable:
            run = f"{name}.{simulator}"
            status = f"{BUILD}/run/{run}.status"
            if simulator in simulators:
                all_status.append((scope != "top", simulator != "vl", status))
            if simulator == "sim":
                command = f"$(call sim_run,{files},{top},{seed},{gargs},{plus},{BUILD}/cache/{key})"
                deps = os.path.dirname(BUILD) + "/syn/htm_syn.f" if scope == "syn" else ""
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
    with open(f"{BUILD}/one_simulator.txt", "w") as handle:
        handle.write("\n".join(one_simulator) + "\n")


def judge(returncode, log):
    if returncode == 124:
        return "FAIL", "timed out"
    watchdog = WATCHDOG_LINE.search(log)
    if watchdog:
        return "FAIL", f"watchdog: {watchdog.group(1)}"
    if returncode != 0:
        return "FAIL", f"exit {returncode}"
    if ERROR_LINE.search(log):
        return "FAIL", "error reported"
    if FAIL_COUNT.search(log):
        return "FAIL", "failed checks"
    passed = PASS_LINE.findall(log)
    if not passed or int(passed[-1]) == 0:
        return "FAIL", "no pass line"
    cycles = CYCLES_LINE.findall(log)
    if not cycles:
        return "FAIL", "the cycle watchdog did not report"
    return "PASS", f"{passed[-1]} passed, {cycles[-1]} cycles"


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


# CPU TIME
def children_cpu():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def record(step, name, start, cpu):
    """Wall-clock span and CPU seconds of one job of a CI step, for the step table."""
    folder = os.path.join(STEPS, step)
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, name.replace("/", "_")), "w") as handle:
        handle.write(f"{start:.1f}\t{time.time():.1f}\t{cpu:.1f}\n")


def job_times(step):
    """Start, end and CPU seconds of every recorded job of a step, by job name."""
    folder = os.path.join(STEPS, step)
    times = {}
    if os.path.isdir(folder):
        for name in os.listdir(folder):
            span = open(os.path.join(folder, name)).read().split()
            if len(span) == 3:
                times[name] = [float(value) for value in span]
    return times


def timed(args):
    """Run a command as one job of a step and record its time; exits with its status."""
    start = time.time()
    returncode = subprocess.call(args.command)
    record(args.step, args.name, start, children_cpu())
    return returncode


def steps(_args):
    """Table of the CI steps: jobs, wall-clock span and CPU seconds of each."""
    rows = []
    found = os.listdir(STEPS) if os.path.isdir(STEPS) else []
    for step in STEP_ORDER + sorted(set(found) - set(STEP_ORDER)):
        spans = list(job_times(step).values())
        if not spans:
            continue
        wall = max(span[1] for span in spans) - min(span[0] for span in spans)
        rows.append((step, len(spans), wall, sum(span[2] for span in spans)))
    lines = [f"{'step':16}  {'jobs':>5}  {'wall s':>8}  {'CPU s':>8}", "-" * 44]
    lines += [f"{step:16}  {jobs:5}  {wall:8.0f}  {cpu:8.0f}" for step, jobs, wall, cpu in rows]
    lines += ["-" * 44, f"{'total':16}  {sum(r[1] for r in rows):5}  {'':8}  {sum(r[3] for r in rows):8.0f}"]
    text = "\n".join(lines)
    print(text)
    os.makedirs(STEPS, exist_ok=True)
    with open(os.path.join(STEPS, "table.txt"), "w") as handle:
        handle.write(text + "\n")
    return 0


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
    record("runs-" + args.name.rsplit(".", 1)[-1], args.name, start, children_cpu())
    with open(log_path, "a") as log:
        log.write(f"# exit {returncode}\n")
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
    record("models", os.path.basename(args.dir), start, children_cpu())
    result = "built" if returncode == 0 else ("timed out" if returncode == 124 else f"exit {returncode}")
    with open(f"{args.dir}/build.time", "w") as handle:
        handle.write(f"{result}\t{elapsed:.1f}\n")
    print(f"{'BUILD' if returncode == 0 else 'FAIL'} {args.dir} ({result}, {elapsed:.0f} s)")
    return 0 if returncode == 0 else 1


KNOWN_ISSUES = "doc/known_issues.rst"
STEP_ORDER = ["lint", "formal", "models", "runs-sim", "runs-vl", "lint-report", "test-report",
              "coverage", "elab", "formal-report", "mutants"]
KNOWN_ENTRY = re.compile(r"^\*\s+``([^`\s]+)``(?:\s+fails on\s+``(.+?)``\.?)?\s*(.*)$")
KNOWN_RUN = re.compile(r"[\w.*?-]+\.(?:sim|vl|\*)")

# LOG LINES OF A FAILURE
EXIT_LINE = re.compile(r"^# exit (-?[0-9]+)$", re.M)
FAILING_LINE = re.compile(r"^(?:ERROR|FATAL|FAIL)\b|^(?:\[[0-9]+\] )?%(?:Error|Fatal)|"
                          r"Assertion failed")
COUNT_LINE = re.compile(r"\b([0-9]+) passed, ([0-9]+) failed\b")
SCENARIO_COUNT = re.compile(r"^FAIL (\w+): ([0-9]+) errors$")
SCENARIO_LINE = re.compile(r"^FAIL \[(\w+)\]")
# Closing lines that repeat the count of failed checks, the drain bench's, which has none, and
# Verilator's stop after a $fatal
CLOSING_LINE = re.compile(r"\b([0-9]+) checks failed$|\bdrain unit test failed$|: Verilog \$stop$")


def known_entries():
    """Known-issues bullets that start with a name in literals, as (name, pattern, reason). The
    pattern follows as "fails on ``pattern``" and is None where the bullet gives none."""
    bullets = []
    if os.path.isfile(KNOWN_ISSUES):
        inside = False
        for raw in open(KNOWN_ISSUES):
            if raw.startswith("* "):
                bullets.append(raw.strip())
                inside = True
            elif inside and raw.startswith("  ") and raw.strip():
                bullets[-1] += " " + raw.strip()
            else:
                inside = False
    entries = []
    for bullet in bullets:
        match = KNOWN_ENTRY.match(bullet)
        if match:
            entries.append(match.groups())
    return entries


def known_runs():
    return [entry for entry in known_entries() if KNOWN_RUN.fullmatch(entry[0])]


def excuse(name, entries):
    """(True, detail) when a listed run ended and every failing line of its log matches one of
    its entries, at least one line does, and the counts of failed checks equal what matched;
    else (False, what was not excused)."""
    patterns = []
    for run, pattern, _ in entries:
        if pattern is None:
            return False, f"the entry of {run} names no message"
        try:
            patterns.append(re.compile(pattern))
        except re.error as err:
            return False, f"the pattern of {run} does not compile: {err}"
    path = f"{BUILD}/{name}.log"
    text = open(path, errors="replace").read() if os.path.isfile(path) else ""
    exits = EXIT_LINE.findall(text)
    watchdog = WATCHDOG_LINE.search(text)
    counts = COUNT_LINE.findall(text)
    if not exits:
        return False, "no exit status in the log"
    if exits[-1] == "124":
        return False, "timed out"
    if watchdog:
        return False, f"watchdog: {watchdog.group(1)}"
    if exits[-1] not in ("0", "1"):
        return False, f"exit {exits[-1]}"
    if not counts:
        return False, "no pass line"

    matched = [0] * len(patterns)
    scenarios, scenario_counts, closing = {}, {}, []
    for line in text.splitlines():
        if not FAILING_LINE.search(line):
            continue
        count = SCENARIO_COUNT.match(line)
        if count:
            scenario_counts[count.group(1)] = int(count.group(2))
            continue
        close = CLOSING_LINE.search(line)
        if close:
            closing += [int(close.group(1))] if close.group(1) else []
            continue
        index = next((i for i, pattern in enumerate(patterns) if pattern.search(line)), None)
        if index is None:
            return False, f"not excused: {line.strip()}"
        matched[index] += 1
        scenario = SCENARIO_LINE.match(line)
        if scenario:
            scenarios[scenario.group(1)] = scenarios.get(scenario.group(1), 0) + 1
    if not sum(matched):
        return False, "no failing line matches its entry"

    # A bench that stops printing failures after a limit has failures nobody has read
    for scenario, errors in scenario_counts.items():
        if scenarios.get(scenario, 0) != errors:
            return False, f"{scenario}: {errors} errors, {scenarios.get(scenario, 0)} excused"
    failed = int(counts[-1][1])
    expected = len(scenario_counts) if scenario_counts else sum(matched)
    if failed != expected:
        return False, f"{failed} failed, {expected} excused"
    for count in closing:
        if count != failed:
            return False, f"{failed} failed, the closing line says {count}"
    unseen = [entries[i][1] for i, hits in enumerate(matched) if not hits]
    detail = f"{sum(matched)} failing line{'s' if sum(matched) > 1 else ''} as listed"
    return True, detail + "".join(f"; no line matches {pattern}" for pattern in unseen)


def summary(_args):
    runs = open(f"{BUILD}/runs.txt").read().split() if os.path.isfile(f"{BUILD}/runs.txt") else []
    known = known_runs()
    cpu = {**job_times("runs-sim"), **job_times("runs-vl")}
    rows = []
    failed = 0
    for name in runs:
        status = f"{BUILD}/run/{name}.status"
        if os.path.isfile(status):
            verdict, elapsed, detail = open(status).read().rstrip("\n").split("\t")
            if name in cpu:
                elapsed = f"{elapsed} {cpu[name][2]:.1f}"
        else:
            verdict, elapsed, detail = "FAIL", "-", "not run (build failed)"
        entries = [entry for entry in known if fnmatch.fnmatchcase(name, entry[0])]
        if entries and verdict == "PASS":
            verdict, detail = "KNOWN FAIL PASSED", "passes now, take it off the list"
        elif entries:
            excused, why = excuse(name, entries)
            if excused:
                verdict, detail = "KNOWN FAIL", why
            else:
                failed += 1
                detail = f"{detail}; listed, but {why}"
        elif verdict != "PASS":
            failed += 1
        rows.append((name, verdict, elapsed, detail))
    width = max([len(r[0]) for r in rows] + [4])
    lines = [f"{'run':{width}}  {'result':17}  {'wall, CPU s':>13}  detail", "-" * (width + 46)]
    lines += [f"{n:{width}}  {v:17}  {e:>13}  {d}" for n, v, e, d in rows]
    counts = {v: sum(1 for r in rows if r[1] == v) for v in
              ("PASS", "FAIL", "KNOWN FAIL", "KNOWN FAIL PASSED")}
    lines.append(f"{len(rows)} runs: {counts['PASS']} passed, {counts['FAIL']} failed, "
                 f"{counts['KNOWN FAIL']} known failing, "
                 f"{counts['KNOWN FAIL PASSED']} known failing that passed")
    builds = []
    models = job_times("models")
    for path in sorted(glob.glob(f"{BUILD}/vl/*/build.time")):
        key = os.path.basename(os.path.dirname(path))
        result, seconds = open(path).read().rstrip("\n").split("\t")
        if key in models:
            seconds = f"{seconds} {models[key][2]:.1f}"
        builds.append(f"{key:{width}}  {result:17}  {seconds:>13}")
    if builds:
        lines += ["", f"{'Verilator model':{width}}  {'build':17}  {'wall, CPU s':>13}"] + builds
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
    sub.add_parser("steps")
    job = sub.add_parser("timed")
    job.add_argument("--step", required=True)
    job.add_argument("--name", required=True)
    job.add_argument("command", nargs=argparse.REMAINDER)
    bench = sub.add_parser("unit-bench")
    bench.add_argument("unit")
    args = parser.parse_args()
    if getattr(args, "command", None) and args.command[0] == "--":
        args.command = args.command[1:]
    if args.action == "unit-bench":
        files, top = unit_bench(args.unit)
        print(f"{files} --top {top}")
        return
    if args.action == "steps":
        sys.exit(steps(args))
    if args.action == "timed":
        sys.exit(timed(args))
    os.makedirs(BUILD, exist_ok=True)
    if args.action == "rules":
        write_makefile(args.output)
    elif args.action in ("run", "build"):
        if args.action == "run":
            run(args)
        else:
            sys.exit(build(args))
    else:
        sys.exit(summary(args))


if __name__ == "__main__":
    main()
