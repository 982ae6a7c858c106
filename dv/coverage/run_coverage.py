#!/usr/bin/env python3
"""Line and branch coverage of the top-level tests on one Verilator model of the reduced build."""

import argparse
import concurrent.futures
import fnmatch
import functools
import hashlib
import importlib.util
import os
import re
import resource
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
THRESHOLD = 90.0
GROUPS = ("directed", "random", "perf")

# Groups of C++ files compiled as one, and the compiler's optimization. The
# start-up code runs once, so it is not optimized.
OUTPUT_GROUPS = 48
OPTIMIZATION = ("OPT_FAST=-O2", "OPT_SLOW=-O0", "OPT_GLOBAL=-O2")

# The model is compiled with clang rather than the g++ of Verilator's make file,
# because its build takes a third less CPU time than g++ at -O1 and its tests a
# quarter less. Note that g++ parses a class in time that grows with the square
# of its members, and the symbol table class holds over 67,000 scope pointers,
# so each of the two precompiled headers took it 110 s against 3 s in clang.
COMPILER = "clang++"
COMPILER_FLAGS = (f"CXX={COMPILER}", "CFG_GCH_IF_CLANG=.gch", "CFG_CXXFLAGS_PCH_I=-include-pch",
                  "USER_CPPFLAGS=-Wno-unknown-warning-option")

