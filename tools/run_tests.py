#!/usr/bin/env python3
"""Run every test of dv/*/tests.list with Poppy (or Verilator) and report."""

import argparse
import concurrent.futures
import fnmatch
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field
from pathlib import Path

PASS_LINE = "TEST PASSED"
DEFAULT_TIMEOUT = 600
BUILD_TIMEOUT = 1800


@dataclass
class Test:
    name: str
    filelist: str
    top: str
    seed: int
    randinit: str = ""
    case: str = ""
    check: str = ""
    plusargs: list = field(default_factory=list)
    origin: str = ""
    error: str = ""


@dataclass
class Outcome:
    # pass, fail (a check failed), build, timeout or error
    status: str
    seconds: float
    detail: str = ""
    cpu: float = 0.0


def parse_lists(root, lists=None):
    tests = []
    paths = lists if lists else sorted(root.glob("dv/*/tests.list"))
    for path in paths:
        path = Path(path).resolve()
        for number, raw in enumerate(path.read_text().splitlines(), 1):
            text = raw.split("#", 1)[0].strip()
            if not text:
                continue
            origin = f"{os.path.relpath(path, root)}:{number}"
            words = text.split()
            if len(words) < 5:
                tests.append(Test(origin, "", "", 0, origin=origin,
                                  error="expected: name filelist top seed flags plusargs..."))
                continue
            name, filelist, top, seed, flags = words[:5]
            test = Test(name, filelist, top, 0, plusargs=words[5:], origin=origin)
            if not re.fullmatch(r"[A-Za-z0-9_.-]+", name):
                test.error = f"name is not a plain word: {name}"
            if not re.fullmatch(r"\d+", seed):
                test.error = f"seed is not a number: {seed}"
            else:
                test.seed = int(seed)
            for flag in flags.split(","):
                if flag == "-":
                    continue
                key, _, value = flag.partition("=")
                if key == "randinit" and value:
                    test.randinit = value
                elif key == "model" and value:
                    test.case = value
                elif key == "check" and value:
                    test.check = value
                else:
                    test.error = f"unknown flag: {flag}"
            for word in test.plusargs:
                if not word.startswith("+"):
                    test.error = f"not a plusarg: {word}"
            tests.append(test)
    return tests


def filelist_sources(path):
    """The source files a .f list names, relative to its folder; options and
    nested lists (lines starting with - or +) are skipped."""
    sources = []
    for raw in Path(path).read_text().splitlines():
        text = re.sub(r"(//|#).*", "", raw).strip()
        if text and text[0] not in "+-":
            sources.append(Path(path).parent / text)
    return sources


# dv/known_failures.txt: "name: expect PATTERN: reason", PATTERN ending at the first ": "
KNOWN_LINE = re.compile(r"([A-Za-z0-9_.-]+): expect (.+?): (\S.*)")

# Lines that report a failed check: Verilator's and Poppy's $error and $fatal
# (without Verilator's closing $stop line), and the check scripts' FAIL lines
FAILURE_LINE = re.compile(r"^(\[\d+\] )?%(Error|Fatal)|^(ERROR|FATAL|FAIL|CHECK FAILED):")
CLOSING_LINE = re.compile(r"Verilog \$(stop|finish)$")


def read_known_failures(root):
    """Expected failure pattern of each listed test, and the lines that do not parse."""
    known, problems = {}, []
    path = root / "dv" / "known_failures.txt"
    if not path.exists():
        return known, problems
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        found = KNOWN_LINE.fullmatch(text)
        if not found:
            problems.append(f"dv/known_failures.txt:{number}: not 'name: expect PATTERN: reason'")
            continue
        try:
            known[found.group(1)] = re.compile(found.group(2))
        except re.error as error:
            problems.append(f"dv/known_failures.txt:{number}: bad pattern: {error}")
    return known, problems


def failure_lines(out_dir):
    lines = []
    for name in ("sim.log", "check.log"):
        path = Path(out_dir) / name
        if path.exists():
            for line in path.read_text(errors="replace").splitlines():
                line = line.strip()
                if FAILURE_LINE.search(line) and not CLOSING_LINE.search(line):
                    lines.append(line)
    return lines


