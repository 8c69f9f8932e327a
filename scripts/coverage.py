#!/usr/bin/env python3
"""Coverage exclusions as a Verilator configuration, and the merge and summary of the runs."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

TARGET = 90.0
MONITORS = re.compile(r"^\[cov\] LLR TREADY low inside a packet (\d+) times, (\d+) accesses", re.MULTILINE)


def text(path):
    return path.read_text(errors="replace") if path.exists() else ""


def exclusions(path):
    """Configuration, left-out tests and known cover points, each with its reason."""
    config, left_out, known, above = ["`verilator_config", 'coverage_off -file "*dv/*"'], {}, {}, ""
    for number, line in enumerate(path.read_text().splitlines(), 1):
        entry, _, comment = line.partition("#")
        kind, *fields = entry.split() or [""]
        reason = comment.strip() or above
        if not kind:
            above = f"{above} {comment.strip()}".strip() if line.strip() else ""
        elif not reason:
            sys.exit(f"{path}:{number}: exclusion without a reason")
        elif kind == "file" and len(fields) == 1 and list(Path(".").glob(fields[0])):
            config.append(f'coverage_off -file "*{fields[0]}"')
        elif kind in ("test", "cover") and len(fields) == {"test": 1, "cover": 2}[kind]:
            (left_out if kind == "test" else known)[" ".join(fields)] = reason
        else:
            sys.exit(f"{path}:{number}: cannot read '{entry.strip()}'")
    return "\n".join(config) + "\n", left_out, known


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--config", type=Path, help="write the Verilator configuration here and stop")
    parser.add_argument("--build", type=Path, default=Path("build/cov"))
    parser.add_argument("--partial", action="store_true", help="a few tests alone, which always fails")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()
    config, left_out, known = exclusions(Path("cov/exclusions.txt"))
    if args.config:
        return args.config.write_text(config) and 0

    # A run that fails under Verilator still gives its coverage, and fails the step unless known
    failing = {line.split()[0] for line in text(Path("dv/known_failures.txt")).splitlines() if line[:1].strip("#")}
    problems, data = ["a partial run"] if args.partial else [], []
    bins = {"monitor LLR_TREADY_low_in_packet": 0, "reset_test access_in_first_ready_cycle": 0}
    for name in args.tests:
        folder = args.build / "run" / name
        log, measured = text(folder / "sim.log"), (folder / "coverage.dat").exists()
        passed = text(folder / "exit").strip() == "0" and "TEST PASSED" in log and "%Error" not in log
        data += [folder / "coverage.dat"] if measured else []
        problems += [] if measured else [f"{name} left no coverage"]
        problems += [f"{name} fails under Verilator"] if not (passed or name in failing) else []
        for counts in MONITORS.findall(log) if name.startswith("top_") else []:
            bins = {key: value + int(count) for (key, value), count in zip(bins.items(), counts)}

    # verilator_coverage's own figures
    merged = args.build / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", merged, *data], check=True)
    summary = subprocess.run(["verilator_coverage", "--annotate", args.build / "annotated", "--annotate-min", "1",
                              merged], check=True, capture_output=True, text=True).stdout
    report = ["Coverage of the RTL by verilator_coverage (make coverage)", ""]
    for kind in ("line", "branch"):
        figure = re.search(rf"^\s*{kind}\s*:\s*([0-9.]+)% \(\s*(\d+)/\s*(\d+)\)", summary, re.MULTILINE)
        if not figure:
            sys.exit(f"coverage: no {kind} figure in the summary of verilator_coverage:\n{summary}")
        report.append(f"{kind:<7} {figure[1]:>6}% ({figure[2]} of {figure[3]}), target {TARGET:.0f}%")
        problems += [f"{kind} coverage below the target"] if float(figure[1]) < TARGET else []

    # Test plan bins: two counts that the top-level logs print, and the covergroup bins of every run
    for fields, count in re.findall(r"^C '(.*)' (\d+)$", text(merged), re.MULTILINE):
        point = dict(item.split("\x02", 1) for item in fields.split("\x01") if "\x02" in item)
        if point.get("t") == "covergroup":
            key = point["page"].split("/")[-1].replace("__vlAnonCG_", "") + " " + point["h"].split(".", 1)[-1]
            bins[key] = bins.get(key, 0) + int(count)
    notes = {key: f"  known miss, {'hit now: take it out of cov/exclusions.txt' if bins.get(key) else reason}"
             for key, reason in known.items()}
    report += ["", "Cover points of the test plan"]
    report += [f"  {key:<50} {count:>8}{notes.get(key, '')}" for key, count in sorted(bins.items())]
    problems += [f"cover point {key} not hit" for key, count in bins.items() if count == 0 and key not in known]
    problems += [f"known cover point {key} does not exist" for key in known if key not in bins]
    problems += ["no covergroup bins in the data"] if len(bins) == 2 else []
    report += ["", f"{len(data)} runs measured, {len(left_out)} left out ({', '.join(left_out)})"]
    report += [f"coverage FAILED: {problem}" for problem in problems] or ["coverage met"]
    (args.build / "summary.txt").write_text("\n".join(report) + "\n")
    print("\n" + "\n".join(report))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
