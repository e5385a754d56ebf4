#!/usr/bin/env python3
"""Draw new mutants from the unit RTL and append them to mutants.tsv."""

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
UNIT_FOLDERS = ("tdc", "merge", "slot", "servo", "dma", "csr", "acq", "fsync", "stats", "gate", "sift", "decoy")
DEFAULT_GROUPS = "tdc merge slot,servo dma csr acq fsync,stats"

HEADER = """\
# Deliberate test bugs. Each row is applied, one at a time, to a copy of rtl/ and dv/
# by `make mutants`; the product itself never carries them. The named test must fail.
# A row leaves the table only if it does not build or its line is gone.
# id\tunit\tfile\tline\told\tnew\tkind\ttest
"""

SKIP_START = re.compile(
    r"^\s*(//|/\*|\*|`|\.|\)|logic\b|wire\b|reg\b|bit\b|int\b|integer\b|input\b|output\b|inout\b"
    r"|parameter\b|localparam\b|typedef\b|import\b|module\b|endmodule\b|interface\b|package\b"
    r"|genvar\b|function\b|endfunction\b|task\b|endtask\b|generate\b|endgenerate\b|enum\b"
    r"|struct\b|always_ff\b|always_comb\b|always\b|initial\b|begin\b|endcase\b|default\b"
    r"|for\b|bind\b|assert\b|assume\b|cover\b|property\b)")
CONTROL = re.compile(r"\b(if|case|casez|unique|priority)\b|state|valid|ready|enable|count")
NONBLOCKING = re.compile(r"^\s*[\w.\[\]:+\-' ]+?\s*<=")

# Fixed operator list: (name, pattern, replacement), tried on the text after any assignment target
OPERATORS = (
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("le_to_lt", r"(?<![<=!>])<=(?!=)", "<"),
    ("lt_to_le", r"(?<![<=])<(?![<=])", "<="),
    ("ge_to_gt", r"(?<![>=!<])>=", ">"),
    ("gt_to_ge", r"(?<![->=])>(?![>=])", ">="),
    ("add_to_sub", r"(?<![+])\+(?![+:=])", "-"),
    ("sub_to_add", r"(?<![-])-(?![-:>=])", "+"),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("bitand_to_bitor", r"(?<![&])&(?![&=])", "|"),
    ("bitor_to_bitand", r"(?<![|])\|(?![|=])", "&"),
    ("xor_to_and", r"\^", "&"),
    ("zero_to_one", r"1'b0\b", "1'b1"),
    ("one_to_zero", r"1'b1\b", "1'b0"),
    ("fill_zero_to_one", r"'0\b", "'1"),
)


def set_root(path):
    global ROOT
    ROOT = path


def random_source(seed, path):
    """A fixed byte stream from the seed, for shuf --random-source."""
    with open(path, "wb") as out:
        for block in range(1 << 14):
            out.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def candidate_lines(path):
    in_block = False
    for number, raw in enumerate(path.read_text().split("\n"), 1):
        if in_block:
            in_block = "*/" not in raw
            continue
        if raw.lstrip().startswith("/*"):
            in_block = "*/" not in raw
            continue
        code = strip_comment(raw)
        if not code.strip() or "\t" in raw or "$" in code or SKIP_START.match(code):
            continue
        yield number, raw


def depth(code, position):
    return code.count("(", 0, position) - code.count(")", 0, position)


def faults(line):
    """Every one-place change of the operator list and the extra rules, in a fixed order."""
    code = strip_comment(line)
    comment = line[len(code):]
    start = 0
    target = NONBLOCKING.match(code) or re.match(r"^\s*(assign\s+)?[\w.\[\]:+\-' ]+?\s*=(?!=)", code)
    if target:
        start = target.end()
    found = []
    for name, pattern, replacement in OPERATORS:
        for match in re.compile(pattern).finditer(code, start):
            # A <= outside parentheses may be an assignment, never a compare to mutate
            if name == "le_to_lt" and depth(code, match.start()) == 0:
                continue
            found.append((name, code[:match.start()] + replacement + code[match.end():] + comment))
            break
    literal = re.compile(r"\b(\d+)'d(\d+)\b|(?<!['\w])(\d+)(?![\w'])").search(code, start)
    if literal:
        if literal.group(2) is not None:
            text = f"{literal.group(1)}'d{int(literal.group(2)) + 1}"
        else:
            text = str(int(literal.group(3)) + 1)
        found.append(("constant_plus_one", code[:literal.start()] + text + code[literal.end():] + comment))
    condition = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$", code)
    if condition:
        found.append(("invert_condition",
                      f"{condition.group(1)}(!({condition.group(2)})){condition.group(3) or ''}" + comment))
    term = re.search(r"\s(\+|-|&|\||\^|&&|\|\|)\s+[\w.\[\]':]+(\s*;)$", code)
    if term and target:
        found.append(("drop_term", code[:term.start()] + term.group(2) + comment))
    return [(name, new) for name, new in found if new != line]


