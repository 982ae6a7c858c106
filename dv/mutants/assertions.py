#!/usr/bin/env python3
"""Plant the bugs of dv/mutants/assertion_bugs.tsv in copies and check that each named assertion fires."""

import argparse
import concurrent.futures
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run as mutants  # noqa: E402  (same folder)

ROOT = mutants.ROOT
TABLE = mutants.HERE / "assertion_bugs.tsv"
KNOWN_ISSUES = ROOT / "dv" / "known_issues.txt"
COLUMNS = ["assertion", "file", "line", "old", "new", "test"]
POLL_SECONDS = 2

FIRED, MISSED, GONE, BROKEN, KNOWN = "fired", "missed", "gone", "test-broken", "known"


def read_table():
    rows = []
    for raw in TABLE.read_text().splitlines():
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if fields[0] == "assertion":
            continue
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{TABLE.name}: malformed row: {raw[:80]}")
        rows.append(dict(zip(COLUMNS, fields)))
    names = [row["assertion"] for row in rows]
    if len(set(names)) != len(names):
        raise SystemExit(f"{TABLE.name}: an assertion is named twice")
    return rows


def known_misses():
    """Assertions listed in known_issues.txt as assertion.NAME, with the reason."""
    listed = {}
    if KNOWN_ISSUES.exists():
        for raw in KNOWN_ISSUES.read_text().splitlines():
            name, _, reason = raw.strip().partition(" ")
            if name.startswith("assertion."):
                listed[name[len("assertion."):]] = reason.strip()
    return listed


class LogWatch:
    """Follows every log of a copy and finds the first failure of one assertion.

    The simulator prints a failed assertion as an ERROR line followed by a line whose scope
    ends in the assertion's label, for checker assertions and assertion macros alike.
    """

    def __init__(self, copy, own_log, assertion):
        self.copy = copy
        self.own_log = Path(own_log)
        self.scope = re.compile(rf"Scope: \S*\.{re.escape(assertion)}\s*$")
        self.offsets = {}
        self.previous = {}
        self.found = None

    def logs(self):
        found = [self.own_log]
        build = self.copy / "build"
        if build.exists():
            found += [path for path in build.rglob("*")
                      if path.is_file() and (path.name == "log.txt" or path.suffix == ".log")]
        return found

    def scan(self):
        for path in self.logs():
            try:
                with open(path, "rb") as stream:
                    stream.seek(self.offsets.get(path, 0))
                    chunk = stream.read()
            except OSError:
                continue
            # Only whole lines are read, the rest waits for the next scan
            end = chunk.rfind(b"\n") + 1
            self.offsets[path] = self.offsets.get(path, 0) + end
            previous = self.previous.get(path, "")
            for line in chunk[:end].decode(errors="replace").splitlines():
                if self.found is None and previous.startswith("ERROR") and self.scope.search(line):
                    message = previous.replace(str(self.copy) + "/", "")
                    self.found = f"{message.strip()} ({line.strip()})"
                previous = line
            self.previous[path] = previous
        return self.found


def processes_in(copy):
    """Process ids whose working folder lies in the copy: the test and anything it started."""
    pids = []
    for entry in Path("/proc").iterdir():
        if not entry.name.isdigit() or int(entry.name) == os.getpid():
            continue
        try:
            cwd = os.readlink(entry / "cwd")
        except OSError:
            continue
        if cwd == str(copy) or cwd.startswith(str(copy) + "/"):
            pids.append(int(entry.name))
    return pids


# CPU time of the tests ended early, which no wait of ours collects
stopped_cpu = [0.0]
stopped_lock = threading.Lock()


def cpu_seconds(pid):
    try:
        fields = (Path("/proc") / str(pid) / "stat").read_text().rsplit(")", 1)[1].split()
    except (OSError, IndexError):
        return 0.0
    # utime, stime, cutime and cstime, counted from the state field
    return sum(int(value) for value in fields[11:15]) / os.sysconf("SC_CLK_TCK")


