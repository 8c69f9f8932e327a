#!/usr/bin/env python3
"""Line and branch coverage of the RTL over the unit and top-level tests, built and run under
Verilator, merged and reported by verilator_coverage."""

import argparse
import fnmatch
import os
import re
import shlex
import subprocess
import sys
from pathlib import Path

TARGET_PERCENT = 90.0
RUN_TIMEOUT_S = 1200
VERILATOR = [
    "verilator", "--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "-Wno-lint", "-Wno-style", "-Wno-SYMRSVDWORD", "-Wno-ZERODLY", "--prefix", "Vtb", "-o", "Vtb", "--build",
    "--build-jobs", "1",
]
# Top-level models compile four times faster at -O1 than at Verilator's -Os and run as fast. Their
# run-once code goes at -O0, because the coverage set-up is one function of several megabytes that
# took over half an hour at -O1 and under a minute at -O0.
OPTIMIZE = {"top": ["--output-groups", "16", "-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"],
            "unit": ["-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]}
# Without this a run stops at its first $error and leaves no coverage
ERROR_LIMIT = 1000000
MONITORS = re.compile(r"^\[cov\] LLR TREADY low inside a packet (\d+) times, (\d+) accesses")
RECORD = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    sys.exit(f"coverage: {message}")


def read_exclusions(path):
    """File and line patterns become a Verilator configuration, tests are left out."""
    config = ["`verilator_config", 'coverage_off -file "*dv/*"']
    patterns = []
    tests = {}
    known_points = {}
    reason_above = ""
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text, _, reason = raw.partition("#")
        fields = text.split()
        if not fields:
            reason_above = f"{reason_above} {reason.strip()}".strip() if raw.strip() else ""
            continue
        if not (reason.strip() or reason_above):
            fail(f"{path}:{number}: exclusion without a reason")
        if fields[0] == "file" and len(fields) == 2:
            if not any(fnmatch.fnmatchcase(str(name), fields[1]) for name in Path(".").glob("rtl/**/*")):
                fail(f"{path}:{number}: no file matches {fields[1]}")
            config.append(f'coverage_off -file "*{fields[1]}"')
            patterns.append(fields[1])
        elif fields[0] == "lines" and len(fields) == 3 and Path(fields[1]).is_file():
            config.append(f'coverage_off -file "*{fields[1]}" -lines {fields[2]}')
        elif fields[0] == "test" and len(fields) == 2:
            tests[fields[1]] = reason.strip() or reason_above
        elif fields[0] == "cover" and len(fields) == 3:
            known_points[(fields[1], fields[2])] = reason.strip() or reason_above
        else:
            fail(f"{path}:{number}: cannot read '{text.strip()}'")
    return "\n".join(config) + "\n", patterns, tests, known_points


def collect_runs():
    """(name, kind, file list, top, seed, plusargs) of every unit test and top-level line."""
    runs = []
    for file_list in sorted(Path("dv/unit").glob("*/tb.f")):
        seeds = file_list.parent / "seeds"
        lines = seeds.read_text().splitlines() if seeds.exists() else []
        words = [line.split("#")[0].split() for line in lines]
        first = next((line[0] for line in words if line), "1")
        runs.append((file_list.parent.name, "unit", str(file_list), f"tb_{file_list.parent.name}", first, []))
    for line in Path("dv/top/tests.txt").read_text().splitlines():
        fields = line.split("#")[0].split()
        if fields:
            if len(fields) < 4:
                fail(f"dv/top/tests.txt: cannot read '{line}'")
            # A random initial state is the simulator's own option, so Verilator runs from its own
            plusargs = [word for word in fields[4:] if not word.startswith("random-init:")]
            runs.append((fields[0], "top", fields[1], fields[2], fields[3], plusargs))
    return runs


def sources_of(binary):
    depend = binary / "Vtb__ver.d"
    return depend.read_text().replace("\\\n", " ").split(":", 1)[1].split() if depend.exists() else []


def write_makefile(build, runs, config):
    """One rule per binary (a file list and its top) and one per run, so make shares the jobs. A
    binary is rebuilt when a source named in Verilator's dependency file or its command changed."""
    rules = [".PHONY: all", "all: " + " ".join(f"{build}/run/{name}/exit" for name, *_ in runs), ""]
    binaries = set()
    for name, kind, file_list, top, seed, plusargs in runs:
        binary = build / "bin" / (name if kind == "unit" else f"{top}_{Path(file_list).stem}")
        if binary not in binaries:
            binaries.add(binary)
            binary.mkdir(parents=True, exist_ok=True)
            command = shlex.join([*VERILATOR, *OPTIMIZE[kind], "--Mdir", str(binary), str(config), "-f", file_list,
                                  "--top-module", top])
            stamp = binary / "command"
            if not stamp.exists() or stamp.read_text() != command + "\n":
                stamp.write_text(command + "\n")
            sources = sources_of(binary)
            sources = sources if all(Path(source).exists() for source in sources) else []
            # Objects and precompiled headers take about 200 MB a binary, so they go once it links
            rules += [f"{binary}/Vtb: {stamp} {' '.join(sources)}",
                      f"\t@echo 'coverage: build {binary}'; rm -f {binary}/Vtb; {command} > {binary}.log 2>&1 "
                      f"|| echo 'coverage: build {binary} FAILED, see {binary}.log'; "
                      f"rm -f {binary}/*.o {binary}/*.gch {binary}/*.a", ""]
        folder = build / "run" / name
        arguments = [f"+verilator+seed+{seed}", f"+verilator+error+limit+{ERROR_LIMIT}",
                     f"+verilator+coverage+file+{folder}/coverage.dat", *plusargs]
        rules += [f"{folder}/exit: {binary}/Vtb",
                  f"\t@mkdir -p {folder}; status=0; timeout --kill-after=10 {RUN_TIMEOUT_S} {binary}/Vtb "
                  f"{' '.join(arguments)} > {folder}/sim.log 2>&1 || status=$$?; echo $$status > {folder}/exit; "
                  f"echo \"coverage: run {name} exit $$status\"", ""]
    (build / "runs.mk").write_text("\n".join(rules))


def instance_free(dat, out):
    """The RTL's line and branch points without their instance and parameter names, so that
    verilator_coverage merges the points of one source line or arm over every instance."""
    lines = []
    for fields, count in points_of(dat):
        if fields.get("t") in ("line", "branch") and fields.get("f", "").startswith("rtl/"):
            fields.pop("h", None)
            fields["page"] = re.sub(r"__[^/]*$", "", fields.get("page", ""))
            lines.append("C '" + "".join(f"\x01{key}\x02{value}" for key, value in fields.items()) + f"' {count}")
    out.write_text("# SystemC::Coverage-3\n" + "\n".join(lines) + "\n")


def points_of(dat):
    """The fields and count of every record of a coverage data file."""
    points = []
    for line in dat.read_text(errors="replace").splitlines():
        match = RECORD.match(line)
        items = [item.split("\x02", 1) for item in match.group(1).split("\x01") if item] if match else []
        if match and all(len(item) == 2 for item in items):
            points.append((dict(items), int(match.group(2))))
        elif match or not line.startswith("#"):
            fail(f"{dat}: cannot read '{line[:80]}'")
    return points


def line_figures(info):
    """Source lines of the line points, each hit if a point that spans it ran, from the lcov file
    that verilator_coverage writes."""
    hit = total = 0
    missed = []
    source = ""
    for line in info.read_text().splitlines():
        key, _, value = line.partition(":")
        if key == "SF":
            source = value
        elif key == "DA":
            number, count = value.split(",")[:2]
            hit += int(count) > 0
            total += 1
            if int(count) == 0:
                missed.append(f"{source}:{number} line")
        elif key not in ("TN", "BRDA", "BRF", "BRH", "end_of_record"):
            fail(f"{info}: cannot read '{line}'")
    return hit, total, missed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build", default="build/cov")
    parser.add_argument("--tests", help="comma-separated test names, for a quick partial run that cannot pass")
    args = parser.parse_args()
    os.chdir(Path(__file__).resolve().parent.parent)
    build = Path(args.build)
    (build / "run").mkdir(parents=True, exist_ok=True)

    problems = []
    config_text, excluded, left_out, known_points = read_exclusions(Path("cov/exclusions.txt"))
    # Rewritten only when it changes, because every binary depends on it
    config = build / "coverage.vlt"
    if not config.exists() or config.read_text() != config_text:
        config.write_text(config_text)
    # Top-level runs are the longest, so they start first
    runs = sorted((run for run in collect_runs() if run[0] not in left_out), key=lambda run: run[1] != "top")
    if args.tests:
        runs = [run for run in runs if run[0] in args.tests.split(",")]
        problems.append("a partial run, --tests")
    for name, *_ in runs:
        for stale in ("exit", "coverage.dat"):
            (build / "run" / name / stale).unlink(missing_ok=True)
    write_makefile(build, runs, config.resolve())
    environment = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    subprocess.run(["make", "--no-print-directory", "-k", "-j", str(args.jobs), "-f", str(build / "runs.mk")],
                   env=environment)

    # Every run must leave its data, and a test that fails here is reported beside the figures
    known = {line.split()[0] for line in Path("dv/known_failures.txt").read_text().splitlines()
             if line.split() and not line.startswith("#")}
    data = []
    stalls = first_cycle = 0
    print(f"\n{'test':<24} status")
    for name, kind, *_ in runs:
        folder = build / "run" / name
        log = (folder / "sim.log").read_text(errors="replace") if (folder / "sim.log").exists() else ""
        if not (folder / "coverage.dat").exists():
            status = "NO DATA"
            problems.append(f"{name} left no coverage")
        elif (folder / "exit").exists() and (folder / "exit").read_text().strip() == "0" and "TEST PASSED" in log \
                and "%Error" not in log:
            status = "PASS"
            data.append(str(folder / "coverage.dat"))
        else:
            status = "FAIL" + (" (known failure)" if name in known else "")
            data.append(str(folder / "coverage.dat"))
            if name not in known:
                problems.append(f"{name} fails under Verilator")
        for match in (MONITORS.match(line) for line in log.splitlines()):
            if match and kind == "top":
                stalls += int(match.group(1))
                first_cycle += int(match.group(2))
        print(f"{name:<24} {status}")
    for name, reason in left_out.items():
        print(f"{name:<24} LEFT OUT: {reason}")
    if not data:
        fail("no run left coverage data")

    # Merge, merge again over instances, and report
    merged = build / "merged.dat"
    rtl = build / "rtl.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *data], check=True)
    instance_free(merged, build / "rtl_points.dat")
    subprocess.run(["verilator_coverage", "--write", str(rtl), str(build / "rtl_points.dat")], check=True)
    subprocess.run(["verilator_coverage", "--filter-type", "line", "--write-info", str(build / "lines.info"), str(rtl)],
                   check=True)
    annotate = subprocess.run(["verilator_coverage", "--annotate", str(build / "annotated"), "--annotate-all",
                               "--annotate-min", "1", str(rtl)], check=True, capture_output=True, text=True).stdout
    branches = re.search(r"^\s*branch\s*:\s*[0-9.]+% \(\s*(\d+)/\s*(\d+)\)", annotate, re.MULTILINE)
    if not branches:
        fail(f"no branch figure in verilator_coverage's summary:\n{annotate}")
    lines_hit, lines_total, missed = line_figures(build / "lines.info")
    figures = {"lines": (lines_hit, lines_total), "branches": (int(branches.group(1)), int(branches.group(2)))}
    missed += [f"{fields['f']}:{fields['l']}:{fields.get('n', '')} branch {fields.get('o', '')}"
               for fields, count in points_of(rtl) if fields.get("t") == "branch" and count == 0]
    (build / "missed.txt").write_text("".join(f"{point}\n" for point in missed))

    # Test plan cover points: covergroup bins and two monitor counts from the top-level logs
    bins = {}
    for fields, count in points_of(merged):
        if fields.get("t") == "covergroup":
            point = (fields.get("page", "").split("/")[-1].replace("__vlAnonCG_", ""), fields.get("h", "").split(".", 1)[-1])
            bins[point] = bins.get(point, 0) + count
    bins[("monitor", "LLR TREADY low inside a packet")] = stalls
    bins[("reset test", "access in the first ready cycle")] = first_cycle

    # Every RTL file must have been compiled by some run, or be excluded
    compiled = set()
    for binary in (build / "bin").iterdir():
        compiled.update(os.path.normpath(source) for source in sources_of(binary))
    for path in sorted(Path("rtl").rglob("*.sv*")):
        if str(path) not in compiled and not any(fnmatch.fnmatchcase(str(path), pattern) for pattern in excluded):
            problems.append(f"{path} compiled by no run")

    report = ["Line and branch coverage of the RTL (make coverage)", ""]
    for label, (hit, total) in figures.items():
        value = 100.0 * hit / total if total else 0.0
        report.append(f"{label:<9} {hit:>6} of {total:<6} {value:5.1f}%  (target {TARGET_PERCENT:.0f}%)")
        if value < TARGET_PERCENT:
            problems.append(f"{label} below the target")
    report += ["", "Cover points of the test plan, hits over all runs"]
    report += [f"  {group:<10} {point:<40} {count:>8}" for (group, point), count in sorted(bins.items())]
    problems += [f"cover point {group} {point} not hit" for (group, point), count in bins.items()
                 if count == 0 and (group, point) not in known_points]
    report += [f"known issue: cover point {group} {point} not hit ({known_points[(group, point)]})"
               for (group, point), count in sorted(bins.items()) if count == 0 and (group, point) in known_points]
    report += [f"cover point {group} {point} is now hit: take it out of cov/exclusions.txt"
               for (group, point), count in sorted(bins.items()) if count > 0 and (group, point) in known_points]
    problems += [f"known cover point {group} {point} does not exist"
                 for (group, point) in known_points if (group, point) not in bins]
    if len(bins) == 2:
        problems.append("no covergroup bins in the coverage data")
    report += ["", f"{len(data)} runs measured, {len(left_out)} left out, missed points in {build}/missed.txt"]
    report += [f"coverage FAILED: {problem}" for problem in problems] or ["coverage met"]
    (build / "summary.txt").write_text("\n".join(report) + "\n")
    print("\n" + "\n".join(report))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