def last_testbench_line(log_text, sim):
    for line in reversed(log_text.splitlines()):
        line = line.strip()
        if not line:
            continue
        if sim == "poppy" and line.startswith("poppy:"):
            continue
        if sim == "verilator" and line.startswith("- "):
            continue
        return line
    return ""


# CPU seconds of the steps this thread has run, children included; on a
# shared machine they say more than the wall-clock times
_cpu = threading.local()

# Process groups of the steps that are running, for a stop of the runner
_groups = set()
_groups_lock = threading.Lock()


def cpu_seconds():
    return getattr(_cpu, "seconds", 0.0)


def run_step(command, log_path, cwd, deadline):
    """Run one command into a log; returns the exit code or None on time-out."""
    if deadline - time.monotonic() <= 0:
        return None
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(str(word) for word in command) + "\n")
        log.flush()
        # Each step runs in a process group of its own, which a time-out kills
        # whole. Nothing below it starts a new group or session.
        process = subprocess.Popen([str(word) for word in command], cwd=cwd,
                                   stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, process_group=0)
        with _groups_lock:
            _groups.add(process.pid)
        timed_out = False
        while True:
            # A group leaves the set as its leader is reaped, so a stop never
            # signals a group number that may have been reused
            with _groups_lock:
                pid, status, usage = os.wait4(process.pid, os.WNOHANG)
                if pid:
                    _groups.discard(process.pid)
                    break
            if time.monotonic() >= deadline:
                os.killpg(process.pid, signal.SIGKILL)
                with _groups_lock:
                    pid, status, usage = os.wait4(process.pid, 0)
                    _groups.discard(process.pid)
                timed_out = True
                break
            time.sleep(0.05)
        process.returncode = os.waitstatus_to_exitcode(status)
        _cpu.seconds = cpu_seconds() + usage.ru_utime + usage.ru_stime
        return None if timed_out else process.returncode


def kill_steps_on_stop():
    """On SIGTERM, SIGINT or SIGHUP kill every running step's group and exit,
    since the steps' groups are not the runner's and would go on running."""
    def stop(signum, frame):
        with _groups_lock:
            for group in _groups:
                try:
                    os.killpg(group, signal.SIGKILL)
                except ProcessLookupError:
                    pass
            os._exit(128 + signum)

    for signum in (signal.SIGTERM, signal.SIGINT, signal.SIGHUP):
        signal.signal(signum, stop)


def poppy_command(root, test, threads, status_path, cache=None):
    command = ["poppy", "sim", "-F", root / test.filelist, "--top", test.top,
               "--seed", str(test.seed), "--threads", str(threads),
               "--build-threads", str(threads), "--status", status_path, "--status-ended"]
    if cache:
        command += ["--cache", cache]
    if test.randinit:
        command += [f"--two-state=random:{test.seed}", "--two-state-module", test.randinit]
    return command


def bench_size(root, filelist, seen=None):
    """Bytes of source that a file list names, nested lists included; the
    runners start the tests of the largest benches first, since they run longest."""
    seen = set() if seen is None else seen
    path = Path(root, filelist).resolve()
    if path in seen or not path.is_file():
        return 0
    seen.add(path)
    size = 0
    for raw in path.read_text().splitlines():
        words = re.sub(r"(//|#).*", "", raw).split()
        if len(words) == 2 and words[0] in ("-f", "-F"):
            size += bench_size(path.parent, words[1], seen)
        elif len(words) == 1 and words[0][0] not in "+-":
            source = path.parent / words[0]
            size += source.stat().st_size if source.is_file() else 0
    return size


# Line and branch coverage of the RTL in Verilator runs (make coverage)
COVERAGE = os.environ.get("ABQ_COVERAGE", "") == "1"

_verilator_lock = threading.Lock()
_verilator_builds = {}


def build_key(test):
    return f"{test.filelist}|{test.top}|{test.randinit}|{COVERAGE}"


