#!/usr/bin/env python3
"""Line and branch coverage of the RTL, measured with Verilator on the unit and top-level tests."""

import argparse
import fnmatch
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

TARGET_PERCENT = 90.0
RUN_TIMEOUT_S = 1200

VERILATOR_FLAGS = [
    "--cc",
    "--exe",
    "--main",
    "--timing",
    "--assert",
    "--coverage-line",
    "--coverage-user",
    "-Wno-lint",
    "-Wno-style",
    "-Wno-SYMRSVDWORD",
    "-Wno-ZERODLY",
    "--prefix",
    "Vtb",
    "-o",
    "Vtb",
]

# The top-level binaries are built at -O1, which compiles four times faster than Verilator's
# default -Os and simulates as fast. Unit tests run for seconds, so their binaries skip optimization.
CXX_OPT = {"top": "-O1", "unit": "-O0"}

# Fewer, larger C++ files save a fifth of the compile time of a top-level binary
VERILATOR_GROUPS = {"top": ["--output-groups", "16"], "unit": []}

# Verilator's run-time objects are compiled once and linked into every binary
RUNTIME_OBJECTS = ["verilated", "verilated_cov", "verilated_covergroup", "verilated_threads", "verilated_timing"]

# Without this Verilator stops at the first $error, and a failing test would leave no coverage
ERROR_LIMIT = 1000000

COVER_LINE = re.compile(r"^\[cov\] LLR TREADY low inside a packet (\d+) times, (\d+) accesses")


class Run:
    def __init__(self, kind, name, file_list, top, seed, plusargs):
        self.kind = kind
        self.name = name
        self.file_list = file_list
        self.top = top
        self.seed = seed
        self.plusargs = plusargs
        self.binary = f"{kind}_{name}" if kind == "unit" else f"{top}_{Path(file_list).stem}"
        self.status = None
        self.message = ""


# Test lists


def first_seed(folder):
    seeds = folder / "seeds"
    if seeds.exists():
        for line in seeds.read_text().splitlines():
            token = line.split("#")[0].strip()
            if token:
                return token
    return "1"


def collect_runs(root):
    runs = []
    for file_list in sorted(root.glob("dv/unit/*/tb.f")):
        name = file_list.parent.name
        runs.append(
            Run("unit", name, str(file_list.relative_to(root)), f"tb_{name}", first_seed(file_list.parent), [])
        )

    tests = root / "dv/top/tests.txt"
    if tests.exists():
        for line in tests.read_text().splitlines():
            fields = line.split("#")[0].split()
            if len(fields) < 4:
                continue
            runs.append(Run("top", fields[0], fields[1], fields[2], fields[3], fields[4:]))
    return runs


def read_known_failures(root):
    known = {}
    path = root / "dv/known_failures.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.strip().split(None, 1)
            if fields and not fields[0].startswith("#"):
                known[fields[0]] = fields[1] if len(fields) > 1 else ""
    return known


# Exclusions


class Exclusions:
    def __init__(self, path):
        self.files = []
        self.lines = defaultdict(set)
        self.tests = {}
        self.uncountable = ""
        reason_above = ""
        for number, raw in enumerate(path.read_text().splitlines(), start=1):
            text, _, reason = raw.partition("#")
            text = text.strip()
            if not text:
                reason_above = f"{reason_above} {reason.strip()}".strip() if raw.strip() else ""
                continue
            reason = reason.strip() or reason_above
            if not reason:
                sys.exit(f"{path}:{number}: exclusion without a reason")
            fields = text.split()
            if fields[0] == "file" and len(fields) == 2:
                self.files.append((fields[1], reason))
            elif fields[0] == "lines" and len(fields) == 3:
                first, _, last = fields[2].partition("-")
                self.lines[fields[1]].update(range(int(first), int(last or first) + 1))
            elif fields[0] == "test" and len(fields) == 2:
                self.tests[fields[1]] = reason
            elif fields == ["uncountable"]:
                self.uncountable = reason
            else:
                sys.exit(f"{path}:{number}: cannot read '{text}'")

    def file_excluded(self, name):
        return any(fnmatch.fnmatchcase(name, pattern) for pattern, _ in self.files)

    def verilator_config(self):
        # Only the RTL is instrumented
        lines = ["`verilator_config", 'coverage_off -file "*dv/*"']
        lines += [f'coverage_off -file "*{pattern}"' for pattern, _ in self.files]
        return "\n".join(lines) + "\n"


