#!/usr/bin/env python3
"""Apply each mutant of dv/mutants/mutants.tsv to a copy and run its test.

A survivor passes only if waivers.txt lists it and Yosys proves the mutated
module equivalent to the original. At most two of the table's first 30 rows,
the drawn set of the release, may be waived; rows drawn later for a feature
are waived only with that proof, and each such waiver is listed in the README."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

COLUMNS = ("id", "unit", "file", "line", "old", "new", "kind", "test")
MAX_WAIVERS = 2
RELEASE_ROWS = 30


def read_words(path):
    words = []
    for raw in path.read_text().splitlines():
        text = raw.split("#", 1)[0].strip()
        if text:
            words.append(text)
    return words


def read_table(path):
    rows, problems = [], []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        cells = raw.split("\t")
        if len(cells) != len(COLUMNS) or not cells[3].isdigit():
            problems.append(f"{path.name}:{number}: expected {len(COLUMNS)} tab-separated columns")
            continue
        rows.append(dict(zip(COLUMNS, cells)))
    return rows, problems


def read_waivers(path):
    waivers = {}
    if path.exists():
        for text in read_words(path):
            mutant, _, reason = text.partition(":")
            waivers[mutant.strip()] = reason.strip()
    return waivers


def prove_equivalent(root, copy, row, out_dir, timeout):
    """Prove the mutated module equal to the original, register by register.

    Yosys pairs the registers of both netlists and proves every pair's next
    state and every output equal by induction. Returns (proved, detail).
    """
    found = re.search(r"^module\s+(\w+)", (copy / row["file"]).read_text(), re.MULTILINE)
    if not found:
        return False, "no module in the mutated file"
    module = found.group(1)
    read = "read_slang --allow-toplevel-iface-ports --ignore-assertions -Wno-error=range-oob"
    lines = []
    for name, tree in (("gold", root), ("gate", copy)):
        # The RAM macros' models come too, so a unit with a macro elaborates
        sources = run_tests.filelist_sources(tree / "rtl" / "abq.f")
        sources += [source for source in run_tests.filelist_sources(tree / "rtl" / "abq_sim.f")
                    if source not in sources]
        lines += [f"{read} --top {module} " + " ".join(str(source) for source in sources),
                  f"prep -top {module}", f"rename {module} {name}", f"design -stash {name}"]
    lines += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
              "equiv_make gold gate equiv", "hierarchy -top equiv", "async2sync",
              "equiv_simple -seq 2", "equiv_induct", "equiv_status -assert"]
    script = out_dir / "equiv.ys"
    script.write_text("\n".join(lines) + "\n")
    try:
        result = subprocess.run(["yosys", "-q", "-l", str(out_dir / "equiv.log"), str(script)],
                                cwd=out_dir, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                                timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, "equivalence proof timed out"
    if result.returncode != 0:
        return False, f"equivalence not proved (see {out_dir / 'equiv.log'})"
    return True, "proved equivalent"


def run_mutant(root, row, out_dir, timeout, threads, waived=False):
    """Returns (result, detail); result is KILLED, SURVIVED, STALE, BUILD, TIMEOUT or ERROR."""
    shutil.rmtree(out_dir, ignore_errors=True)
    copy = out_dir / "tree"
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(root / folder, copy / folder, symlinks=True)

    target = copy / row["file"]
    if not target.is_file():
        return "STALE", f"{row['file']} is gone"
    lines = target.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != row["old"]:
        return "STALE", f"{row['file']}:{row['line']} no longer reads as the table says"
    lines[index] = row["new"]
    target.write_text("\n".join(lines))

    tests = [test for test in run_tests.parse_lists(copy) if test.name == row["test"]]
    if len(tests) != 1:
        return "ERROR", f"test {row['test']} found {len(tests)} times"
    outcome = run_tests.run_one(copy, tests[0], out_dir / "test", timeout, "poppy", threads)
    if outcome.status == "fail":
        return "KILLED", outcome.detail
    if outcome.status == "pass":
        if waived:
            proved, detail = prove_equivalent(root, copy, row, out_dir, timeout)
            return ("EQUIVALENT" if proved else "SURVIVED"), detail
        return "SURVIVED", ""
    return outcome.status.upper(), outcome.detail


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=run_tests.DEFAULT_TIMEOUT)
    parser.add_argument("--only", default="", help="run only the rows of these units or ids (comma-separated)")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    out_root = Path(args.out).resolve()
    folder = root / "dv" / "mutants"
    for needed in ("mutants.tsv", "units.txt"):
        if not (folder / needed).is_file():
            print(f"missing dv/mutants/{needed}")
            return 1
    rows, problems = read_table(folder / "mutants.tsv")
    units = set(read_words(folder / "units.txt"))
    waivers = read_waivers(folder / "waivers.txt")
    release_ids = {row["id"] for row in rows[:RELEASE_ROWS]}
    release_waivers = [mutant for mutant in waivers if mutant in release_ids]
    if len(release_waivers) > MAX_WAIVERS:
        problems.append(f"waivers.txt lists {len(release_waivers)} of the first {RELEASE_ROWS} rows, "
                        f"at most {MAX_WAIVERS} may be waived")
    for problem in problems:
        print(problem)

    selected = [row for row in rows if row["unit"] in units]
    skipped = len(rows) - len(selected)
    if args.only:
        wanted = set(args.only.split(","))
        selected = [row for row in selected if row["unit"] in wanted or row["id"] in wanted]
        skipped = len(rows) - len(selected)
    jobs = max(1, min(args.jobs, len(selected) or 1))
    threads = max(1, args.jobs // jobs)
    counts = {}
    failed = bool(problems)

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_mutant, root, row, out_root / row["id"], args.timeout,
                               threads, row["id"] in waivers): row for row in selected}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            try:
                result, detail = future.result()
            except Exception as problem:  # a runner fault is never a kill
                result, detail = "ERROR", repr(problem)
            if result == "EQUIVALENT":
                result, detail = "WAIVED", f"{detail}: {waivers[row['id']]}"
            if result not in ("KILLED", "WAIVED"):
                failed = True
            counts[result] = counts.get(result, 0) + 1
            where = f"{row['file']}:{row['line']}"
            print(f"{row['id']:<6} {result:<8} {row['unit']:<10} {where:<40} {row['test']}"
                  + (f"  ({detail})" if detail else ""), flush=True)

    order = ("KILLED", "SURVIVED", "WAIVED", "STALE", "BUILD", "TIMEOUT", "ERROR")
    summary = ", ".join(f"{counts.get(key, 0)} {key.lower()}" for key in order if counts.get(key)
                        or key in ("KILLED", "SURVIVED"))
    print(f"mutants: {summary}; {skipped} not run (unit not in units.txt, or left out by --only)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
