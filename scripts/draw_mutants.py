#!/usr/bin/env python3
"""Draws N one-line faults in a unit's RTL and appends them to dv/mutants/mutants.tsv."""

import argparse
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
HEADER = ["id", "unit", "file", "line", "old", "new", "test"]

SKIP_START = re.compile(
    r"^(//|/\*|\*|`|import\b|module\b|endmodule\b|package\b|endpackage\b|function\b|endfunction\b|"
    r"task\b|endtask\b|typedef\b|localparam\b|parameter\b|input\b|output\b|inout\b|logic\b|wire\b|"
    r"reg\b|int\b|genvar\b|bit\b|begin\b|end\b|else\s*begin\b|endcase\b|endgenerate\b|default:\s*;|\)|\()"
)
DECLARATION = re.compile(r"^\s*(blx_\w+_t|blx_\w+_e|\w+_t)\s+[\w\[\]: -]+;")
CONTROL = re.compile(r"\b(if|case|state|valid|ready|enable|en|count)\b|_valid|_ready|_en\b|_count")

# Fault operators, tried in order from a per-line starting point: (name, pattern, replacement)
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("lt_to_le", r"(?<![<=!>])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![->=])>(?![>=])", ">="),
    ("plus_to_minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus_to_plus", r"(?<=\s)-(?=\s)", "+"),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("bitand_to_bitor", r"(?<=\s)&(?=\s)", "|"),
    ("invert_condition", r"\bif \((.*)\)(?= begin|$)", r"if (!(\1))"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("constant_plus_one", r"(?<![\w'.])(\d+)(?![\w'.])", None),
    ("swap_ternary", r"\? ([^:?]+) : ([^;:?]+);", r"? \2 : \1;"),
    ("drop_reset_value", r"<= '0;", "<= '1;"),
]


def unit_files(unit):
    folder = ROOT / "rtl" / unit
    files = []
    for path in sorted(folder.glob("*.sv")):
        if path.name.endswith(("_checker.sv", "_bind.sv", "_pkg.sv")):
            continue
        files.append(path)
    return files


def logic_line(text):
    stripped = text.strip()
    if not stripped or SKIP_START.match(stripped) or DECLARATION.match(stripped):
        return False
    if stripped.startswith(".") or stripped.endswith(","):
        return False
    return True


def mutate(text, start):
    for offset in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(start + offset) % len(OPERATORS)]
        match = re.search(pattern, text)
        if not match:
            continue
        if name == "constant_plus_one":
            value = int(match.group(1))
            new = text[: match.start()] + str(value + 1) + text[match.end() :]
        else:
            new = text[: match.start()] + match.expand(replacement) + text[match.end() :]
        if new != text:
            return name, new
    return None, None


def default_test(unit, path):
    stem = path.stem[len("blx_") :] if path.stem.startswith("blx_") else path.stem
    for name in (f"{unit}_{stem}", stem, unit):
        if (ROOT / "dv" / "unit" / name / "tb.f").is_file():
            return name
    return None


def changed_lines(relative, revision):
    # Line numbers of the work tree's file that differ from the revision, from git's hunk headers
    result = subprocess.run(
        ["git", "diff", "-U0", revision, "--", relative],
        cwd=ROOT,
        capture_output=True,
        text=True,
        check=True,
    )
    lines = set()
    if not result.stdout:
        if subprocess.run(["git", "cat-file", "-e", f"{revision}:{relative}"], cwd=ROOT).returncode != 0:
            return set(range(1, len((ROOT / relative).read_text().splitlines()) + 1))
        return lines
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        first = int(match.group(1))
        count = int(match.group(2)) if match.group(2) is not None else 1
        lines.update(range(first, first + count))
    return lines


def read_table():
    if not TABLE.is_file():
        return []
    rows = []
    for line in TABLE.read_text().splitlines()[1:]:
        if line.strip():
            rows.append(dict(zip(HEADER, line.split("\t"))))
    return rows


def random_source(unit, draw):
    # shuf reads its randomness from this file, so a draw is the same on every machine
    stream = bytearray()
    block = f"bellatrix-mutants/{unit}/{draw}".encode()
    while len(stream) < 1 << 16:
        block = hashlib.sha256(block).digest()
        stream += block
    handle = tempfile.NamedTemporaryFile(delete=False)
    handle.write(stream)
    handle.close()
    return handle.name


def shuffle_pick(candidates, count, source):
    if count <= 0 or not candidates:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(candidates) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit", help="folder under rtl/, such as common or sched")
    parser.add_argument("count", type=int)
    parser.add_argument("--test", help="test that should catch the faults, where no default fits")
    parser.add_argument("--changed-since", metavar="REV", help="draw only lines changed since this git revision")
    args = parser.parse_args()

    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    control = []
    other = []
    for path in unit_files(args.unit):
        relative = str(path.relative_to(ROOT))
        changed = changed_lines(relative, args.changed_since) if args.changed_since else None
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if (relative, str(number)) in taken or not logic_line(text):
                continue
            if changed is not None and number not in changed:
                continue
            if mutate(text, 0)[0] is None:
                continue
            key = f"{relative}:{number}"
            (control if CONTROL.search(text) else other).append(key)
    if not control and not other:
        print(f"no candidate lines in rtl/{args.unit}", file=sys.stderr)
        return 1

    source = random_source(args.unit, len(rows))
    control_count = (args.count + 1) // 2
    picked = shuffle_pick(control, min(control_count, len(control)), source)
    picked += shuffle_pick(other, args.count - len(picked), source)
    pathlib.Path(source).unlink()

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    new_rows = []
    for key in picked:
        relative, number = key.rsplit(":", 1)
        path = ROOT / relative
        text = path.read_text().splitlines()[int(number) - 1]
        start = int(hashlib.sha256(key.encode()).hexdigest(), 16) % len(OPERATORS)
        _, mutated = mutate(text, start)
        test = args.test or default_test(args.unit, path)
        if test is None:
            print(f"no test found for {relative}, give --test", file=sys.stderr)
            return 1
        new_rows.append([f"M{next_id:03d}", args.unit, relative, number, text.strip(), mutated.strip(), test])
        next_id += 1

    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "a") as handle:
        if not rows and TABLE.stat().st_size == 0:
            handle.write("\t".join(HEADER) + "\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
            print("\t".join(row))
    return 0


if __name__ == "__main__":
    sys.exit(main())