# Verilator marks each arm of an if, case or ?: with one of these
ARM_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def load_runner():
    spec = importlib.util.spec_from_file_location("dv_run", ROOT / "dv" / "run.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


runner = load_runner()


def cocotb_config(option):
    return subprocess.run(["cocotb-config", option], check=True, capture_output=True,
                          text=True).stdout.strip()


@functools.lru_cache(maxsize=None)
def relative(path):
    try:
        return str(Path(path).resolve().relative_to(ROOT))
    except ValueError:
        return str(path)


# model build
def source_digest(command, files, configs):
    digest = hashlib.sha256("\n".join(command).encode())
    for tool in ("verilator", COMPILER):
        version = subprocess.run([tool, "--version"], capture_output=True, text=True).stdout
        digest.update(version.encode())
    includes = []
    for line in files.read_text().splitlines():
        if line.startswith("+incdir+"):
            includes += sorted(Path(line[len("+incdir+"):]).glob("*.svh"))
        elif not line.startswith(("-", "+")):
            includes.append(Path(line))
    for path in includes + configs + [HERE / "smn_cov_start.sv"]:
        digest.update(str(path).encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


def uncounted_config(model, files, exclusions):
    """Verilator config that drops the counters of files left out as a whole.

    Their points would only be thrown away at the merge, and the property
    checkers alone made a sixth of the C++. Their assertions still run.
    """
    sources = [line for line in files.read_text().splitlines()
               if line and not line.startswith(("-", "+"))]
    lines = ["`verilator_config"]
    for source in sources:
        if exclusions.whole(relative(source)):
            lines.append(f'coverage_off -file "{source}"')
    config = model / "uncounted.vlt"
    config.write_text("\n".join(lines) + "\n")
    return config


def group_support(obj, jobs):
    """Make arguments that compile the symbol table's set-up files in a few groups.

    Verilator's own grouping leaves out these support files, which are about
    300 small files of scope set-up and tear-down, at 0.4 s each.
    """
    listing = (obj / "Vtop_classes.mk").read_text()
    match = re.search(r"^VM_SUPPORT_SLOW \+= \\\n((?:  \S+ \\\n)*)", listing, re.M)
    names = match.group(1).replace("\\", " ").split() if match else []
    if len(names) <= jobs:
        return []
    groups = []
    size = -(-len(names) // jobs)
    for index in range(0, len(names), size):
        group = f"Vtop__support_group_{index // size}__Slow"
        (obj / f"{group}.cpp").write_text(
            "".join(f'#include "{name}.cpp"\n' for name in names[index:index + size]))
        groups.append(group)
    return [f"VM_SUPPORT_SLOW={' '.join(groups)}"]


def build_model(build, jobs, exclusions, reuse_only=False):
    """Compile the model once; reuse it while the sources and options are unchanged.

    With reuse_only a missing or stale model fails the run instead of being built,
    so a failed build step of make ci is not started again beside the tests.
    """
    if not shutil.which(COMPILER):
        raise SystemExit(f"{COMPILER} is missing: the coverage model is compiled with clang")
    model = build / "model"
    model.mkdir(parents=True, exist_ok=True)
    files = runner.file_list(model)
    uncounted = uncounted_config(model, files, exclusions)
    libraries = cocotb_config("--lib-dir")
    main = Path(cocotb_config("--share")) / "lib" / "verilator" / "verilator.cpp"
    parameters = [f"-G{key}={value}" for key, value in runner.REDUCED.items()]
    command = [
        "verilator", "--cc", "--exe", "--Mdir", str(model / "obj"),
        "--top-module", runner.TOPLEVEL, "--prefix", "Vtop", "-o", "Vtop",
        "--vpi", "-LDFLAGS", f"-Wl,-rpath,{libraries} -L{libraries} -lcocotbvpi_verilator",
        "--timescale", "1ns/1ps", "--timing", "--assert",
        "--coverage-line", "--coverage-user",
        "--x-assign", "unique", "--x-initial", "unique",
        "-Wno-fatal", "--verilate-jobs", str(jobs),
        # Modules stay classes of their own, so instances with the same
        # parameters share one copy of their code and coverage set-up.
        # Inlined, the model was over 700 MB of C++.
        "-fno-inline",
        # Split long functions: the coverage set-up of 192 trackers is otherwise
        # one huge function per file, which takes the C++ compiler over ten
        # minutes each.
        "--output-split-cfuncs", "500",
        # The 2,000-odd small files would each load the precompiled header of
        # the symbol table, so they are compiled in groups.
        "--output-groups", str(OUTPUT_GROUPS),
        *parameters, str(HERE / "model.vlt"), str(uncounted), "-f", str(files),
        str(HERE / "smn_cov_start.sv"), str(main),
    ]
    binary = model / "obj" / "Vtop"
    stamp = model / "stamp"
    # the job count changes how the model is built, not the model
    jobs_at = command.index("--verilate-jobs")
    digest = source_digest(command[:jobs_at] + command[jobs_at + 2:] + list(OPTIMIZATION)
                           + list(COMPILER_FLAGS), files, [HERE / "model.vlt", uncounted])
    if binary.exists() and stamp.exists() and stamp.read_text() == digest:
        print(f"model is up to date: {binary}", flush=True)
        return binary, parameters
    if reuse_only:
        raise SystemExit(f"no up-to-date model in {model}; build it first (--model-only)")
    stamp.unlink(missing_ok=True)
    shutil.rmtree(model / "obj", ignore_errors=True)

    # Under make's jobserver the compile joins it instead of taking -j jobs of its own.
    # The Verilator run keeps its threads, because it used about one core of two anyway.
    make = ["make", "-C", str(model / "obj"), "-f", "Vtop.mk", *OPTIMIZATION, *COMPILER_FLAGS]
    if runner.SLOTS.reader is None:
        make.append(f"-j{jobs}")
    for name, step in (("verilate", command), ("compile", make)):
        if name == "compile":
            step = step + group_support(model / "obj", jobs)
        start, cpu = time.monotonic(), child_cpu()
        with open(model / f"{name}.log", "w") as log:
            result = subprocess.run(step, cwd=model, stdout=log, stderr=subprocess.STDOUT)
        print(f"{name}: {time.monotonic() - start:.0f} s, {child_cpu() - cpu:.0f} s CPU, "
              f"exit {result.returncode}", flush=True)
        if result.returncode != 0:
            raise SystemExit(f"model build failed, see {model / (name + '.log')}")
        if name == "verilate":
            sources = list((model / "obj").glob("*.cpp"))
            grouped = [path for path in sources if path.name.startswith("Vtop_vm_classes")]
            size = sum(path.stat().st_size for path in sources if path not in grouped)
            print(f"verilate: {len(sources) - len(grouped)} C++ files of {size / 1e6:.0f} MB "
                  f"in {len(grouped)} groups", flush=True)
    warnings = [line for line in (model / "verilate.log").read_text().splitlines()
                if line.startswith("%Warning")]
    for line in warnings:
        print(line[:200])
    stamp.write_text(digest)
    return binary, parameters


# tests
def plan(selection):
    """Tests of the selection that run at the reduced build, and those that cannot."""
    runs, skipped = [], []
    for module, test, parameters, timeout in runner.plan(selection):
        if test is None:
            continue
        name = f"{module}.{test}"
        if parameters != runner.REDUCED:
            skipped.append((name, f"needs {parameters}"))
        else:
            runs.append((module, test, parameters, timeout))
    return runs, skipped


def fold_instances(path):
    """Sum a data file's counts over instances in place.

    Every instance of a module, and every parameter set, writes its own copy of
    each point, which makes a file of ten megabytes per test. Without the
    hierarchy and page keys the points of one source place fall together, and
    the merge reads about a fiftieth of the data.
    """
    counts = defaultdict(int)
    with open(path, errors="replace") as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            key, _, count = line[3:].rstrip("\n").rpartition("' ")
            kept = "\x01".join(field for field in key.split("\x01")
                                if not field.startswith(("h\x02", "page\x02")))
            counts[kept] += int(count)
    folded = path.with_suffix(".tmp")
    with open(folded, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        for key, count in counts.items():
            out.write(f"C '{key}' {count}\n")
    folded.replace(path)


def run_one(module, test, values, tests, timeout):
    result = runner.run_cocotb(module, test, values, tests, timeout)
    data = tests / f"{module}.{test}" / "coverage.dat"
    if result[0] == "pass" and data.exists():
        fold_instances(data)
    return result


def run_tests(runs, binary, parameters, build, jobs, timeout):
    os.environ["SMN_COCOTB_SIM"] = str(HERE / "model_sim.sh")
    os.environ["SMN_COVERAGE_MODEL"] = str(binary)
    os.environ["SMN_COVERAGE_PARAMETERS"] = " ".join(parameters)
    os.environ["SMN_COCOTB_PYTHON"] = cocotb_config("--python-bin")
    os.environ["SMN_COCOTB_GPI_USERS"] = (f"{cocotb_config('--libpython')};"
                                          f"{cocotb_config('--pygpi-entry-point')}")
    tests = build / "tests"
    results = {}
    # the longest tests of the last run start first, so the tail runs side by side
    runs = runner.longest_first(runs, tests)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        futures = {pool.submit(runner.SLOTS.run, run_one, module, test, values, tests,
                               limit or timeout):
                   f"{module}.{test}" for module, test, values, limit in runs}
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            try:
                results[name] = future.result()
            except Exception as error:  # a runner fault counts as a failure
                results[name] = ("fail", f"runner error: {error}", 0.0)
            status, detail, elapsed = results[name]
            print(f"{status.upper():4} {name} ({elapsed:.0f} s){': ' + detail if detail else ''}",
                  flush=True)
    return results


# coverage data
def read_points(path):
    """Coverage points of a Verilator data file, each as a dict of its keys and a count."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for line in path.read_text(errors="replace").splitlines():
        match = pattern.match(line)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def read_lines(path):
    """Line counts per file from an lcov info file."""
    lines = defaultdict(dict)
    current = None
    for raw in path.read_text().splitlines():
        if raw.startswith("SF:"):
            current = relative(raw[3:])
        elif raw.startswith("DA:") and current is not None:
            number, count = raw[3:].split(",")[:2]
            line = int(number)
            lines[current][line] = max(lines[current].get(line, 0), int(count))
        elif raw == "end_of_record":
            current = None
    return lines


def read_exclusions():
    """Exclusions as (path pattern, selector, reason).

    The selector is empty for a whole file, FIRST-LAST for lines, function:NAME for
    the body of a function and ifndef:MACRO for the code inside `ifndef MACRO.
    """
    rules = []
    for number, raw in enumerate((HERE / "exclusions.txt").read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        target, _, reason = line.partition(" ")
        if not reason.strip():
            raise SystemExit(f"exclusions.txt line {number} gives no reason")
        pattern, _, selector = target.partition("@") if "@" in target else target.partition(":")
        rules.append((pattern, selector, reason.strip()))
    return rules


def selected_lines(path, selector):
    """Line numbers of a file that a selector names."""
    source = (ROOT / path).read_text().splitlines()
    kind, _, name = selector.partition(":")
    chosen = set()
    if kind == "function":
        start = re.compile(rf"\bfunction\b.*\b{re.escape(name)}\s*\(")
        inside = False
        for number, text in enumerate(source, 1):
            inside = inside or bool(start.search(text))
            if inside:
                chosen.add(number)
                if re.search(r"\bendfunction\b", text):
                    inside = False
    elif kind == "ifndef":
        depth = 0
        for number, text in enumerate(source, 1):
            stripped = text.strip()
            if depth == 0 and stripped.startswith(f"`ifndef {name}"):
                depth = 1
            elif depth and stripped.startswith(("`ifdef", "`ifndef")):
                depth += 1
            elif depth and stripped.startswith("`endif"):
                depth -= 1
            if depth:
                chosen.add(number)
    else:
        first, _, last = selector.partition("-")
        chosen = set(range(int(first), int(last or first) + 1))
    return chosen


class Exclusions:
    def __init__(self, rules):
        self.rules = rules
        self.cache = {}
        self.used = set()

    def whole(self, path):
        for index, (pattern, selector, _) in enumerate(self.rules):
            if not selector and fnmatch.fnmatch(path, pattern):
                self.used.add(index)
                return True
        return False

    def line(self, path, number):
        for index, (pattern, selector, _) in enumerate(self.rules):
            if not selector or not fnmatch.fnmatch(path, pattern):
                continue
            key = (path, selector)
            if key not in self.cache:
                self.cache[key] = selected_lines(path, selector)
            if number in self.cache[key]:
                self.used.add(index)
                return True
        return False

    def unused(self):
        return [rule for index, rule in enumerate(self.rules) if index not in self.used]


def read_plan():
    """The test plan's cover points as {module.property: what a hit shows}."""
    plan = {}
    for number, raw in enumerate((HERE / "cover_points.txt").read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        name, _, meaning = line.partition(" ")
        if "." not in name or not meaning.strip():
            raise SystemExit(f"cover_points.txt line {number} needs module.property and its meaning")
        if name in plan:
            raise SystemExit(f"cover_points.txt line {number} repeats {name}")
        plan[name] = meaning.strip()
    return plan


def check_plan(plan, covers):
    """Problems of the plan against the merged cover properties, one message each."""
    counts = defaultdict(int)
    for (path, _, name), count in covers.items():
        counts[f"{Path(path).stem}.{name}"] += count
    problems = [f"cover point not hit: {name} ({plan[name]})"
                for name in sorted(plan) if name in counts and not counts[name]]
    problems += [f"cover point not in the model: {name}" for name in sorted(plan)
                 if name not in counts]
    problems += [f"cover property missing from the test plan: {name}"
                 for name in sorted(counts) if name not in plan]
    return sum(1 for name in plan if counts.get(name)), problems


def units():
    """Unit of each RTL file: the stem of the file list that names it."""
    owner = {}
    for raw in (ROOT / "rtl" / "smn_llc.f").read_text().splitlines():
        line = raw.split("//")[0].strip()
        if line.startswith("-f "):
            listing = ROOT / line[3:].strip()
            for entry in listing.read_text().splitlines():
                entry = entry.split("//")[0].strip()
                if entry and not entry.startswith(("-", "+")):
                    owner[entry] = listing.stem
        elif line and not line.startswith(("-", "+")):
            owner[line] = Path(line).parent.name
    return owner


def collect(merged, infos, exclusions):
    """Lines, branch arms and cover properties per file after the exclusions."""
    lines = defaultdict(dict)
    for info in infos:
        for path, numbers in read_lines(info).items():
            if exclusions.whole(path):
                continue
            for number, count in numbers.items():
                if not exclusions.line(path, number):
                    lines[path][number] = max(lines[path].get(number, 0), count)

    arms = defaultdict(lambda: defaultdict(int))
    covers = defaultdict(int)
    for fields, count in read_points(merged):
        path = relative(fields.get("f", ""))
        line = int(fields.get("l", 0))
        if exclusions.whole(path):
            continue
        if fields.get("t") == "user":
            name = fields.get("o") or fields.get("h", "").split(".")[-1]
            covers[(path, line, name)] += count
        elif fields.get("o") in ARM_KINDS and not exclusions.line(path, line):
            # instances of one module share a source arm: hit in any instance is hit
            key = (line, int(fields.get("n", 0)), fields["o"])
            arms[path][key] += count
    return lines, arms, covers


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def write_info(path, lines, arms):
    """lcov info with Verilator's line counts and one BRDA record per arm."""
    with open(path, "w") as out:
        out.write("TN:coverage\n")
        for source in sorted(set(lines) | set(arms)):
            out.write(f"SF:{source}\n")
            numbers = lines.get(source, {})
            branches = sorted(arms.get(source, {}).items())
            blocks = {}
            for (line, column, kind), count in branches:
                block = blocks.setdefault(line, len(blocks))
                out.write(f"BRDA:{line},{block},{kind}@{column},{count}\n")
            out.write(f"BRF:{len(branches)}\n")
            out.write(f"BRH:{sum(1 for _, count in branches if count)}\n")
            for line in sorted(numbers):
                out.write(f"DA:{line},{numbers[line]}\n")
            out.write(f"LF:{len(numbers)}\n")
            out.write(f"LH:{sum(1 for count in numbers.values() if count)}\n")
            out.write("end_of_record\n")


def summarize(lines, arms, covers, out):
    owner = units()
    rows = []
    for source in sorted(set(lines) | set(arms)):
        numbers = lines.get(source, {})
        branches = arms.get(source, {})
        rows.append((owner.get(source, "other"), source,
                     sum(1 for count in numbers.values() if count), len(numbers),
                     sum(1 for count in branches.values() if count), len(branches)))

    def line_of(label, line_hit, line_total, arm_hit, arm_total):
        return (f"{label:44} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):6.1f}%"
                f" {arm_hit:6}/{arm_total:<6} {percent(arm_hit, arm_total):6.1f}%")

    header = f"{'':44} {'Lines':>21} {'Branches':>22}"
    print(header, file=out)
    print("Files", file=out)
    for unit, source, *figures in rows:
        print(line_of(source, *figures), file=out)

    print("\nUnits", file=out)
    for unit in sorted({row[0] for row in rows}):
        sums = [sum(row[index] for row in rows if row[0] == unit) for index in range(2, 6)]
        print(line_of(unit, *sums), file=out)

    print("\nLeast covered files (by the lower of the two figures)", file=out)
    ranked = sorted(rows, key=lambda row: min(percent(row[2], row[3]), percent(row[4], row[5])))
    for unit, source, *figures in ranked[:8]:
        print(line_of(source, *figures), file=out)

    totals = [sum(row[index] for row in rows) for index in range(2, 6)]
    print("", file=out)
    print(line_of("Total", *totals), file=out)

    hit = sorted(key for key, count in covers.items() if count)
    missed = sorted(key for key, count in covers.items() if not count)
    print(f"\nCover properties: {len(hit)} of {len(covers)} hit", file=out)
    for source, line, name in missed:
        print(f"  not hit: {name} ({source}:{line})", file=out)
    return totals


def merge(build, passed):
    data = [build / "tests" / name / "coverage.dat" for name in sorted(passed)]
    data = [path for path in data if path.exists()]
    if not data:
        raise SystemExit("no coverage data: no test passed")
    merged = build / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)], check=True)

    # Line counts come from the line and branch points only, because the info
    # writer would also count the line of every cover property.
    infos = []
    for kind in ("line", "branch"):
        info = build / f"verilator_{kind}.info"
        subprocess.run(["verilator_coverage", "--filter-type", kind, "--write-info", str(info),
                        str(merged)], check=True)
        infos.append(info)
    return merged, infos, len(data)


def child_cpu():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tests", nargs="*", default=list(GROUPS),
                        help="groups, modules or module.test, as for dv/run.py")
    parser.add_argument("-j", "--jobs", type=int, default=runner.usable_cores())
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test")
    parser.add_argument("--build", default=os.environ.get("SMN_BUILD", str(ROOT / "build")),
                        help="build folder; the coverage run goes into its coverage/ folder")
    parser.add_argument("--report-only", action="store_true",
                        help="merge the data of the last run again, for new exclusions")
    parser.add_argument("--model-only", action="store_true",
                        help="build the model and stop, so that it can go ahead of other steps")
    parser.add_argument("--no-build", action="store_true",
                        help="fail unless the model is built and up to date")
    args = parser.parse_args()

    build = Path(args.build).resolve() / "coverage"
    build.mkdir(parents=True, exist_ok=True)
    exclusions = Exclusions(read_exclusions())
    cover_plan = read_plan()
    issues = runner.known_issues()
    runs, skipped = plan(args.tests)
    start = time.monotonic()

    record = build / "passed.txt"
    if args.report_only:
        if not record.exists():
            raise SystemExit("no earlier run to report on")
        passed = record.read_text().split()
        uncounted_config(build / "model", runner.file_list(build / "model"), exclusions)
        results = {name: ("pass", "", 0.0) for name in passed}
    else:
        binary, parameters = build_model(build, args.jobs, exclusions, args.no_build)
        if args.model_only:
            return 0
        built, built_cpu = time.monotonic(), child_cpu()
        results = run_tests(runs, binary, parameters, build, args.jobs, args.timeout)
        # CPU time as well as wall time, because the wall time depends on the load
        print(f"model {built - start:.0f} s ({built_cpu:.0f} s CPU), tests "
              f"{time.monotonic() - built:.0f} s ({child_cpu() - built_cpu:.0f} s CPU), "
              f"{args.jobs} jobs", flush=True)
        passed = sorted(name for name, result in results.items() if result[0] == "pass")
        record.write_text("".join(f"{name}\n" for name in passed))

    failed = 0
    for name in sorted(results):
        status, detail, _ = results[name]
        listed = issues.get(name) or issues.get(name.split(".")[-1])
        if status == "pass":
            if listed is not None and not args.report_only:
                print(f"listed as a known issue but passes here: {name}")
            continue
        if listed is not None:
            print(f"known failure: {name}: {listed}")
        else:
            failed += 1
            print(f"FAILED: {name}: {detail}")
    for name, reason in skipped:
        print(f"not run on the coverage model: {name} ({reason})")

    merged, infos, count = merge(build, passed)
    lines, arms, covers = collect(merged, infos, exclusions)
    for pattern, selector, _ in exclusions.unused():
        print(f"exclusion matches nothing: {pattern}{'@' + selector if selector else ''}")
    write_info(build / "coverage.info", lines, arms)
    with open(build / "summary.txt", "w") as out:
        print(f"Coverage of {count} passing tests; failing tests are not merged.\n", file=out)
        line_hit, line_total, arm_hit, arm_total = summarize(lines, arms, covers, out)
    print((build / "summary.txt").read_text())
    plan_hit, problems = check_plan(cover_plan, covers)
    # A point listed in known_issues.txt as cover.<module>.<name> is reported, not failed
    listed_points = {name[len("cover."):]: reason for name, reason in issues.items()
                     if name.startswith("cover.")}
    open_points = [point for point in cover_plan if point in listed_points]
    for point in open_points:
        print(f"known unhit cover point: {point}: {listed_points[point]}")
    problems = [problem for problem in problems
                if not any(problem == f"cover point not hit: {point} ({cover_plan[point]})"
                           for point in open_points)]
    for point in open_points:
        if f"cover point not hit: {point} ({cover_plan[point]})" not in \
                check_plan(cover_plan, covers)[1]:
            print(f"listed as a known issue but hit here: cover.{point}")
    for problem in problems:
        print(problem)

    line_figure = percent(line_hit, line_total)
    branch_figure = percent(arm_hit, arm_total)
    print(f"{len(passed)} passed, {failed} failed, {len(results) - len(passed) - failed} known "
          f"failures, {time.monotonic() - start:.0f} s")
    print(f"lines {line_figure:.1f}%, branches {branch_figure:.1f}% (at least {THRESHOLD:.0f}% "
          f"each)")
    print(f"lcov data in {build / 'coverage.info'}")
    print(f"cover points of the test plan: {plan_hit} of {len(cover_plan)} hit")
    short = line_figure < THRESHOLD or branch_figure < THRESHOLD
    if short:
        print("coverage is below the threshold")
    return 1 if short or failed or problems else 0


if __name__ == "__main__":
    sys.exit(main())
