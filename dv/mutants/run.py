#!/usr/bin/env python3
"""Apply mutants from dv/mutants/mutants.tsv to copies of the repository and run their catching tests."""

import argparse
import concurrent.futures
import hashlib
import importlib.util
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
TABLE = HERE / "mutants.tsv"
ENABLED = HERE / "enabled.txt"
WAIVED = HERE / "waived.txt"
MAX_WAIVERS = 2
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "class", "operator"]


def load_runner():
    spec = importlib.util.spec_from_file_location("dv_run", ROOT / "dv" / "run.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


RUNNER = load_runner()
# Job slots, shared with make's jobserver when there is one
SLOTS = RUNNER.SLOTS

# A mutant that does not elaborate at the reduced size is a no-build, not a kill
ELABORATION = ["slang", "-f", "rtl/smn_llc.f", "-f", "rtl/common/macros/macros.f",
               "--top", "smn_llc_top", "-GNUM_SLICES=4", "-GSETS=256", "-GTRACKERS=48", "-q"]
ELABORATION_TIMEOUT = 300

# Outcomes, of which killed and waived count as passed
KILLED, SURVIVED, NO_BUILD, TIME_OUT, GONE, BROKEN = (
    "killed", "survived", "no-build", "time-out", "gone", "test-broken")


def read_table():
    rows = []
    for raw in TABLE.read_text().splitlines():
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{TABLE.name}: malformed row: {raw[:80]}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_list(path):
    entries = []
    if path.exists():
        for raw in path.read_text().splitlines():
            line = raw.split("#")[0].strip()
            if line:
                entries.append(line)
    return entries


def read_waivers():
    waivers = {}
    for entry in read_list(WAIVED):
        row, _, reason = entry.partition(" ")
        if not reason.strip():
            raise SystemExit(f"{WAIVED.name}: row {row} has no reason")
        waivers[row] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        raise SystemExit(f"{WAIVED.name}: {len(waivers)} waivers, at most {MAX_WAIVERS}")
    return waivers


def snapshot(target):
    """Tracked files plus the working tree's changes and new files, without ignored ones."""
    listing = subprocess.run(["git", "ls-files", "-z", "--cached", "--others", "--exclude-standard"],
                             cwd=ROOT, capture_output=True, check=True).stdout
    for name in sorted(set(listing.decode().split("\0")) - {""}):
        source = ROOT / name
        if not source.exists() and not source.is_symlink():
            continue
        destination = target / name
        destination.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(source, destination, follow_symlinks=False)


def code_of(text):
    return text.split("//")[0].strip()


def locate(lines, row):
    """Index of the line that holds the old text: its own line, else the nearest that does."""
    index = int(row["line"]) - 1
    places = sorted((abs(number - index), number) for number, text in enumerate(lines)
                    if code_of(text) == row["old"])
    if not places or len(places) > 1 and places[0][0] == places[1][0]:
        return None
    return places[0][1]


def run_command(command, cwd, log, timeout, env=None):
    """Run in its own process group; returns (exit code or None on time-out, seconds)."""
    start = time.monotonic()
    with open(log, "a") as out:
        out.write(f"$ {command if isinstance(command, str) else ' '.join(command)}\n")
        out.flush()
        process = subprocess.Popen(command, cwd=cwd, env=env, stdout=out, stderr=subprocess.STDOUT,
                                   shell=isinstance(command, str), executable="/bin/bash"
                                   if isinstance(command, str) else None, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.monotonic() - start


def test_environment(copy):
    env = dict(os.environ)
    for name in ("BUILD", "SMN_BUILD", "SMN_DESIGN_F"):
        env.pop(name, None)
    env["ROUTER_TB_WORK"] = str(copy / "build" / "router")
    return env


def only_time_outs(copy, log):
    """True when every failure a runner reported was its own wall-clock limit."""
    text = Path(log).read_text(errors="replace")
    failures = re.findall(r"^FAILED: \S+: (.*)$", text, re.M)
    if failures:
        return all(detail.startswith("timed out after") for detail in failures)
    # Runners that put each simulation under timeout(1) leave its exit code in a .rc file
    codes = [path.read_text().strip() for path in (copy / "build").rglob("*.rc")]
    failed = [code for code in codes if code != "0"]
    return bool(failed) and all(code == "124" for code in failed)


def run_test(command, copy, log, timeout):
    code, seconds = run_command(command, copy, log, timeout, test_environment(copy))
    if code is None:
        return TIME_OUT, seconds, f"wall-clock limit of {timeout} s"
    if code == 0:
        return SURVIVED, seconds, ""
    if only_time_outs(copy, log):
        return TIME_OUT, seconds, "the runner's own wall-clock limit"
    return KILLED, seconds, f"exit {code}"


def apply_row(copy, row):
    """Put a row's new text in place of its old one; returns (line, None) or (None, why not)."""
    path = copy / row["file"]
    if not path.exists():
        return None, f"{row['file']} is missing"
    lines = path.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return None, "old text not in the file, or two places equally near"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return index + 1, None


def baseline(test, base, work, logs, timeout):
    """The catching test on the unmodified copy."""
    # A single-simulation command is too long for a folder name, so it is cut and keeps a hash
    name = re.sub(r"[^A-Za-z0-9]+", "_", test).strip("_")
    if len(name) > 80:
        name = name[:64] + "_" + hashlib.sha1(test.encode()).hexdigest()[:12]
    copy = work / f"baseline-{name}"
    shutil.copytree(base, copy, symlinks=True)
    log = logs / f"baseline.{name}.log"
    log.unlink(missing_ok=True)
    try:
        code, seconds = run_command(test, copy, log, timeout, test_environment(copy))
    finally:
        shutil.rmtree(copy, ignore_errors=True)
    return code == 0, seconds, log


def mutant(row, base, work, logs, timeout, keep):
    copy = work / f"mutant-{row['id']}"
    shutil.copytree(base, copy, symlinks=True)
    log = logs / f"{row['id']}.log"
    log.unlink(missing_ok=True)
    try:
        line, missing = apply_row(copy, row)
        if missing:
            return GONE, None, 0.0, missing

        code, seconds = run_command(ELABORATION, copy, log, ELABORATION_TIMEOUT)
        if code != 0:
            detail = "elaboration timed out" if code is None else "elaboration failed"
            return NO_BUILD, line, seconds, detail
        outcome, test_seconds, detail = run_test(row["test"], copy, log, timeout)
        return outcome, line, seconds + test_seconds, detail
    finally:
        if not keep:
            shutil.rmtree(copy, ignore_errors=True)


def baselines(pool, rows, base, work, logs, timeout):
    """Run each row's test once on the unmodified copy; returns whether each passed and
    how long it took."""
    tests = sorted({row["test"] for row in rows})
    futures = {pool.submit(SLOTS.run, baseline, test, base, work, logs, timeout): test
               for test in tests}
    healthy, durations = {}, {}
    for future in concurrent.futures.as_completed(futures):
        test = futures[future]
        passed, seconds, log = future.result()
        healthy[test] = passed
        durations[test] = seconds
        print(f"baseline {'PASS' if passed else 'FAIL'} {test} ({seconds:.0f} s)"
              + ("" if passed else f", see {log}"), flush=True)
    return healthy, durations


def select(rows, names, run_all):
    if names:
        known = {row["id"] for row in rows}
        missing = [name for name in names if name not in known]
        if missing:
            raise SystemExit(f"no such rows: {' '.join(missing)}")
        return [row for row in rows if row["id"] in names]
    if run_all:
        return rows
    units = set(read_list(ENABLED))
    return [row for row in rows if row["unit"] in units]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("rows", nargs="*", help="row ids (default: the units in enabled.txt)")
    parser.add_argument("--all", action="store_true", help="every row of the table")
    parser.add_argument("--baseline", action="store_true",
                        help="only time the catching tests on the unmodified copy")
    parser.add_argument("-j", "--jobs", type=int, default=RUNNER.usable_cores())
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per test")
    parser.add_argument("--keep", action="store_true", help="keep the mutated copies")
    parser.add_argument("--build", default=os.environ.get("SMN_BUILD", str(ROOT / "build")),
                        help="build folder; results, logs and copies go into its mutants/ folder")
    args = parser.parse_args()

    rows = select(read_table(), args.rows, args.all)
    waivers = read_waivers()
    build = Path(args.build).resolve() / "mutants"
    logs = build / "logs"
    logs.mkdir(parents=True, exist_ok=True)
    work = Path(tempfile.mkdtemp(prefix="copies-", dir=build))
    base = work / "base"
    base.mkdir()
    snapshot(base)
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs))

    # Every catching test must pass without its fault first
    healthy, durations = baselines(pool, rows, base, work, logs, args.timeout)
    if args.baseline:
        pool.shutdown()
        shutil.rmtree(work, ignore_errors=True)
        failed = sum(not passed for passed in healthy.values())
        print(f"{len(healthy) - failed} passed, {failed} failed")
        return 1 if failed else 0

    # The rows with the longest tests go first, so that the last jobs of make ci are short
    futures = {}
    results = {}
    for row in sorted(rows, key=lambda row: durations[row["test"]], reverse=True):
        if healthy[row["test"]]:
            futures[pool.submit(SLOTS.run, mutant, row, base, work, logs, args.timeout,
                                args.keep)] = row
        else:
            results[row["id"]] = (BROKEN, None, 0.0, "the test fails without the fault")
    for future in concurrent.futures.as_completed(futures):
        row = futures[future]
        try:
            results[row["id"]] = future.result()
        except Exception as error:  # a runner fault counts as a failure
            results[row["id"]] = (BROKEN, None, 0.0, f"runner error: {error}")
        outcome, _, seconds, _ = results[row["id"]]
        print(f"mutant {row['id']} {outcome} ({seconds:.0f} s)", flush=True)
    pool.shutdown()
    if not args.keep:
        shutil.rmtree(work, ignore_errors=True)

    # Result table
    header = ["id", "unit", "file", "line", "operator", "result", "seconds", "detail"]
    table = []
    passed = failed = 0
    for row in sorted(rows, key=lambda row: int(row["id"])):
        outcome, line, seconds, detail = results[row["id"]]
        if outcome == SURVIVED and row["id"] in waivers:
            outcome, detail = "waived", waivers[row["id"]]
        if outcome in (KILLED, "waived"):
            passed += 1
        else:
            failed += 1
        table.append([row["id"], row["unit"], row["file"], str(line or row["line"]),
                      row["operator"], outcome, f"{seconds:.0f}", detail])
    (build / "results.tsv").write_text(
        "\n".join("\t".join(fields) for fields in [header] + table) + "\n")
    widths = [max(len(fields[column]) for fields in [header] + table)
              for column in range(len(header) - 1)]
    for fields in [header] + table:
        print("  ".join(text.ljust(width) for text, width in zip(fields, widths)),
              fields[-1])
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
