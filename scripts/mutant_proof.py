#!/usr/bin/env python3
"""Proves a mutant of the table equal to the original RTL in a miter of the two copies with every flop cut."""

import argparse
import json
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
import run_mutants  # noqa: E402

PROOFS = ROOT / "formal" / "mutants"
COMMON = [
    "rtl/blx_pkg.sv",
    "rtl/common/blx_ram_1r1w.sv",
    "rtl/common/blx_ram_1rw.sv",
    "rtl/common/blx_sync_fifo.sv",
    "rtl/common/blx_rr_arbiter.sv",
    "rtl/common/blx_reset_sync.sv",
    "rtl/common/blx_init_seq.sv",
    "rtl/common/blx_cordic_vec.sv",
]


def read_settings(folder):
    settings = {"parameters": "", "private": "", "unchecked": "", "timeout": "1800"}
    for line in (folder / "proof.cfg").read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            key, value = (part.strip() for part in line.split("=", 1))
            settings[key] = value
    for key in ("top", "files"):
        if key not in settings:
            raise SystemExit(f"{folder / 'proof.cfg'}: no {key}")
    return settings


def run(command, log, cwd, timeout=None):
    with open(log, "w") as out:
        return subprocess.run(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, timeout=timeout).returncode


def flatten(tree, settings, name, work):
    """Flattens one version of the module to a JSON netlist with plain flops."""
    files = [str(tree / path) for path in COMMON + settings["files"].split()]
    parameters = " ".join(f"-G {value}" for value in settings["parameters"].split())
    script = work / f"{name}.ys"
    # A mutant may index past an array with a constant, which the simulator takes as an x read or a
    # dropped write. The front end stops on it by default, so it is made a warning.
    includes = " ".join(f"-I {tree / 'rtl' / folder}" for folder in ("common", "fft")) + " -Wno-error=index-oob"
    if "within" in settings:
        # The module as one instance of a parent elaborates it, with the parent's parameters
        parent = settings["within"].split(".", 1)[0]
        read = (f"read_slang --keep-hierarchy -D SYNTHESIS {includes} {parameters} {' '.join(files)} --top {parent}\n"
                f"rename {settings['top']}${settings['within']} {settings['top']}\n")
    else:
        read = f"read_slang -D SYNTHESIS {includes} {parameters} {' '.join(files)} --top {settings['top']}\n"
    script.write_text(
        read +
        f"hierarchy -top {settings['top']}\n"
        "proc\nflatten\nmemory -nomap\nmemory_map\nopt_clean\n"
        "async2sync\ndffunmap\nbmuxmap\ndemuxmap\nbwmuxmap\nsetundef -undriven -zero\nopt_clean\n"
        f"write_json {name}.json\n"
    )
    if run(["yosys", "-q", "-s", script.name], work / f"{name}.yosys.log", work) != 0:
        raise RuntimeError(f"yosys failed on the {name} copy, see {work / (name + '.yosys.log')}")
    return json.loads((work / f"{name}.json").read_text())


def flop_name(cell_name, taken):
    """A stable name for a flop: the signal it drives, without the tool's running numbers."""
    name = re.sub(r"\$\d+$", "", cell_name)
    for tool_part in ("$flatten\\", "$driver$", "$memory\\", "$memory"):
        name = name.replace(tool_part, "")
    name = re.sub(r"\W+", "_", name).strip("_")
    base, count = name, 1
    while name in taken:
        count += 1
        name = f"{base}_{count}"
    taken.add(name)
    return name


