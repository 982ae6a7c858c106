#!/usr/bin/env python3
"""Run the top-level tests, the model's unit tests and, on request, the unit testbenches."""

import argparse
import ast
import concurrent.futures
import os
import re
import select
import shutil
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
import zlib
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DV = ROOT / "dv"
TESTS = DV / "tests"
REDUCED = dict(NUM_SLICES=4, SETS=256, TRACKERS=48)
DESIGN_LIST = ROOT / "rtl" / "smn_llc.f"
MACRO_LIST = ROOT / "rtl" / "common" / "macros" / "macros.f"
HARNESS_LIST = DV / "harness" / "harness.f"
# Property checkers of the formal proofs, bound into the RTL they check
CHECK_LIST = ROOT / "formal" / "checks.f"
# Plusarg prefix that turns off one environment rule of the property checkers
RULE_OFF = "smn_off_"
TOPLEVEL = "smn_tb_top"
DESIGN_TOP = "smn_llc_top"
# Tests that CI also runs from X in the simulator, each with its reason
X_START_LIST = DV / "x_start.txt"
# CPU seconds of each test on the coverage model, which only order the jobs
TIMES = DV / "test_times.txt"
# Suffix of a test's run from a random two-state start
RANDOM_START = "@random"
STARTS = {"x": [""], "random": [RANDOM_START], "both": ["", RANDOM_START]}
GROUPS = {
    "model": ["model"],
    "random": ["test_random"],
    "perf": ["test_performance", "test_mixes"],
    "full": ["test_full_size"],
    "none": [],
}
# Every other test module is directed, so a new module runs without an edit here
GROUPS["directed"] = sorted(path.stem for path in TESTS.glob("test_*.py")
                            if not any(path.stem in GROUPS[group]
                                       for group in ("random", "perf", "full")))
GROUPS["all"] = [name for group in ("model", "directed", "random", "perf", "full")
                 for name in GROUPS[group]]
GROUPS["top"] = [name for group in ("directed", "random", "perf", "full")
                 for name in GROUPS[group]]