# Build and run through one make, so C++ compiles and test runs share one job limit


def write_if_changed(path, text):
    if not path.exists() or path.read_text() != text:
        path.write_text(text)


def make_quote(text):
    return shlex.quote(text).replace("$", "$$")


def verilate_rule(folder, command, config, binary):
    # A failed step leaves no stamp or binary and still succeeds for make, so every other
    # binary and run goes ahead and the report names what is missing
    stamp = folder / "verilated.stamp"
    flags = folder / "command"
    write_if_changed(flags, " ".join(command) + "\n")
    sources = sorted(depends_of(folder / "Vtb__ver.d"))
    if not all(Path(source).exists() for source in sources):
        stamp.unlink(missing_ok=True)
        sources = []
    return [
        f"{stamp}: {flags} {config} {' '.join(sources)}",
        f"\t@echo 'coverage: verilate {binary}'",
        f"\t@rm -f {stamp} {folder}/Vtb; {' '.join(make_quote(word) for word in command)} > {folder}/verilate.log 2>&1 "
        f"&& touch {stamp} || echo 'coverage: verilate {binary} FAILED, see {folder}/verilate.log'",
        "",
    ]


def depends_of(path):
    sources = set()
    if path.exists():
        for line in path.read_text().replace("\\\n", " ").splitlines():
            if ":" in line:
                sources.update(line.split(":", 1)[1].split())
    return sources


def write_makefile(build, runs, binaries, config):
    objcache = "ccache" if shutil.which("ccache") else ""
    lines = [".PHONY: all", "all: " + " ".join(f"{build}/run/{run.name}/exit" for run in runs), ""]
    verilator = ["verilator", *VERILATOR_FLAGS]

    # Run-time library, from a model built with the same options. The delay makes it a timing
    # model like every testbench, because that changes how the library is compiled.
    runtime = build / "runtime"
    runtime.mkdir(parents=True, exist_ok=True)
    write_if_changed(runtime / "coverage_runtime.sv", "module coverage_runtime;\n  initial #1 $finish;\nendmodule\n")
    library = (runtime / "libverilated.a").resolve()
    objects = " ".join(f"{name}.o" for name in RUNTIME_OBJECTS)
    command = [*verilator, "--Mdir", str(runtime), f"{runtime}/coverage_runtime.sv", "--top-module", "coverage_runtime"]
    lines += verilate_rule(runtime, command, config, "runtime")
    lines += [
        f"{library}: {runtime}/verilated.stamp",
        "\t@echo 'coverage: compile the run-time library'",
        f"\t@rm -f {library}; $(MAKE) -s -C {runtime} -f Vtb.mk OPT_GLOBAL=-O1 OBJCACHE={objcache} "
        f"VM_GLOBAL_FAST='{' '.join(RUNTIME_OBJECTS)}' {objects} > {runtime}/compile.log 2>&1 && "
        f"(cd {runtime} && ar rcs {library} {objects}) || "
        f"echo 'coverage: run-time library FAILED, see {runtime}/compile.log'",
        "",
    ]

    # Unit binaries wait for the top-level binaries, so the long top-level runs start early
    top_binaries = " ".join(
        str(build / "bin" / binary / "Vtb") for binary, (_, _, kind) in binaries.items() if kind == "top"
    )
    skip = "|".join(RUNTIME_OBJECTS)
    for binary, (file_list, top, kind) in binaries.items():
        folder = build / "bin" / binary
        folder.mkdir(parents=True, exist_ok=True)
        command = [*verilator, *VERILATOR_GROUPS[kind], "--Mdir", str(folder), str(config)]
        command += ["-f", file_list, "--top-module", top]
        lines += verilate_rule(folder, command, config, binary)
        after = f" | {top_binaries}" if kind == "unit" and top_binaries else ""

        # Objects and precompiled headers take about 200 MB a binary, so they go once it links
        lines += [
            f"{folder}/Vtb: {folder}/verilated.stamp {library}{after}",
            f"\t@rm -f {folder}/Vtb; [ -f {folder}/verilated.stamp ] || exit 0; echo 'coverage: compile {binary}'; "
            f"extra=$$(awk '/^VM_GLOBAL_(FAST|SLOW) /{{on=1; next}} on && /^ /{{print $$1; next}} {{on=0}}' "
            f"{folder}/Vtb_classes.mk | grep -vxE '{skip}' | tr '\\n' ' '); "
            f"$(MAKE) -s -C {folder} -f Vtb.mk OPT_FAST={CXX_OPT[kind]} OPT_GLOBAL={CXX_OPT[kind]} "
            f"OBJCACHE={objcache} VM_GLOBAL_FAST=\"$$extra\" VM_GLOBAL_SLOW= USER_LDLIBS={library} Vtb "
            f"> {folder}/compile.log 2>&1 || "
            f"{{ rm -f {folder}/Vtb; echo 'coverage: compile {binary} FAILED, see {folder}/compile.log'; }}; "
            f"rm -f {folder}/*.o {folder}/*.gch {folder}/*.a",
            "",
        ]

    for run in runs:
        folder = build / "run" / run.name
        binary = build / "bin" / run.binary / "Vtb"
        arguments = [
            f"+verilator+seed+{run.seed}",
            f"+verilator+error+limit+{ERROR_LIMIT}",
            f"+verilator+coverage+file+{folder}/coverage.dat",
            *run.plusargs,
        ]
        lines += [
            f"{folder}/exit: {binary}",
            f"\t@mkdir -p {folder}; [ -x {binary} ] || exit 0; status=0; "
            f"timeout --kill-after=10 {RUN_TIMEOUT_S} {binary} "
            f"{' '.join(make_quote(word) for word in arguments)} > {folder}/sim.log 2>&1 || status=$$?; "
            f"echo $$status > {folder}/exit; echo \"coverage: run {run.name} exit $$status\"",
            "",
        ]

    path = build / "runs.mk"
    path.write_text("\n".join(lines))
    return path


