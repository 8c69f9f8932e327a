#!/usr/bin/env python3
"""Applies each mutant of the listed units to its own copy of the tree and runs the test named for it."""

import argparse
import concurrent.futures
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = TABLE.parent / "waivers.tsv"
KNOWN = TABLE.parent / "known_survivors.tsv"
PROOFS = TABLE.parent / "proofs.tsv"
UNITS = ROOT / "dv" / "mutants" / "units.txt"
WORK = ROOT / "build" / "mutants"
HEADER = ["id", "unit", "file", "line", "old", "new", "test", "origin"]


def read_rows():
    # A drawn row has no origin, so its last column may be left out
    rows = []
    for line in TABLE.read_text().splitlines()[1:]:
        if not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) not in (len(HEADER) - 1, len(HEADER)):
            raise SystemExit(f"mutants.tsv: row {fields[0]} has {len(fields)} columns")
        row = dict(zip(HEADER, fields))
        row.setdefault("origin", "")
        rows.append(row)
    return rows


def apply_mutant(row, tree):
    path = tree / row["file"]
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))
    return True


def run_mutant(row, args):
    tree = WORK / row["id"]
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    for folder in ("rtl", "dv", "tools", "formal", "cov"):
        shutil.copytree(ROOT / folder, tree / folder)
    shutil.copy(ROOT / "Makefile", tree / "Makefile")
    if not apply_mutant(row, tree):
        shutil.rmtree(tree, ignore_errors=True)
        return row, "STALE"
    subprocess.run(
        # BUILD is named, because a BUILD given to the outer make reaches this one through MAKEFLAGS
        ["make", "-C", str(tree), "test", f"TEST={row['test']}", "JOBS=1", f"TEST_TIMEOUT={args.timeout}",
         f"BUILD={tree / 'build'}"],
        stdout=subprocess.DEVNULL,
        stderr=subprocess.DEVNULL,
    )
    results = {path.read_text().strip() for path in (tree / "build" / "test" / row["test"]).glob("seed*/result")}
    # Each copy holds a full build, so it goes once its results are read
    shutil.rmtree(tree, ignore_errors=True)
    for status, outcome in (("FAIL", "KILLED"), ("TIMEOUT", "TIMEOUT"), ("BUILD", "BUILD ERROR"), ("PASS", "SURVIVED")):
        if status in results:
            if outcome == "SURVIVED" and row["id"] in args.proofs:
                return row, run_proof(row, args)
            return row, outcome
    return row, "BUILD ERROR"


def run_proof(row, args):
    """Runs the row's equivalence proof in this run. Only a proof that ran and passed counts."""
    work = WORK / f"{row['id']}-proof"
    shutil.rmtree(work, ignore_errors=True)
    target = args.proofs[row["id"]]["target"].split()
    subprocess.run(
        ["make", "-C", str(ROOT), *target, f"BUILD={work}"],
        stdout=subprocess.DEVNULL,
        stderr=subprocess.DEVNULL,
    )
    result = work / "mutant_proofs" / f"{row['id']}.result"
    verdict = result.read_text().split()[0] if result.is_file() else "ERROR"
    shutil.rmtree(work, ignore_errors=True)
    return "PROVED" if verdict == "PASS" else f"PROOF {verdict}"


def read_reasons(path):
    reasons = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            if not line.strip() or line.startswith("#"):
                continue
            mutant, reason = line.split("\t", 1)
            if not reason.strip():
                raise SystemExit(f"{path.name}: {mutant} has no reason")
            reasons[mutant] = reason.strip()
    return reasons


def read_waivers():
    """Survivors waived with a written reason, at most two in the whole table."""
    waivers = read_reasons(WAIVERS)
    if len(waivers) > 2:
        raise SystemExit("more than two mutants waived")
    return waivers


def read_proofs():
    """Rows with an equivalence proof: id, kind of proof and the make target that runs it."""
    proofs = {}
    if PROOFS.is_file():
        for line in PROOFS.read_text().splitlines():
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 3 or not all(field.strip() for field in fields):
                raise SystemExit(f"{PROOFS.name}: cannot read the line {line!r}")
            proofs[fields[0]] = {"kind": fields[1].strip(), "target": fields[2].strip()}
    return proofs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock limit per test run, seconds")
    parser.add_argument("--ids", help="comma-separated row ids to run instead of the whole table")
    args = parser.parse_args()

    if not TABLE.is_file() or not UNITS.is_file():
        print("dv/mutants/mutants.tsv or dv/mutants/units.txt is missing")
        print("0 passed, 1 failed")
        return 1
    units = {line.split("#", 1)[0].strip() for line in UNITS.read_text().splitlines()} - {""}
    rows = [row for row in read_rows() if row["unit"] in units]
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("no mutants for the units in dv/mutants/units.txt")
        print("0 passed, 1 failed")
        return 1

    waivers = read_waivers()
    known = read_reasons(KNOWN)
    args.proofs = read_proofs()
    for mutant in args.proofs:
        if mutant in waivers or mutant in known:
            raise SystemExit(f"{mutant} is listed with a proof and as a waiver or known survivor")
    counts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for row, outcome in pool.map(lambda row: run_mutant(row, args), rows):
            if outcome == "SURVIVED" and row["id"] in waivers:
                outcome = "WAIVED"
            elif outcome == "SURVIVED" and row["id"] in known:
                outcome = "KNOWN"
            counts[outcome] = counts.get(outcome, 0) + 1
            origin = f" [from {row['origin']}]" if row["origin"] else ""
            print(f"{outcome:<12} {row['id']}{origin} {row['file']}:{row['line']} ({row['test']}) {row['new']}")
            sys.stdout.flush()

    killed = counts.get("KILLED", 0)
    proved = counts.get("PROVED", 0)
    waived = counts.get("WAIVED", 0)
    known_survivors = counts.get("KNOWN", 0)
    proofs_failed = sum(count for outcome, count in counts.items() if outcome.startswith("PROOF "))
    not_killed = len(rows) - killed - proved - waived - known_survivors
    print(
        f"{killed} killed, {proved} proved, {counts.get('SURVIVED', 0)} survived, {proofs_failed} proofs not passed, "
        f"{counts.get('BUILD ERROR', 0)} build errors, {counts.get('TIMEOUT', 0)} timed out, "
        f"{counts.get('STALE', 0)} stale, {waived} waived, {known_survivors} known survivors not counted"
    )
    print(f"{killed + proved + waived} passed, {not_killed} failed")
    return 1 if not_killed else 0


if __name__ == "__main__":
    sys.exit(main())