def x_start_list():
    """Tests of x_start.txt; a line without a reason, a full-size test or a module
    without a line is refused. A line that names a module alone leaves it out."""
    names, left_out = [], []
    for number, raw in enumerate(X_START_LIST.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        if not reason.strip():
            raise SystemExit(f"{X_START_LIST.name} line {number} gives no reason")
        if name.partition(".")[0] in GROUPS["full"]:
            raise SystemExit(f"{X_START_LIST.name} line {number}: full-size tests run apart")
        if "." not in name:
            if name not in GROUPS["top"]:
                raise SystemExit(f"{X_START_LIST.name} line {number}: no module {name}")
            left_out.append(name)
            continue
        names.append(name)
    # every module needs a test here, or a line that leaves it out with its reason
    listed = {name.partition(".")[0] for name in names} | set(left_out)
    missing = [module for module in GROUPS["top"] if module not in listed
               and module not in GROUPS["full"]]
    if missing:
        raise SystemExit(f"{X_START_LIST.name} has no test of {', '.join(missing)}")
    return names


def usable_cores():
    """Cores this process may run on, which taskset limits and os.cpu_count() ignores."""
    try:
        return len(os.sched_getaffinity(0))
    except (AttributeError, OSError):
        return os.cpu_count() or 2


class JobSlots:
    """Job slots shared with make's jobserver, so that runners started side by side
    by make -jN run N jobs in all.

    The process holds one slot of its own, the one make gave its recipe, and each
    job beyond it takes a token from the jobserver and returns it when done.
    Without a jobserver, the runner's own -j is the only limit.
    """

    def __init__(self):
        self.lock = threading.Lock()
        self.own_free = True
        self.reader = self.writer = None
        flags = os.environ.get("MAKEFLAGS", "")
        match = re.search(r"--jobserver-auth=(\S+)", flags)
        if not match:
            return
        auth = match.group(1)
        try:
            if auth.startswith("fifo:"):
                self.reader = os.open(auth[len("fifo:"):], os.O_RDWR | os.O_NONBLOCK)
                self.writer = self.reader
            else:
                reader, writer = (int(text) for text in auth.split(","))
                os.fstat(reader)
                os.fstat(writer)
                self.reader, self.writer = reader, writer
        except (OSError, ValueError):
            # make did not pass the pipe to this recipe, so the runner's own -j rules
            self.reader = self.writer = None

    def acquire(self):
        while True:
            with self.lock:
                if self.own_free:
                    self.own_free = False
                    return None
            if self.reader is None:
                return None
            ready, _, _ = select.select([self.reader], [], [], 0.5)
            if not ready:
                continue
            try:
                token = os.read(self.reader, 1)
            except (BlockingIOError, InterruptedError):
                continue
            if token:
                return token

    def release(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
        else:
            os.write(self.writer, token)

    def run(self, function, *args):
        token = self.acquire()
        try:
            return function(*args)
        finally:
            self.release(token)


SLOTS = JobSlots()
# Each full-size run takes about 4 GB, so two never run at once
FULL_SIZE = threading.Semaphore(1)


def discover(module):
    source = (TESTS / f"{module}.py").read_text()
    names = re.findall(r"@cocotb\.test\([^)]*\)\s*\nasync def (\w+)", source)
    parameters = dict(REDUCED)
    match = re.search(r"^TOPLEVEL_PARAMETERS\s*=\s*dict\(([^)]*)\)", source, re.M)
    if match:
        for key, value in re.findall(r"(\w+)\s*=\s*(\d+)", match.group(1)):
            parameters[key] = int(value)
    timeout = re.search(r"^RUN_TIMEOUT\s*=\s*(\d+)", source, re.M)
    return names, parameters, int(timeout.group(1)) if timeout else None


def rules_off(module, test):
    """Environment rules that the test breaks on purpose, from its module's RULES_OFF.

    A rule must be read by a checker of formal/checks.f, so a misspelt name fails the run
    instead of leaving the rule on.
    """
    tree = ast.parse((TESTS / f"{module}.py").read_text())
    declared = {}
    for node in tree.body:
        if (isinstance(node, ast.Assign) and len(node.targets) == 1
                and getattr(node.targets[0], "id", None) == "RULES_OFF"):
            declared = ast.literal_eval(node.value)
    tests = discover(module)[0]
    for name in declared:
        if name not in tests:
            raise ValueError(f"{module}.RULES_OFF names {name}, which is not a test")
    rules = list(declared.get(test, ()))
    if rules:
        checkers = "".join(Path(line).read_text() for line in expand_list(CHECK_LIST, [], set())
                           if line.endswith(".sv"))
        for rule in rules:
            if f'"{RULE_OFF}{rule}"' not in checkers:
                raise ValueError(f"{module}.RULES_OFF: no checker reads the rule {rule}")
    return rules


def expand_list(path, out, seen):
    path = Path(path).resolve()
    if path in seen:
        return
    seen.add(path)
    base = ROOT
    for raw in path.read_text().splitlines():
        line = raw.split("//")[0].split("#")[0].strip()
        if not line:
            continue
        if line.startswith("-f ") or line.startswith("-F "):
            target = line[3:].strip()
            expand_list(target if os.path.isabs(target) else base / target, out, seen)
        elif line.startswith("+incdir+"):
            out.append("+incdir+" + str((base / line[len("+incdir+"):]).resolve()))
        elif line.startswith(("-", "+")):
            out.append(line)
        else:
            out.append(str(line if os.path.isabs(line) else (base / line).resolve()))
    return out


def file_list(build):
    design = Path(os.environ.get("SMN_DESIGN_F", DESIGN_LIST))
    if not design.exists():
        raise FileNotFoundError(f"design file list {design} is missing")
    lines = []
    seen = set()
    expand_list(design, lines, seen)
    if "SMN_DESIGN_F" not in os.environ and MACRO_LIST.exists():
        expand_list(MACRO_LIST, lines, seen)
    if "SMN_DESIGN_F" not in os.environ:
        expand_list(CHECK_LIST, lines, seen)
    expand_list(HARNESS_LIST, lines, seen)
    target = build / "files.f"
    target.write_text("\n".join(lines) + "\n")
    return target


def known_issues():
    issues = {}
    path = DV / "known_issues.txt"
    if path.exists():
        for raw in path.read_text().splitlines():
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            issues[name] = reason.strip()
    return issues


def assertion_summary(log):
    """Distinct simulator errors of a log, each with its count."""
    counts = {}
    for line in log.read_text(errors="replace").splitlines():
        if line.startswith("ERROR"):
            key = line.split(":", 1)[1].strip()
            counts[key] = counts.get(key, 0) + 1
    if not counts:
        return ""
    return ": " + "; ".join(f"{key} (x{count})" for key, count in sorted(counts.items()))


def run_timed(command, cwd, env, log, timeout):
    """Exit code of the command, or None when it ran past the timeout, and its CPU seconds.

    We reap the child with wait4 rather than through subprocess, because its resource
    usage is the only CPU figure that does not depend on what else the machine runs.
    """
    process = subprocess.Popen(command, cwd=cwd, env=env, stdout=log, stderr=subprocess.STDOUT,
                               start_new_session=True)
    deadline = time.monotonic() + timeout if timeout else None
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if deadline is not None and time.monotonic() > deadline:
            process.kill()
            _, status, usage = os.wait4(process.pid, 0)
            process.returncode = os.waitstatus_to_exitcode(status)
            return None, usage.ru_utime + usage.ru_stime
        time.sleep(0.2)


def run_cocotb(module, test, parameters, build_root, timeout, variant=""):
    build = build_root / f"{module}.{test}{variant}"
    shutil.rmtree(build, ignore_errors=True)
    build.mkdir(parents=True)
    try:
        files = file_list(build)
        rules = rules_off(module, test)
    except (FileNotFoundError, ValueError, SyntaxError) as error:
        return "fail", str(error), 0.0
    env = dict(os.environ)
    env["PYTHONPATH"] = os.pathsep.join([str(DV), str(TESTS), env.get("PYTHONPATH", "")])
    env["COCOTB_TEST_FILTER"] = rf"(^|\.){test}$"
    env["COCOTB_RESULTS_FILE"] = str(build / "results.xml")
    seed = zlib.crc32(f"{module}.{test}".encode()) & 0x7FFFFFFF
    env.setdefault("COCOTB_RANDOM_SEED", str(seed))
    env["SMN_SEED"] = env.get("SMN_SEED", str(seed))
    # seed of the coverage model's random start
    env.setdefault("SMN_RANDOM_INIT_SEED", str(seed))
    if variant == RANDOM_START:
        env["SMN_RANDOM_START_SEED"] = str(seed)
        env["SMN_RANDOM_START_MODULE"] = DESIGN_TOP
    for key, value in parameters.items():
        env[f"SMN_{key}"] = str(value)
    simulator = os.environ.get("SMN_COCOTB_SIM", str(ROOT / "tools" / "cocotb_sim.sh"))
    command = [simulator, TOPLEVEL, module, "-f", str(files)]
    command += [f"-G{key}={value}" for key, value in parameters.items()]
    command += [f"+{RULE_OFF}{rule}" for rule in rules]
    start = time.monotonic()
    with open(build / "log.txt", "w") as log:
        try:
            returncode, cpu = run_timed(command, build, env, log, timeout)
        except OSError as error:
            return "fail", f"could not start the simulator: {error}", 0.0
    elapsed = time.monotonic() - start
    (build / "cpu.txt").write_text(f"{cpu:.1f}\n")
    if returncode is None:
        return "fail", f"timed out after {timeout} s", elapsed
    (build / "elapsed.txt").write_text(f"{elapsed:.1f}\n")
    results = build / "results.xml"
    if not results.exists():
        return "fail", f"no results file (exit {returncode}, see {build / 'log.txt'})", elapsed
    try:
        cases = ElementTree.parse(results).getroot().iter("testcase")
        outcome = None
        for case in cases:
            if case.get("name") != test:
                continue
            failure = case.find("failure")
            error = case.find("error")
            skipped = case.find("skipped")
            if failure is not None or error is not None:
                node = failure if failure is not None else error
                outcome = ("fail", (node.get("message") or "failed").splitlines()[0][:200])
            elif skipped is not None:
                outcome = ("fail", "skipped")
            else:
                outcome = ("pass", "")
    except ElementTree.ParseError as error:
        return "fail", f"unreadable results file: {error}", elapsed
    if outcome is None:
        return "fail", "test missing from the results file", elapsed
    if outcome[0] == "pass" and returncode != 0:
        return "fail", (f"simulator exited {returncode} after the checks passed"
                        f"{assertion_summary(build / 'log.txt')}"), elapsed
    return outcome[0], outcome[1], elapsed


def run_full_size(*args):
    # the slot is taken only once the other full-size run is done, so no core waits idle
    with FULL_SIZE:
        return SLOTS.run(run_cocotb, *args)


def known_issue(issues, name, exact=False):
    """Reason a run is listed for. A test's line also covers its random-start run."""
    names = [name, name.split(".")[-1]]
    if not exact and name.endswith(RANDOM_START):
        base = name[:-len(RANDOM_START)]
        names += [base, base.split(".")[-1]]
    for each in names:
        if each in issues:
            return issues[each]
    return None


def committed_times():
    times = {}
    if TIMES.exists():
        for raw in TIMES.read_text().splitlines():
            fields = raw.split("#")[0].split()
            if len(fields) == 2:
                times[fields[0]] = float(fields[1])
    return times


def longest_first(jobs, build_root):
    """Start the tests that took longest first, so that the long tail runs side by side.

    The CPU time of the last run in the same build folder ranks a test where it was
    recorded, because the wall time grows with the load of the machine. In a new folder,
    as in CI, test_times.txt ranks it, and a test missing there ranks at the table's
    median, or by its module's timeout when that is higher.
    """
    table = committed_times()
    ranked = sorted(table.values())
    median = ranked[len(ranked) // 2] if ranked else 0.0

    def last_time(job):
        module, test = job[0], job[1]
        if test is None:
            return 0.0
        for record in ("cpu.txt", "elapsed.txt"):
            try:
                return float((build_root / f"{module}.{test}" / record).read_text())
            except (OSError, ValueError):
                continue
        name = f"{module}.{test}"
        return table.get(name, max(median, float(job[3] or 0)))
    return sorted(jobs, key=last_time, reverse=True)


def run_model(build_root, timeout):
    start = time.monotonic()
    build = build_root / "model"
    build.mkdir(parents=True, exist_ok=True)
    try:
        result = subprocess.run([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
                                 str(DV / "tb" / "test_model.py"),
                                 str(DV / "tb" / "test_counts_model.py")], cwd=DV,
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "fail", f"timed out after {timeout} s", time.monotonic() - start
    (build / "log.txt").write_text(result.stdout + result.stderr)
    summary = (result.stdout.strip().splitlines() or ["no output"])[-1]
    return ("pass" if result.returncode == 0 else "fail"), summary, time.monotonic() - start


def run_unit(script, build_root, timeout):
    start = time.monotonic()
    build = build_root / f"unit.{script.parent.name}"
    build.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ)
    # Under make's jobserver a unit script gets one slot, so the router's runs go one at a time
    if SLOTS.reader is not None:
        env.setdefault("ROUTER_TB_JOBS", "1")
    try:
        result = subprocess.run(["bash", str(script)], cwd=ROOT, capture_output=True, text=True,
                                timeout=timeout, env=env)
    except subprocess.TimeoutExpired:
        return "fail", f"timed out after {timeout} s", time.monotonic() - start
    (build / "log.txt").write_text(result.stdout + result.stderr)
    lines = result.stdout.strip().splitlines()
    summary = lines[-1] if lines else "no output"
    return ("pass" if result.returncode == 0 else "fail"), summary, time.monotonic() - start


def plan(selection):
    jobs = []
    names = []
    for item in selection:
        names += x_start_list() if item == "x" else GROUPS.get(item, [item])
    for name in dict.fromkeys(names):
        if name == "model":
            jobs.append(("model", None, None, None))
            continue
        module, _, test = name.partition(".")
        if not (TESTS / f"{module}.py").exists():
            raise SystemExit(f"unknown test or group: {name}")
        tests, parameters, timeout = discover(module)
        if test:
            if test not in tests:
                raise SystemExit(f"{module} has no test {test}")
            tests = [test]
        for each in tests:
            jobs.append((module, each, parameters, timeout))
    return jobs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tests", nargs="*", default=["all"],
                        help="groups (" + ", ".join(GROUPS) + ", and x for the tests of "
                        "x_start.txt), modules or module.test")
    parser.add_argument("-j", "--jobs", type=int, default=usable_cores())
    parser.add_argument("--timeout", type=int, default=1200,
                        help="wall-clock seconds per test; each test also has a cycle watchdog")
    parser.add_argument("--build", default=os.environ.get("SMN_BUILD", str(ROOT / "build" / "dv")))
    parser.add_argument("--units", action="store_true", help="also run dv/unit/*/run.sh")
    parser.add_argument("--start", choices=sorted(STARTS), default="x",
                        help="start state of the top-level tests: X, random two-state, or both")
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--param", action="append", default=[], metavar="NAME=VALUE",
                        help="top-level parameter for every test, over the test's own")
    args = parser.parse_args()

    overrides = {}
    for text in args.param:
        name, _, value = text.partition("=")
        if not value.isdigit():
            parser.error(f"--param {text}: expected NAME=NUMBER")
        overrides[name] = int(value)
    jobs = [(module, test, parameters if parameters is None else {**parameters, **overrides}, timeout)
            for module, test, parameters, timeout in plan(args.tests)]
    units = sorted((DV / "unit").glob("*/run.sh")) if args.units else []
    if args.list:
        for module, test, parameters, _ in jobs:
            print(module if test is None else f"{module}.{test}")
        for script in units:
            print(f"unit.{script.parent.name}")
        return 0

    build_root = Path(args.build).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    issues = known_issues()
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {}
        # The unit scripts go first, because each holds a slot for several simulations
        for script in units:
            futures[pool.submit(SLOTS.run, run_unit, script, build_root, args.timeout * 2)] = \
                f"unit.{script.parent.name}"
        for module, test, parameters, timeout in longest_first(jobs, build_root):
            if test is None:
                futures[pool.submit(SLOTS.run, run_model, build_root, args.timeout)] = module
                continue
            variants = STARTS[args.start]
            # A full-size run takes about 4 GB, so with both starts its random
            # start is left to --start random rather than doubling that peak
            if args.start == "both" and module in GROUPS["full"]:
                variants = [""]
            for variant in variants:
                arguments = (module, test, parameters, build_root, timeout or args.timeout,
                             variant)
                if module in GROUPS["full"]:
                    future = pool.submit(run_full_size, *arguments)
                else:
                    future = pool.submit(SLOTS.run, run_cocotb, *arguments)
                futures[future] = f"{module}.{test}{variant}"
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            try:
                results[name] = future.result()
            except Exception as error:  # a runner fault counts as a failure
                results[name] = ("fail", f"runner error: {error}", 0.0)
            status, detail, elapsed = results[name]
            print(f"{status.upper():4} {name} ({elapsed:.0f} s){': ' + detail if detail else ''}",
                  flush=True)

    for name in sorted(results):
        log = build_root / name / "log.txt"
        if log.exists():
            for line in log.read_text(errors="replace").splitlines():
                if line.startswith("MEASURED "):
                    print(f"{name}: {line[len('MEASURED '):]}")

    cpu = []
    for name in results:
        try:
            cpu.append(float((build_root / name / "cpu.txt").read_text()))
        except (OSError, ValueError):
            continue
    if cpu:
        print(f"{sum(cpu) / 60:.1f} CPU minutes in {len(cpu)} simulator runs")

    passed = failed = known = 0
    for name in sorted(results):
        status, detail, _ = results[name]
        listed = known_issue(issues, name)
        if status == "pass":
            passed += 1
            if listed is not None and known_issue(issues, name, exact=True) is not None:
                print(f"listed as a known issue but passes, remove it: {name}")
        elif listed is not None:
            known += 1
            print(f"known failure: {name}: {listed}")
        else:
            failed += 1
            print(f"FAILED: {name}: {detail}")
    print(f"{known} known failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