def read_run_times(build):
    times = {}
    path = build / "run_times.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            name, _, seconds = line.partition(" ")
            times[name] = float(seconds)
    return times


def order_runs(runs, build):
    # Long runs start first. A run's last time is the best guide, then its cycle limit.
    last = read_run_times(build)

    def weight(run):
        if run.name in last:
            return last[run.name]
        for word in run.plusargs:
            if word.startswith("+WATCHDOG="):
                return int(word.split("=", 1)[1]) / 10000.0
        return 60.0 if run.kind == "top" else 10.0

    return sorted(runs, key=lambda run: (run.kind != "top", -weight(run)))


# Results of each run


def first_error(log):
    if not log.exists():
        return "no log"
    for line in log.read_text(errors="replace").splitlines():
        if line.startswith("%Error") or line.startswith("%Fatal") or "Assertion failed" in line:
            return line.strip()[:200]
    return ""


def classify(run, build):
    folder = build / "run" / run.name
    binary = build / "bin" / run.binary
    if not (binary / "Vtb").exists():
        run.status = "BUILD"
        for log in ("verilate.log", "compile.log"):
            if (binary / log).exists():
                run.message = first_error(binary / log) or f"see {binary / log}"
                if not (binary / "verilated.stamp").exists():
                    break
        return
    exit_file = folder / "exit"
    code = int(exit_file.read_text().strip()) if exit_file.exists() else -1
    log = folder / "sim.log"
    text = log.read_text(errors="replace") if log.exists() else ""
    if not (folder / "coverage.dat").exists():
        run.status = "TIMEOUT" if code in (124, 137) else "INCOMPLETE"
        run.message = first_error(log) or f"exit {code}"
    elif code == 0 and "TEST PASSED" in text and "%Error" not in text:
        run.status = "PASS"
    else:
        run.status = "FAIL"
        run.message = first_error(log) or f"exit {code}, no TEST PASSED line"


# Coverage points


def parse_points(path):
    points = []
    record = re.compile(r"^C '(.*)' (\d+)$")
    for line in path.read_text(errors="replace").splitlines():
        match = record.match(line)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def expand_lines(spec, default):
    lines = set()
    for part in (spec or "").split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines or {default}


def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else "top"