def verilator_binary(root, test, out_root, threads, deadline):
    """Build the test's bench once per (filelist, top, randinit) and share it."""
    key = build_key(test)
    with _verilator_lock:
        entry = _verilator_builds.setdefault(key, {"lock": threading.Lock()})
    with entry["lock"]:
        if "result" not in entry:
            digest = hashlib.sha1(key.encode()).hexdigest()[:12]
            build_dir = out_root / "_verilator" / digest
            shutil.rmtree(build_dir, ignore_errors=True)
            build_dir.mkdir(parents=True)
            command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
                       "--top-module", test.top, "-F", root / test.filelist,
                       "-Mdir", build_dir, "-o", "sim", "--build-jobs", str(threads)]
            if test.randinit:
                command += ["--x-assign", "unique", "--x-initial", "unique"]
            if COVERAGE:
                command += ["--coverage-line", "--coverage-user", root / "tools" / "coverage.vlt"]
            code = run_step(command, build_dir / "build.log", build_dir, deadline)
            entry["result"] = (code, build_dir)
        return entry["result"]


def run_one(root, test, out_dir, timeout=DEFAULT_TIMEOUT, sim="poppy", threads=1, out_root=None,
            cache=None):
    """Run one test in out_dir; root is the tree whose rtl/ and dv/ are used.
    cache is the simulator's compile cache, which is shared by the tests of one tree."""
    start = time.monotonic()
    deadline = start + timeout
    cpu_start = cpu_seconds()

    def done(status, detail=""):
        log_path = Path(out_dir) / "sim.log"
        if status != "pass" and fresh and log_path.exists():
            for line in log_path.read_text(errors="replace").splitlines()[1:]:
                if re.search(r"error|fatal", line, re.IGNORECASE):
                    detail += f" | {line.strip()[:160]}"
                    break
        return Outcome(status, time.monotonic() - start, detail, cpu_seconds() - cpu_start)

    fresh = False
    if test.error:
        return done("error", f"{test.origin}: {test.error}")
    root = Path(root).resolve()
    out_dir = Path(out_dir).resolve()
    shutil.rmtree(out_dir, ignore_errors=True)
    out_dir.mkdir(parents=True)
    fresh = True
    if not (root / test.filelist).is_file():
        return done("error", f"missing file list {test.filelist}")

    plusargs = list(test.plusargs)
    model = root / "dv" / "model" / "abq_model.py"
    if test.case:
        case = root / "dv" / "tests" / "cases" / f"{test.case}.json"
        for needed in (model, case):
            if not needed.is_file():
                return done("error", f"missing {needed.relative_to(root)}")
        code = run_step([sys.executable, model, "gen", "--case", case, "--out", out_dir],
                        out_dir / "gen.log", root, deadline)
        if code is None:
            return done("timeout", "model gen")
        if code != 0:
            return done("error", f"model gen exit {code}")
        plusargs.append(f"+dir={out_dir}")
    elif test.check:
        plusargs.append(f"+dir={out_dir}")

    log_path = out_dir / "sim.log"
    ending = ""
    if sim == "poppy":
        status_path = out_dir / "sim.status"
        command = poppy_command(root, test, threads, status_path, cache) + plusargs
        code = run_step(command, log_path, out_dir, deadline)
        if code is None:
            return done("timeout", "simulation")
        status = status_path.read_text().split() if status_path.exists() else []
        if not status:
            return done("error", f"simulator exit {code}, no status")
        if status[0] == "refused":
            return done("build", "compile error")
        ending = status[2] if len(status) > 2 else ""
        if ending not in ("finish", "fatal"):
            return done("error", f"simulator exit {code}, ended by {ending or 'nothing'}")
    else:
        # The bench is built once and shared, so the wait for it is charged to
        # the build's own limit, not to whichever test asked for it first
        waited = time.monotonic()
        build_code, build_dir = verilator_binary(root, test, out_root or out_dir.parent,
                                                 threads, waited + BUILD_TIMEOUT)
        if build_code is None:
            return done("timeout", "verilator build")
        deadline += time.monotonic() - waited
        if build_code != 0:
            return done("build", f"see {build_dir / 'build.log'}")
        command = [build_dir / "sim", f"+verilator+seed+{test.seed}"]
        if test.randinit:
            command.append("+verilator+rand+reset+2")
        if COVERAGE:
            command.append(f"+verilator+coverage+file+{Path(out_dir).resolve() / 'coverage.dat'}")
        code = run_step(command + plusargs, log_path, out_dir, deadline)
        if code is None:
            return done("timeout", "simulation")
        if code not in (0, 1):
            return done("error", f"simulation crashed, exit {code}")

    if code != 0:
        cause = {"fatal": "$fatal", "finish": "$error or assertion"}.get(ending, "")
        return done("fail", f"simulator exit {code}" + (f", {cause}" if cause else ""))
    if last_testbench_line(log_path.read_text(errors="replace"), sim) != PASS_LINE:
        return done("fail", f"last line is not {PASS_LINE}")

    if test.case:
        code = run_step([sys.executable, model, "check", "--out", out_dir],
                        out_dir / "check.log", root, deadline)
        if code is None:
            return done("timeout", "model check")
        if code != 0:
            return done("fail", f"model check exit {code}")
    if test.check:
        script = root / test.check
        if not script.is_file():
            return done("error", f"missing {test.check}")
        code = run_step([sys.executable, script, "--out", out_dir],
                        out_dir / "check.log", root, deadline)
        if code is None:
            return done("timeout", "check script")
        if code != 0:
            return done("fail", f"check script exit {code}")
    return done("pass")