def cut_flops(design, top, suffix):
    """Turns every flop of the flat module into an input q_<name> and an output d_<name>."""
    module = design["modules"][top]
    flops = {}
    taken = set()
    for cell_name in sorted(module["cells"]):
        cell = module["cells"][cell_name]
        if cell["type"] == "$dff":
            flops[flop_name(cell_name, taken)] = cell
            del module["cells"][cell_name]
        elif cell["type"] not in ("$mem_v2", "$mem") and "dff" in cell["type"]:
            raise RuntimeError(f"{top}: flop {cell_name} of type {cell['type']} was not lowered")
    if any(cell["type"].startswith("$mem") for cell in module["cells"].values()):
        raise RuntimeError(f"{top}: a memory was left unmapped")
    ports = module["ports"]
    observed = observed_flop_bits(module, flops)
    for name, cell in flops.items():
        ports[f"q_{name}"] = {"direction": "input", "bits": cell["connections"]["Q"]}
        # A bit that reaches no output, such as the padding that the front end adds to an unpacked
        # array up to a power of two, is left out of the comparison. Its next value goes unused.
        bits = [bit for bit, seen in zip(cell["connections"]["D"], observed[name]) if seen]
        if bits:
            ports[f"d_{name}"] = {"direction": "output", "bits": bits}
    design["modules"] = {f"{top}_{suffix}": module}
    return {name: tuple(observed[name]) for name in flops}


BITWISE = {"$mux", "$and", "$or", "$xor", "$xnor", "$not", "$pos", "$bwmux"}


def observed_flop_bits(module, flops):
    """Marks the flop bits whose value can reach an output, through logic and other flops."""
    drivers = {}
    for cell_name, cell in module["cells"].items():
        directions = cell.get("port_directions", {})
        inputs = [port for port, direction in directions.items() if direction == "input"]
        for port, direction in directions.items():
            if direction != "output":
                continue
            for index, bit in enumerate(cell["connections"][port]):
                if not isinstance(bit, int):
                    continue
                sources = []
                for input_port in inputs:
                    connection = cell["connections"][input_port]
                    bitwise = cell["type"] in BITWISE and input_port != "S" and \
                        len(connection) == len(cell["connections"][port])
                    sources += [connection[index]] if bitwise else connection
                drivers[bit] = [source for source in sources if isinstance(source, int)]
    flop_of = {}
    for name, cell in flops.items():
        for index, bit in enumerate(cell["connections"]["Q"]):
            if isinstance(bit, int):
                flop_of[bit] = (name, index)
    observed = {name: [False] * len(cell["connections"]["Q"]) for name, cell in flops.items()}
    pending = [bit for port in module["ports"].values() if port["direction"] == "output"
               for bit in port["bits"] if isinstance(bit, int)]
    visited = set()
    while pending:
        bit = pending.pop()
        if bit in visited:
            continue
        visited.add(bit)
        if bit in flop_of:
            name, index = flop_of[bit]
            observed[name][index] = True
            source = flops[name]["connections"]["D"][index]
            if isinstance(source, int):
                pending.append(source)
        pending += drivers.get(bit, [])
    return observed


def port_widths(design, top, direction):
    module = design["modules"][top]
    return {name: len(port["bits"]) for name, port in module["ports"].items() if port["direction"] == direction}


def matches(name, patterns):
    return any(re.fullmatch(pattern, name) for pattern in patterns)


