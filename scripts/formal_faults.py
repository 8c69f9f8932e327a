#!/usr/bin/env python3
"""Runs a proof against a copy of the RTL that carries a deliberate test bug, and passes only if
the proof fails on it."""

import argparse
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent

# Deliberate test bugs. Each one is applied to a copy in the build folder, never to rtl/.
# Each edit names an anchor line, which must occur exactly once in the file, and whether its
# text goes after or before that line.
FAULTS = {
    "sched_grant_delay": {
        "proof": "formal/sched/sched.sby",
        "task": "prove",
        "file": "rtl/sched/blx_scheduler.sv",
        "edits": [
            (
                "    assign data_candidate[link] = !init_busy_q && head_ready[link] && !path_busy[link]\n",
                "after",
                "        && (link != 0 || fault_ready_q[1])\n",
            ),
            (
                "  logic [NUM_LINKS-1:0] head_ready;\n",
                "after",
                "\n"
                "  // Deliberate test bug: link 0 is a candidate only after its head has been ready and\n"
                "  // its path free for two cycles, which delays its grant by two cycles\n"
                "  logic [1:0] fault_ready_q;\n"
                "\n"
                "  always_ff @(posedge clk or negedge rst_n) begin\n"
                "    if (!rst_n) begin\n"
                "      fault_ready_q <= '0;\n"
                "    end else begin\n"
                "      fault_ready_q <= {fault_ready_q[0], head_ready[0] && !path_busy[0]};\n"
                "    end\n"
                "  end\n"
                "\n",
            ),
        ],
    },
}


def apply_fault(fault, source, target):
    text = source.read_text()
    for anchor, place, addition in fault["edits"]:
        if text.count(anchor) != 1:
            raise RuntimeError(f"anchor not found exactly once in {source}: {anchor.strip()}")
        text = text.replace(anchor, addition + anchor if place == "before" else anchor + addition)
    target.write_text(text)


def run(name, build):
    fault = FAULTS[name]
    proof = ROOT / fault["proof"]
    work = build / name
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)

    faulty = work / pathlib.Path(fault["file"]).name
    apply_fault(fault, ROOT / fault["file"], faulty)

    # The proof's own file list, with the faulty copy in place of the RTL file
    original = (proof.parent / ".." / ".." / fault["file"]).resolve()
    lines = []
    in_files = False
    for line in proof.read_text().splitlines():
        stripped = line.strip()
        if stripped.startswith("["):
            in_files = stripped == "[files]"
        elif in_files and stripped:
            path = (proof.parent / stripped).resolve()
            line = str(faulty) if path == original else str(path)
        lines.append(line)
    config = work / proof.name
    config.write_text("\n".join(lines) + "\n")

    start = time.time()
    result = subprocess.run(
        ["sby", "-f", "-d", str(work / "run"), str(config), fault["task"]],
        cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (work / "run.log").write_text(result.stdout)
    seconds = int(time.time() - start)
    status_file = work / "run" / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    failed = [line for line in result.stdout.splitlines() if re.search(r"Assert failed", line)]
    if status == "FAIL":
        where = failed[0].split("Assert failed in")[-1].strip() if failed else "an assertion"
        print(f"PASS     {name:24s} the proof failed as it must, {where}, {seconds} s")
        return True
    print(f"FAIL     {name:24s} the proof ended {status} on the faulty copy, {seconds} s")
    return False


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build", help="build folder")
    parser.add_argument("faults", nargs="*", help="faults to run, all by default")
    args = parser.parse_args()
    if shutil.which("sby") is None:
        print("missing tool: sby")
        print("0 passed, 1 failed")
        return 1
    build = (ROOT / args.build / "formal_faults").resolve()
    names = args.faults or sorted(FAULTS)
    passed = sum(1 for name in names if run(name, build))
    print(f"{passed} passed, {len(names) - passed} failed")
    return 0 if passed == len(names) else 1


if __name__ == "__main__":
    sys.exit(main())