def file_lists_naming(path):
    """Units (dv folders) whose file lists name this RTL file, directly or through -F/-f."""
    units = []
    for listing in sorted(ROOT.glob("dv/*/*.f")):
        if path.resolve() in listed_files(listing, set()):
            units.append(listing.parent.name)
    return sorted(set(units))


def listed_files(listing, seen):
    files = set()
    if listing in seen or not listing.is_file():
        return files
    seen.add(listing)
    words = listing.read_text().split()
    for index, word in enumerate(words):
        if word.startswith(("//", "#")):
            continue
        if word in ("-F", "-f") and index + 1 < len(words):
            base = listing.parent if word == "-F" else ROOT
            files |= listed_files((base / words[index + 1]).resolve(), seen)
        elif word.endswith((".sv", ".v", ".svh")) and not word.startswith(("-", "+")):
            files.add((listing.parent / word).resolve())
    return files


def shortest_test(unit):
    listing = ROOT / "dv" / unit / "tests.list"
    if not listing.is_file():
        return None
    names = []
    for raw in listing.read_text().splitlines():
        text = raw.split("#", 1)[0].split()
        if text:
            names.append(text[0])
    seconds = {}
    results = ROOT / "build" / "test" / "results.tsv"
    if results.is_file():
        for raw in results.read_text().splitlines():
            cells = raw.split("\t")
            if len(cells) >= 3 and cells[1] == "PASS":
                seconds[cells[0]] = float(cells[2])
    timed = [name for name in names if name in seconds]
    if timed:
        return min(timed, key=lambda name: seconds[name])
    return names[0] if names else None


def shuffle(lines, count, source):
    if count <= 0 or not lines:
        return []
    result = subprocess.run(["shuf", f"--random-source={source}", "-n", str(count)],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split("\n")[:-1]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--per-group", type=int, default=4, help="mutants per group")
    parser.add_argument("--extra", type=int, default=2, help="more, spread by line count")
    parser.add_argument("--groups", default=DEFAULT_GROUPS,
                        help="groups of unit folders; a comma joins folders into one group")
    parser.add_argument("--root", default=str(ROOT), help="repository root")
    args = parser.parse_args()
    set_root(Path(args.root).resolve())
    table = ROOT / "dv" / "mutants" / "mutants.tsv"

    rows = table.read_text().split("\n") if table.exists() else []
    rows = [row for row in rows if row.strip()]
    taken, next_id = set(), 1
    for row in rows:
        cells = row.split("\t")
        if not row.startswith("#") and len(cells) > 3:
            taken.add((cells[2], cells[3]))
            next_id = max(next_id, int(cells[0].lstrip("m")) + 1)

    pools = {}
    for group in args.groups.split():
        for folder in group.split(","):
            if folder not in UNIT_FOLDERS:
                sys.exit(f"not a unit folder: {folder}")
            for path in sorted((ROOT / "rtl" / folder).glob("*.sv")):
                relative = path.relative_to(ROOT).as_posix()
                for number, line in candidate_lines(path):
                    if (relative, str(number)) in taken or not faults(line):
                        continue
                    kind = "control" if CONTROL.search(strip_comment(line)) else "data"
                    pools.setdefault(group, {}).setdefault(kind, []).append(f"{relative}:{number}")

    with tempfile.TemporaryDirectory() as scratch:
        source = Path(scratch) / "random"
        random_source(args.seed, source)
        picked = []
        for group in args.groups.split():
            kinds = pools.get(group, {})
            control = args.per_group - args.per_group // 2
            picked += shuffle(kinds.get("control", []), control, source)
            picked += shuffle(kinds.get("data", []), args.per_group - control, source)
        rest = sorted(set(place for kinds in pools.values() for lines in kinds.values()
                          for place in lines) - set(picked))
        picked += shuffle(rest, args.extra, source)

    new_rows = []
    for place in picked:
        relative, number = place.rsplit(":", 1)
        path = ROOT / relative
        line = path.read_text().split("\n")[int(number) - 1]
        options = faults(line)
        digest = hashlib.sha256(f"{args.seed}:{place}".encode()).digest()
        _, new = options[int.from_bytes(digest[:4], "big") % len(options)]
        kind = "control" if CONTROL.search(strip_comment(line)) else "data"
        stem = path.stem.removeprefix("abq_")
        units = sorted(file_lists_naming(path),
                       key=lambda unit: (unit != stem, unit != path.parent.name, unit))
        tests = [(unit, shortest_test(unit)) for unit in units]
        tests = [(unit, test) for unit, test in tests if test]
        if not tests:
            print(f"skipped {place}: no unit test list names {relative}")
            continue
        unit, test = tests[0]
        new_rows.append("\t".join((f"m{next_id:03d}", unit, relative, number, line, new, kind, test)))
        next_id += 1

    if not any(row.startswith("#") for row in rows):
        rows = HEADER.rstrip("\n").split("\n") + rows
    table.write_text("".join(row + "\n" for row in rows + new_rows))
    print(f"{len(new_rows)} mutants added to {table.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