def write_wrapper(work, settings, inputs, outputs, gold_flops, gate_flops):
    """The miter: shared inputs and shared present state, every next value and output compared."""
    top = settings["top"]
    private = settings["private"].split()
    unchecked = settings["unchecked"].split()
    shared = {name for name in gold_flops if name in gate_flops and gold_flops[name] == gate_flops[name]
              and not matches(name, private)}
    declarations = []
    ports = []
    checks = []
    connections = {"gold": [], "gate": []}

    def vector(width):
        return f"[{width - 1}:0] " if width > 1 else ""

    for name, width in sorted(inputs.items()):
        ports.append(f"input wire {vector(width)}{name}")
        for copy in connections:
            connections[copy].append(f".{name}({name})")
    for name, width in sorted(outputs.items()):
        for copy in connections:
            declarations.append(f"wire {vector(width)}{copy}_o_{name};")
            connections[copy].append(f".{name}({copy}_o_{name})")
        if not matches(name, unchecked):
            checks.append(f"gold_o_{name} == gate_o_{name}")
    for name in sorted(shared):
        observed = sum(gold_flops[name])
        ports.append(f"input wire {vector(len(gold_flops[name]))}q_{name}")
        for copy in connections:
            connections[copy].append(f".q_{name}(q_{name})")
            if observed:
                declarations.append(f"wire {vector(observed)}{copy}_d_{name};")
                connections[copy].append(f".d_{name}({copy}_d_{name})")
        if observed:
            checks.append(f"gold_d_{name} == gate_d_{name}")
    for copy, flops in (("gold", gold_flops), ("gate", gate_flops)):
        for name, mask in sorted(flops.items()):
            if name in shared:
                continue
            ports.append(f"input wire {vector(len(mask))}{copy}_q_{name}")
            connections[copy].append(f".q_{name}({copy}_q_{name})")
            if sum(mask):
                declarations.append(f"wire {vector(sum(mask))}{copy}_d_{name};")
                connections[copy].append(f".d_{name}({copy}_d_{name})")

    lines = [f"// Generated by scripts/mutant_proof.py for {top}", "module blx_mutant_miter ("]
    lines.append(",\n".join(f"    {port}" for port in ports))
    lines.append(");")
    lines += [f"  {line}" for line in declarations]
    for copy in ("gold", "gate"):
        lines.append(f"  {top}_{copy} u_{copy} (")
        lines.append(",\n".join(f"      {connection}" for connection in connections[copy]))
        lines.append("  );")
    lines.append("  `include \"rule.svh\"")
    lines.append("  always_comb begin")
    lines += [f"    assert ({check});" for check in checks]
    lines.append("  end")
    lines.append("endmodule")
    (work / "miter.sv").write_text("\n".join(lines) + "\n")
    return shared


def prove(row_id, build):
    folder = PROOFS / row_id
    settings = read_settings(folder)
    rows = {row["id"]: row for row in run_mutants.read_rows()}
    if row_id not in rows:
        raise RuntimeError(f"{row_id} is not in the mutant table")
    row = rows[row_id]
    if (build / row_id).exists():
        shutil.rmtree(build / row_id)

    # One miter for each build the proof names, the rule proofs once
    builds = [value.strip() for value in settings.get("builds", settings["parameters"]).split("|")]
    seconds = 0.0
    for index, parameters in enumerate(builds):
        work = build / row_id / f"build{index}" if len(builds) > 1 else build / row_id
        verdict, build_seconds = prove_build(row, folder, dict(settings, parameters=parameters), work)
        seconds += build_seconds
        if verdict != "PASS":
            return verdict, seconds
    start = time.time()
    verdict = prove_rules(folder, row_id, build / row_id, int(settings["timeout"]))
    return verdict, seconds + time.time() - start