def measure(points, exclusions, uncountable):
    """Source lines and branch arms of the RTL, each hit if any instance in any run reached it."""
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    kept = []
    for fields, count in points:
        name = fields.get("f", "")
        kind = fields.get("t", "")
        if kind not in ("line", "branch") or not name.startswith("rtl/") or exclusions.file_excluded(name):
            continue
        excluded_lines = exclusions.lines.get(name, set())
        line = int(fields.get("l", "0"))
        if (name, line, fields.get("n", ""), fields.get("o", "")) in uncountable:
            continue
        if kind == "line":
            covered = expand_lines(fields.get("S"), line) - excluded_lines
            if not covered:
                continue
            for number in covered:
                line_hits[(name, number)] = max(line_hits[(name, number)], count)
        else:
            if line in excluded_lines:
                continue
            key = (name, line, fields.get("n", ""), fields.get("o", ""))
            branch_hits[key] = max(branch_hits[key], count)
        kept.append((fields, count))
    return line_hits, branch_hits, kept


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def write_filtered(points, path):
    with path.open("w") as out:
        out.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            out.write(f"C '{key}' {count}\n")


def sources_of(build, binaries):
    sources = set()
    for binary in binaries:
        sources.update(depends_of(build / "bin" / binary / "Vtb__ver.d"))
    return {os.path.normpath(source) for source in sources}


def uncountable_points(build, binaries):
    """RTL arms that end in a return, whose counter Verilator declares but never increments."""
    insert = re.compile(
        r'__vlCoverInsert\((vlSelf|vlSymsp)->__Vcoverage \+ (\d+), first, \w+, "(rtl/[^"]+)", (\d+), (\d+), '
        r'"[^"]*", "[^"]*", "([^"]*)", "([^"]*)"'
    )
    increment = re.compile(r"(vlSelf|vlSymsp)->__Vcoverage\[(\d+)\]")
    live = set()
    declared = set()
    spans = {}
    for binary in binaries:
        counted = set()
        points = defaultdict(set)
        for source in (build / "bin" / binary).glob("*.cpp"):
            if "_vm_classes_" in source.name:
                continue
            owner = re.sub(r"(__\d+)?(__Slow)?\.cpp$", "", source.name)
            text = source.read_text(errors="replace")
            for scope, index, name, line, column, comment, span in insert.findall(text):
                key = (name, int(line), column, comment)
                points[key].add(("syms" if scope == "vlSymsp" else owner, index))
                if span:
                    numbers = [int(number) for number in re.findall(r"\d+", span)]
                    spans[key] = (min(numbers), max(numbers))
            for scope, index in increment.findall(text):
                counted.add(("syms" if scope == "vlSymsp" else owner, index))
        for key, counters in points.items():
            declared.add(key)
            if counters & counted:
                live.add(key)
    uncountable = set()
    for key in declared - live:
        text = Path(key[0]).read_text(errors="replace").splitlines()
        first, last = spans.get(key, (key[1], key[1]))
        if any("return" in line for line in text[first - 1 : last]):
            uncountable.add(key)
    return uncountable