def select(tests, pattern):
    if not pattern:
        return tests
    if any(char in pattern for char in "*?["):
        return [test for test in tests if fnmatch.fnmatchcase(test.name, pattern)]
    return [test for test in tests if re.search(pattern, test.name)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--out", default="build/test", help="output folder")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=DEFAULT_TIMEOUT,
                        help="wall-clock seconds per test")
    parser.add_argument("--filter", default="", help="regular expression or glob on names")
    parser.add_argument("--sim", choices=("poppy", "verilator"), default="poppy")
    parser.add_argument("lists", nargs="*", help="tests.list files (default: dv/*/tests.list)")
    args = parser.parse_args()

    kill_steps_on_stop()
    root = Path(args.root).resolve()
    out_root = Path(args.out).resolve()
    tests = select(parse_lists(root, args.lists), args.filter)
    out_root.mkdir(parents=True, exist_ok=True)
    if not tests:
        print("no test found" + (f" matching {args.filter}" if args.filter else ""))
        (out_root / "summary.txt").write_text("0 passed, 1 failed\n")
        print("0 passed, 1 failed")
        return 1

    names = {}
    for test in tests:
        if test.name in names and not test.error:
            test.error = f"name also used at {names[test.name]}"
        names.setdefault(test.name, test.origin)
    known, problems = read_known_failures(root)
    if problems:
        print("\n".join(problems))
        (out_root / "summary.txt").write_text("0 passed, 1 failed\n")
        print("0 passed, 1 failed")
        return 1
    jobs = max(1, min(args.jobs, len(tests)))
    threads = max(1, args.jobs // jobs)

    counts = {"passed": 0, "failed": 0, "xfail": 0}
    cpu = []
    xpassed = []
    rows = []
    width = max(len(test.name) for test in tests)

    def report(test, outcome):
        passed = outcome.status == "pass"
        result = "PASS" if passed else "FAIL"
        if test.name in known and passed:
            result = "XPASS"
            xpassed.append(test.name)
        elif test.name in known:
            # Only a failed check whose every failure line is the expected one is XFAIL
            lines = failure_lines(out_root / test.name) if outcome.status == "fail" else []
            others = [line for line in lines if not known[test.name].search(line)]
            if lines and not others:
                result = "XFAIL"
            else:
                outcome.detail += " | not the expected failure" + (
                    f": {others[0][:160]}" if others else "")
        counts["passed" if passed else "xfail" if result == "XFAIL" else "failed"] += 1
        detail = "" if passed else f"  {outcome.status}: {outcome.detail}"
        print(f"{test.name:<{width}}  {result:<5}  {outcome.seconds:7.1f}s{detail}", flush=True)
        rows.append(f"{test.name}\t{result}\t{outcome.seconds:.1f}\t{test.origin}\t{outcome.cpu:.1f}")
        cpu.append(outcome.cpu)

    # One queue, largest bench first, since the top-level tests run longest:
    # under Verilator a bench's build and then its tests. A free worker takes
    # the first item in the queue that can start, a test only once its bench
    # is built, so the top-level tests go ahead of the smaller benches' builds
    # and no worker waits on a build. The simulator shares its compile cache
    # between the tests.
    sizes = {}
    for test in tests:
        if test.filelist not in sizes:
            sizes[test.filelist] = bench_size(root, test.filelist) if not test.error else 0
    tests.sort(key=lambda test: -sizes[test.filelist])
    cache = out_root / "_cache"
    if args.sim == "poppy":
        shutil.rmtree(cache, ignore_errors=True)
        cache.mkdir()
    benches = {}
    for test in tests:
        key = build_key(test) if args.sim == "verilator" and not test.error else ""
        benches.setdefault(key, []).append(test)
    # ("build", bench key) or (bench key, test)
    queue = []
    for key, group in benches.items():
        if key:
            queue.append(("build", key))
        queue += [(key, test) for test in group]
    built = {""}
    largest = max(sizes.values()) or 1

    build_cpu = []

    def build(first):
        start, cpu_start = time.monotonic(), cpu_seconds()
        # The largest bench's build is the longest, so it gets the most jobs
        build_threads = max(1, round(args.jobs * sizes[first.filelist] / largest))
        code, build_dir = verilator_binary(root, first, out_root, build_threads,
                                           start + BUILD_TIMEOUT)
        result = "built" if code == 0 else "timed out" if code is None else f"failed (exit {code})"
        build_cpu.append(cpu_seconds() - cpu_start)
        print(f"{first.top} ({first.filelist}{', randinit' if first.randinit else ''}) {result} "
              f"in {time.monotonic() - start:.1f}s, {build_cpu[-1]:.1f}s of CPU", flush=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {}

        def start_ready():
            position = 0
            while len(futures) < jobs and position < len(queue):
                kind, item = queue[position]
                if kind == "build":
                    futures[pool.submit(build, benches[item][0])] = queue.pop(position)
                elif kind in built:
                    futures[pool.submit(run_one, root, item, out_root / item.name, args.timeout,
                                        args.sim, threads, out_root, cache)] = queue.pop(position)
                else:
                    position += 1

        start_ready()
        while futures:
            finished, _ = concurrent.futures.wait(futures, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                kind, item = futures.pop(future)
                if kind == "build":
                    # A failed build is reported by each of its tests
                    if future.exception() is not None:
                        print(f"build of {item} raised {future.exception()!r}", flush=True)
                    built.add(item)
                    continue
                try:
                    outcome = future.result()
                except Exception as problem:  # a runner fault fails the test, never passes it
                    outcome = Outcome("error", 0.0, repr(problem))
                report(item, outcome)
            start_ready()
        if queue:
            raise SystemExit(f"{len(queue)} tests were never started")

    (out_root / "results.tsv").write_text("".join(row + "\n" for row in sorted(rows)))
    for name in xpassed:
        print(f"note: {name} passed but is listed in dv/known_failures.txt")
    print(f"CPU time: {sum(cpu):.0f}s in {len(cpu)} tests (longest {max(cpu, default=0):.0f}s)"
          + (f", {sum(build_cpu):.0f}s in {len(build_cpu)} builds" if build_cpu else ""))
    summary = f"{counts['passed']} passed, {counts['failed']} failed"
    if counts["xfail"]:
        summary += f", {counts['xfail']} xfail"
    (out_root / "summary.txt").write_text(summary + "\n")
    print(summary)
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