def prove_build(row, folder, settings, work):
    """The miter of one build of the module."""
    row_id = row["id"]
    work.mkdir(parents=True)
    if settings["parameters"]:
        print(f"{row_id}: parameters {settings['parameters']}")

    # Original and mutant trees
    trees = {}
    for copy in ("gold", "gate"):
        trees[copy] = work / copy
        shutil.copytree(ROOT / "rtl", trees[copy] / "rtl")
    if not run_mutants.apply_mutant(row, trees["gate"]):
        raise RuntimeError(f"{row_id}: line {row['line']} of {row['file']} no longer holds the old text")
    if row["file"] not in COMMON + settings["files"].split():
        raise RuntimeError(f"{row_id}: {row['file']} is not among the proof's files")

    designs = {copy: flatten(trees[copy], settings, copy, work) for copy in trees}
    top = settings["top"]
    inputs = port_widths(designs["gold"], top, "input")
    outputs = port_widths(designs["gold"], top, "output")
    if inputs != port_widths(designs["gate"], top, "input") or outputs != port_widths(designs["gate"], top, "output"):
        raise RuntimeError(f"{row_id}: the ports of the two copies differ")
    flops = {copy: cut_flops(designs[copy], top, copy) for copy in designs}
    for copy in designs:
        (work / f"{copy}_cut.json").write_text(json.dumps(designs[copy]))
        (work / f"{copy}.json").unlink()
        shutil.rmtree(trees[copy])
    (work / "netlists.ys").write_text("read_json gold_cut.json\nread_json gate_cut.json\nwrite_verilog -noattr netlists.v\n")
    if run(["yosys", "-q", "-s", "netlists.ys"], work / "netlists.yosys.log", work) != 0:
        raise RuntimeError(f"yosys could not write the cut netlists, see {work / 'netlists.yosys.log'}")
    for copy in designs:
        (work / f"{copy}_cut.json").unlink()
    shared = write_wrapper(work, settings, inputs, outputs, flops["gold"], flops["gate"])
    only = sorted(set(flops["gold"]) ^ set(flops["gate"]))
    with open(work / "flops.txt", "w") as out:
        out.write(f"shared {len(shared)}\n")
        for name in sorted(set(flops["gold"]) | set(flops["gate"])):
            where = "shared" if name in shared else "gold" if name not in flops["gate"] else \
                "gate" if name not in flops["gold"] else "private"
            mask = flops["gold"].get(name) or flops["gate"][name]
            out.write(f"{where} {name} {sum(mask)} of {len(mask)} bits observed\n")
    for name in ("rule.svh", f"{row_id}.sby"):
        shutil.copy(folder / name, work / name)
    for path in COMMON[:1] + settings.get("packages", "").split():
        shutil.copy(ROOT / path, work / pathlib.Path(path).name)
    print(f"{row_id}: {len(shared)} shared flop groups, private or one-sided: {' '.join(sorted(set(flops['gold']) - shared) + only) or 'none'}")

    start = time.time()
    try:
        status = run(["sby", "-f", f"{row_id}.sby"], work / "sby.log", work, timeout=int(settings["timeout"]))
    except subprocess.TimeoutExpired:
        return "TIMEOUT", time.time() - start
    return read_verdict(work / row_id, status), time.time() - start


def read_verdict(folder, status):
    verdict_file = folder / "status"
    verdict = verdict_file.read_text().split()[0] if verdict_file.is_file() else "ERROR"
    return "ERROR" if status != 0 and verdict == "PASS" else verdict


def prove_rules(folder, row_id, work, timeout):
    """Runs every other proof of the folder, which shows that the unit producing the input rule keeps it."""
    for sby in sorted(folder.glob("*.sby")):
        if sby.stem == row_id:
            continue
        tasks = subprocess.run(["sby", "--dumptasks", sby.name], cwd=folder, capture_output=True, text=True)
        for task in tasks.stdout.split() or [""]:
            name = f"{sby.stem}_{task}" if task else sby.stem
            command = ["sby", "-f", "-d", str(work / name), sby.name] + ([task] if task else [])
            try:
                status = run(command, work / f"{name}.log", folder, timeout=timeout)
            except subprocess.TimeoutExpired:
                print(f"{row_id}: {name} timed out")
                return "TIMEOUT"
            verdict = read_verdict(work / name, status)
            print(f"{row_id}: {name} {verdict}")
            if verdict != "PASS":
                return verdict
    return "PASS"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutant_proofs"))
    args = parser.parse_args()
    build = pathlib.Path(args.build).resolve()
    failed = 0
    for row_id in args.ids:
        start = time.time()
        try:
            verdict, seconds = prove(row_id, build)
        except (RuntimeError, OSError, ValueError, KeyError, subprocess.SubprocessError) as error:
            print(f"{row_id}: {error}")
            verdict, seconds = "ERROR", 0.0
        total = time.time() - start
        line = f"{verdict} {row_id} proof {seconds:.0f} s, {total:.0f} s with the netlists"
        print(line)
        (build / f"{row_id}.result").parent.mkdir(parents=True, exist_ok=True)
        (build / f"{row_id}.result").write_text(line + "\n")
        if verdict != "PASS":
            failed += 1
    print(f"{len(args.ids) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