# Report


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build", default="build/cov")
    parser.add_argument("--tests", help="comma-separated test names, for a quick partial run")
    parser.add_argument("--report-only", action="store_true", help="report the runs already in the build folder")
    args = parser.parse_args()

    start = time.time()
    root = Path(__file__).resolve().parent.parent
    os.chdir(root)
    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    exclusions = Exclusions(Path("cov/exclusions.txt"))
    known = read_known_failures(Path("."))

    runs = collect_runs(Path("."))
    left_out = [(run, exclusions.tests[run.name]) for run in runs if run.name in exclusions.tests]
    runs = [run for run in runs if run.name not in exclusions.tests]
    if args.tests:
        wanted = set(args.tests.split(","))
        runs = [run for run in runs if run.name in wanted]
    if not runs:
        print("coverage: no tests found")
        return 1
    runs = order_runs(runs, build)
    binaries = {run.binary: (run.file_list, run.top, run.kind) for run in runs}

    if not args.report_only:
        config = build / "coverage.vlt"
        write_if_changed(config, exclusions.verilator_config())
        for run in runs:
            shutil.rmtree(build / "run" / run.name, ignore_errors=True)
        makefile = write_makefile(build, runs, binaries, config)
        environment = {
            key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")
        }
        command = ["make", "--no-print-directory", "-k", "-j", str(args.jobs), "-f", str(makefile)]
        subprocess.run(command, env=environment)
        times = read_run_times(build)
        for run in runs:
            log = build / "run" / run.name / "sim.log"
            match = re.search(r"walltime ([0-9.]+) s", log.read_text(errors="replace")) if log.exists() else None
            if match:
                times[run.name] = float(match.group(1))
        (build / "run_times.txt").write_text("".join(f"{name} {seconds}\n" for name, seconds in sorted(times.items())))

    # Status of every run
    for run in runs:
        classify(run, build)
    print()
    print(f"{'test':<24} {'kind':<5} {'seed':>5}  status")
    for run in sorted(runs, key=lambda run: (run.kind, run.name)):
        note = ""
        if run.name in known:
            note = "  (known failure)" if run.status != "PASS" else "  (passes here, listed as a known failure)"
        print(f"{run.name:<24} {run.kind:<5} {run.seed:>5}  {run.status}{note}")
        if run.message:
            print(f"{'':<37}{run.message}")
    for run, reason in left_out:
        print(f"{run.name:<24} {run.kind:<5} {run.seed:>5}  LEFT OUT: {reason}")

    completed = [run for run in runs if run.status in ("PASS", "FAIL")]
    missing = [run for run in runs if run.status not in ("PASS", "FAIL")]
    skipped = [run for run in missing if run.name in known]
    broken = [run for run in missing if run.name not in known]
    for run in skipped:
        print(f"coverage: {run.name} cannot complete ({run.status}), left out as a known failure: {known[run.name]}")

    datafiles = [str(build / "run" / run.name / "coverage.dat") for run in completed]
    if not datafiles:
        print("coverage: no run left coverage data")
        return 1

    # Merge, keep the measured RTL points, annotate
    merged = build / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *datafiles], check=True)
    points = parse_points(merged)
    uncountable = set()
    if exclusions.uncountable:
        uncountable = {key for key in uncountable_points(build, binaries) if not exclusions.file_excluded(key[0])}
    with (build / "uncountable.txt").open("w") as out:
        for name, line, column, arm in sorted(uncountable):
            out.write(f"{name}:{line}:{column} {arm}\n")
    line_hits, branch_hits, kept = measure(points, exclusions, uncountable)
    rtl_data = build / "rtl.dat"
    write_filtered(kept, rtl_data)
    annotated = build / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    subprocess.run(
        ["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1", str(rtl_data)],
        check=True,
        stdout=subprocess.DEVNULL,
    )
    subprocess.run(["verilator_coverage", "--write-info", str(build / "rtl.info"), str(rtl_data)], check=True)

    # Figures per unit
    units = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in line_hits.items():
        units[unit_of(name)][0] += count > 0
        units[unit_of(name)][1] += 1
    for (name, *_), count in branch_hits.items():
        units[unit_of(name)][2] += count > 0
        units[unit_of(name)][3] += 1
    summary = [f"{'unit':<10} {'lines':>15} {'':>7} {'branches':>15} {'':>7}"]
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        figures = units[unit]
        total = [a + b for a, b in zip(total, figures)]
        summary.append(
            f"{unit:<10} {figures[0]:>7}/{figures[1]:<7} {percent(figures[0], figures[1]):6.1f}% "
            f"{figures[2]:>7}/{figures[3]:<7} {percent(figures[2], figures[3]):6.1f}%"
        )
    summary.append(
        f"{'total':<10} {total[0]:>7}/{total[1]:<7} {percent(total[0], total[1]):6.1f}% "
        f"{total[2]:>7}/{total[3]:<7} {percent(total[2], total[3]):6.1f}%"
    )

    # Points not reached, for the designers
    with (build / "missed.txt").open("w") as out:
        for name, number in sorted(key for key, count in line_hits.items() if count == 0):
            out.write(f"{name}:{number} line\n")
        for name, number, column, arm in sorted(key for key, count in branch_hits.items() if count == 0):
            out.write(f"{name}:{number}:{column} branch {arm}\n")

    # RTL that no coverage binary compiled
    compiled = sources_of(build, binaries)
    silent = []
    for path in sorted(Path("rtl").rglob("*.sv*")):
        name = str(path)
        if exclusions.file_excluded(name) or name in compiled:
            continue
        silent.append(name)
    measured_files = {name for name, _ in line_hits} | {key[0] for key in branch_hits}
    without_points = [
        str(path)
        for path in sorted(Path("rtl").rglob("*.sv*"))
        if str(path) in compiled and not exclusions.file_excluded(str(path)) and str(path) not in measured_files
    ]

    # Cover points of the test plan
    cover = []
    for fields, count in points:
        if fields.get("t") == "covergroup":
            group = fields.get("page", "").split("/")[-1].replace("__vlAnonCG_", "")
            cover.append((group, fields.get("h", "").split(".", 1)[-1], count))
    cover.sort()
    assertion_totals = defaultdict(int)
    for fields, count in points:
        if fields.get("t") == "user":
            assertion_totals[(fields.get("f", ""), fields.get("o", ""))] += count
    assertion_covers = sorted((name, label, count) for (name, label), count in assertion_totals.items())
    stalls = first_cycle = 0
    for run in completed:
        if run.kind != "top":
            continue
        for line in (build / "run" / run.name / "sim.log").read_text(errors="replace").splitlines():
            match = COVER_LINE.match(line)
            if match:
                stalls += int(match.group(1))
                first_cycle += int(match.group(2))

    lines_percent = percent(total[0], total[1])
    branches_percent = percent(total[2], total[3])
    unhit = [entry for entry in cover if entry[2] == 0]
    report = ["Line and branch coverage of the RTL (make coverage)", ""] + summary + [""]
    for label, value in (("line", lines_percent), ("branch", branches_percent)):
        verdict = ">=" if value >= TARGET_PERCENT else "<"
        report.append(f"{label} coverage {value:.1f}% {verdict} {TARGET_PERCENT:.0f}% target")
    report += ["", "Cover points of the test plan (hits over all runs)"]
    for group, point, count in cover:
        report.append(f"  {group:<10} {point:<40} {count:>8}")
    report.append(f"  {'monitor':<10} {'LLR TREADY low inside a packet':<40} {stalls:>8}")
    report.append(f"  {'reset test':<10} {'access in the first ready cycle':<40} {first_cycle:>8}")
    if stalls == 0:
        unhit.append(("monitor", "LLR TREADY low inside a packet", 0))
    if first_cycle == 0:
        unhit.append(("reset test", "access in the first ready cycle", 0))
    if not cover:
        report.append("  no covergroup points found in the coverage data")
    if uncountable:
        report += ["", f"{len(uncountable)} arms ending in a return are not counted, see {build}/uncountable.txt"]
    report += ["", "Assertion cover statements"]
    for name, label, count in assertion_covers:
        report.append(f"  {name}:{label} {count}")
    if without_points:
        report += ["", "RTL files with no line or branch point (packages, and modules that only connect instances):"]
        report += [f"  {name}" for name in without_points]
    if silent:
        report += ["", "RTL files that no coverage run compiled:"]
        report += [f"  {name}" for name in silent]

    problems = []
    if lines_percent < TARGET_PERCENT or branches_percent < TARGET_PERCENT:
        problems.append("coverage below the target")
    if unhit or not cover:
        problems.append(f"{len(unhit)} cover points not hit")
        report += ["", "Cover points not hit:"] + [f"  {group} {point}" for group, point, _ in unhit]
    if broken:
        problems.append(f"{len(broken)} runs left no coverage")
    if silent:
        problems.append(f"{len(silent)} RTL files not compiled")
    failures = [run for run in completed if run.status == "FAIL" and run.name not in known]
    if failures:
        report += ["", "Tests that fail under Verilator and are not known failures (coverage kept):"]
        report += [f"  {run.name}: {run.message}" for run in failures]

    report += [
        "",
        f"{len(completed)} runs measured, {len(missing)} without coverage, {len(left_out)} left out",
        f"annotated sources in {annotated}, missed points in {build}/missed.txt",
        f"wall time {time.time() - start:.0f} s",
    ]
    if problems:
        report.append("coverage FAILED: " + ", ".join(problems))
    else:
        report.append("coverage met")
    text = "\n".join(report) + "\n"
    (build / "summary.txt").write_text(text)
    print()
    print(text, end="")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