def stop(process, copy):
    # The top-level runner starts each simulation in a session of its own, so the process
    # group of the test does not hold it. Everything still working in the copy is ended too.
    # The test's own process is waited for below and counted there
    pids = set(processes_in(copy)) - {process.pid}
    with stopped_lock:
        stopped_cpu[0] += sum(cpu_seconds(pid) for pid in pids)
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass
    process.wait()
    for _ in range(3):
        pids = processes_in(copy)
        if not pids:
            break
        for pid in pids:
            try:
                os.kill(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
        time.sleep(0.5)


def run_watched(command, copy, log, timeout, assertion):
    """Run the test until it ends, the assertion fires or the limit passes.

    Returns (fired message or None, exit code or None, seconds).
    """
    watch = LogWatch(copy, log, assertion)
    start = time.monotonic()
    with open(log, "a") as out:
        out.write(f"$ {command}\n")
        out.flush()
        process = subprocess.Popen(command, cwd=copy, env=mutants.test_environment(copy),
                                   stdout=out, stderr=subprocess.STDOUT, shell=True,
                                   executable="/bin/bash", start_new_session=True)
        code = None
        while True:
            try:
                code = process.wait(timeout=POLL_SECONDS)
                break
            except subprocess.TimeoutExpired:
                pass
            if watch.scan() or time.monotonic() - start > timeout:
                stop(process, copy)
                code = None
                break
    watch.scan()
    return watch.found, code, time.monotonic() - start


def plant(row, base, work, logs, timeout, keep):
    copy = work / f"bug-{row['assertion']}"
    shutil.copytree(base, copy, symlinks=True)
    log = logs / f"{row['assertion']}.log"
    log.unlink(missing_ok=True)
    try:
        line, missing = mutants.apply_row(copy, row)
        if missing:
            return GONE, None, 0.0, missing
        message, code, seconds = run_watched(row["test"], copy, log, timeout, row["assertion"])
        if message:
            return FIRED, line, seconds, message
        if code is None:
            return MISSED, line, seconds, f"not fired within the limit of {timeout} s"
        return MISSED, line, seconds, f"not fired, test exit {code}"
    finally:
        if not keep:
            shutil.rmtree(copy, ignore_errors=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("assertions", nargs="*", help="assertion names (default: every row)")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock seconds per test")
    parser.add_argument("--keep", action="store_true", help="keep the copies")
    parser.add_argument("--build", default=os.environ.get("SMN_BUILD", str(ROOT / "build")),
                        help="build folder; results, logs and copies go into its assertions/ folder")
    args = parser.parse_args()
    started = time.monotonic()

    rows = read_table()
    if args.assertions:
        missing = sorted(set(args.assertions) - {row["assertion"] for row in rows})
        if missing:
            raise SystemExit(f"no such rows: {' '.join(missing)}")
        rows = [row for row in rows if row["assertion"] in args.assertions]
    listed = known_misses()
    build = Path(args.build).resolve() / "assertions"
    logs = build / "logs"
    logs.mkdir(parents=True, exist_ok=True)
    work = Path(tempfile.mkdtemp(prefix="copies-", dir=build))
    base = work / "base"
    base.mkdir()
    mutants.snapshot(base)
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs))

    # Each test passes without its bug, so the assertion does not fire on the design
    healthy, _ = mutants.baselines(pool, rows, base, work, logs, args.timeout)

    results = {}
    futures = {}
    for row in rows:
        if healthy[row["test"]]:
            futures[pool.submit(plant, row, base, work, logs, args.timeout, args.keep)] = row
        else:
            results[row["assertion"]] = (BROKEN, None, 0.0, "the test fails without the bug")
    for future in concurrent.futures.as_completed(futures):
        row = futures[future]
        try:
            results[row["assertion"]] = future.result()
        except Exception as error:  # a runner fault counts as a failure
            results[row["assertion"]] = (BROKEN, None, 0.0, f"runner error: {error}")
        outcome, _, seconds, _ = results[row["assertion"]]
        print(f"{row['assertion']} {outcome} ({seconds:.0f} s)", flush=True)
    pool.shutdown()
    if not args.keep:
        shutil.rmtree(work, ignore_errors=True)

    # A listed row must miss, and then counts as a known failure
    header = ["assertion", "file", "line", "result", "seconds", "detail"]
    table = []
    passed = failed = known = 0
    for row in rows:
        outcome, line, seconds, detail = results[row["assertion"]]
        reason = listed.get(row["assertion"])
        if reason is not None:
            if outcome == MISSED:
                outcome, detail = KNOWN, reason
            elif outcome == FIRED:
                outcome = "fired, listed as a known issue: remove it"
        if outcome == FIRED:
            passed += 1
        elif outcome == KNOWN:
            known += 1
        else:
            failed += 1
        table.append([row["assertion"], row["file"], str(line or row["line"]), outcome,
                      f"{seconds:.0f}", detail])
    (build / "results.tsv").write_text(
        "\n".join("\t".join(fields) for fields in [header] + table) + "\n")
    widths = [max(len(fields[column]) for fields in [header] + table)
              for column in range(len(header) - 1)]
    for fields in [header] + table:
        print("  ".join(text.ljust(width) for text, width in zip(fields, widths)), fields[-1])
    waited = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"CPU time {waited.ru_utime + waited.ru_stime + stopped_cpu[0]:.0f} s, "
          f"wall time {time.monotonic() - started:.0f} s")
    print(f"{known} known failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
