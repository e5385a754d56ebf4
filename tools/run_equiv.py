#!/usr/bin/env python3
"""Prove a unit's routed netlist equal to its RTL with eqcheck."""

import argparse
import gzip
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run_tests import filelist_sources  # noqa: E402

# Cells of the layout with no logic: taps, fillers and decaps
PHYSICAL_CELL = re.compile(r"^\s*(TAPCELL|FILLER|DECAP)\w*\s+\S+\s*\(\s*\)\s*;\s*$")


def copy_netlist(source, target):
    kept = [line for line in source.read_text().splitlines(keepends=True)
            if not PHYSICAL_CELL.match(line)]
    target.write_text("".join(kept))


def stage_files(folder):
    """Verilog files that the stage list and the middle stages name."""
    names = set()
    for listing, kind, column in (("ladder.txt", "stage", 2), ("hints.lec", "middle", 2)):
        if (folder / listing).is_file():
            for line in (folder / listing).read_text().splitlines():
                fields = line.split()
                if len(fields) > column and fields[0] == kind:
                    names.add(fields[column])
    return sorted(folder / name for name in names if (folder / name).is_file())


def copy_library(source, folder):
    name = source.name[:-3] if source.name.endswith(".gz") else source.name
    target = folder / name
    opener = gzip.open if source.name.endswith(".gz") else open
    with opener(source, "rb") as reader, open(target, "wb") as writer:
        shutil.copyfileobj(reader, writer)
    return target


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--stages", type=Path, help="stages folder of the synthesis run")
    parser.add_argument("--lib", action="append", default=[], type=Path)
    parser.add_argument("--blackbox", action="append", default=[])
    parser.add_argument("--model", action="append", default=[], type=Path,
                        help="simulation model of a macro, read only for its ports")
    parser.add_argument("--clock", default="clk")
    parser.add_argument("--reset", help="reset input and its active value, as rst_n=0")
    parser.add_argument("--reset-cycles", type=int, default=2, help="clocks for which the reset is held")
    parser.add_argument("--unset-registers", choices=["fixed", "chosen_after_reset"], default="fixed",
                        help="what registers that the reset leaves unset may power up as")
    parser.add_argument("--budget", type=int, default=1800, help="wall-clock budget, s")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--filelist", type=Path, help="file list of the RTL that was synthesized")
    parser.add_argument("sources", nargs="*", type=Path)
    args = parser.parse_args()

    sources = list(args.sources)
    if args.filelist:
        if not args.filelist.is_file():
            print(f"{args.top}: error: no file list {args.filelist}")
            return 1
        sources += filelist_sources(args.filelist)
    if not sources:
        print(f"{args.top}: error: no RTL sources")
        return 1

    # eqcheck wants its inputs one folder below the one it runs in
    out = args.out.resolve()
    shutil.rmtree(out, ignore_errors=True)
    inputs = out / "in"
    (inputs / "libs").mkdir(parents=True)

    if not args.netlist.is_file():
        print(f"{args.top}: error: no routed netlist {args.netlist}")
        return 1
    copy_netlist(args.netlist, inputs / "net.v")
    libraries = [copy_library(lib, inputs / "libs") for lib in args.lib]

    # Reference of the RTL, read as synthesis reads it
    reference = ["gatesyn", "ref", "--top", args.top, "--names", "slang", "--unit-per-file",
                 "--no-translate-off", "--ignore-assertions", "--threads", str(args.threads),
                 "--findings", inputs / "findings.txt", "-o", inputs / "ref.v"]
    for lib in libraries:
        reference += ["--lib", lib]
    for box in args.blackbox:
        reference += ["--blackbox", box]
    reference += [source.resolve() for source in sources + args.model]
    with open(out / "ref.log", "w") as log:
        code = subprocess.run(reference, stdout=log, stderr=subprocess.STDOUT).returncode
    if code != 0:
        print(f"{args.top}: error: reference exit {code} (log {out / 'ref.log'})")
        return 1

    # The stages instantiate the macros too, so each gets the black boxes of
    # the reference; without them the checker leaves the whole ladder out.
    hints = []
    if args.stages:
        if not args.stages.is_dir():
            print(f"{args.top}: error: no stages folder {args.stages}")
            return 1
        shutil.copytree(args.stages, inputs / "stages")
        boxes = (inputs / "ref.v.boxes").read_text() if (inputs / "ref.v.boxes").is_file() else ""
        if "module" in boxes:
            for stage in stage_files(inputs / "stages"):
                with open(stage, "a") as writer:
                    writer.write("\n" + boxes)
        hints = ["in/stages"]

    def quoted(items):
        return "[" + ", ".join(f"'{item}'" for item in items) + "]"

    lib_names = [f"in/libs/{lib.name}" for lib in libraries]
    job = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(lib_names)}",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        f"clock: {quoted([args.clock])}",
        *([f"reset: {{{args.reset.split('=')[0]}: {args.reset.split('=')[1]}}}",
           f"reset_cycles: {args.reset_cycles}",
           f"unset_registers: {args.unset_registers}"] if args.reset else []),
        f"hints: {quoted(hints)}",
        f"budget_wall_s: {args.budget}",
        f"threads: {args.threads}",
        "report_json: report.json",
    ]
    (out / "job.yaml").write_text("\n".join(job) + "\n")

    start = time.monotonic()
    with open(out / "eqcheck.log", "w") as log:
        code = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=out,
                              stdout=log, stderr=subprocess.STDOUT).returncode
    seconds = time.monotonic() - start
    verdict = {0: "equivalent", 1: "NOT equivalent", 2: "no answer", 3: "netlist refused",
               4: "job refused", 5: "could not run"}.get(code, "unknown exit")
    print(f"{args.top}: eqcheck exit {code}, {verdict} in {seconds:.0f} s (log {out / 'eqcheck.log'})")

    # A pass says less under each key that lets something off, so name them
    for line in (out / "eqcheck.log").read_text(errors="replace").splitlines():
        for mark in ("Verdict:", "ladder left out"):
            if mark in line:
                print(f"{args.top}: {line[line.find(mark):][:600]}")
    return 0 if code == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
