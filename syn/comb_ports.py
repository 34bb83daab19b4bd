#!/usr/bin/env python3
"""Combinational input-to-output paths of the timed designs, against their port budget files."""

import argparse
import concurrent.futures
import fnmatch
import json
import os
import subprocess
import sys
import tempfile
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from pnr_runs import RunError, flow_settings, parse_run, run_name  # noqa: E402

ROOT = Path(__file__).resolve().parents[1]

# The clock, and the reset, which the constraints make a false path
IGNORED_PORTS = {"clk_i", "rst_ni"}

# Cells whose outputs start a new cycle, or that have none
REGISTERS = {"$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$dffsr", "$dffsre", "$ff",
             "$memwr", "$memwr_v2", "$meminit", "$meminit_v2", "$assert", "$assume", "$cover", "$live", "$fair", "$check", "$print", "$scopeinfo", "$anyconst", "$anyseq", "$anyinit",
             "$allconst", "$allseq", "$initstate", "$specify2", "$specify3", "$specrule"}
BITWISE = {"$and", "$or", "$xor", "$xnor", "$not", "$pos", "$buf"}
CARRY = {"$add", "$sub", "$neg"}


def number(value):
    return int(value, 2) if isinstance(value, str) else int(value)


class Cone:
    """Bit-level dependence of a flattened module, with nodes shared by word-level cells."""

    def __init__(self, module):
        self.deps = {}
        self.extra = 0
        for name, cell in module["cells"].items():
            self.add_cell(name, cell)

    def node(self):
        self.extra -= 1
        return self.extra

    def add_cell(self, name, cell):
        kind = cell["type"]
        pins = cell["connections"]
        outputs = [port for port, way in cell["port_directions"].items() if way == "output"]
        inputs = [port for port, way in cell["port_directions"].items() if way == "input"]
        if kind in REGISTERS or kind.startswith(("$_DFF", "$_SDFF")):
            return
        # An asynchronous load passes its value through while the load is held
        if kind in ("$aldff", "$aldffe"):
            shared = self.shared(pins["AD"] + pins["ALOAD"])
            for bit in pins["Q"]:
                self.drive(bit, [shared])
            return
        if not kind.startswith("$"):
            raise RunError(f"cell {name} is of module {kind}, which was not flattened")
        if kind == "$mem_v2":
            self.add_memory(cell)
            return

        # Bitwise and multiplexers
        if kind in BITWISE or kind in ("$mux", "$bwmux"):
            select = self.shared(pins.get("S", []))
            for index, bit in enumerate(pins["Y"]):
                sources = [self.pick(pins[port], index) for port in ("A", "B") if port in pins]
                if kind == "$bwmux":
                    sources.append(self.pick(pins["S"], index))
                elif select is not None:
                    sources.append(select)
                self.drive(bit, sources)
            return
        if kind == "$pmux":
            width = len(pins["Y"])
            select = self.shared(pins["S"])
            for index, bit in enumerate(pins["Y"]):
                sources = [pins["A"][index], *pins["B"][index::width], select]
                self.drive(bit, sources)
            return

        # Carries run upwards only
        if kind in CARRY:
            carry = None
            for index, bit in enumerate(pins["Y"]):
                step = self.node()
                sources = [self.pick(pins[port], index) for port in ("A", "B") if port in pins]
                self.deps[step] = [source for source in [carry, *sources] if source is not None]
                carry = step
                self.drive(bit, [step])
            return

        # Anything else, every output bit on every input bit
        shared = self.shared([bit for port in inputs for bit in pins[port]])
        for port in outputs:
            for bit in pins[port]:
                self.drive(bit, [shared])

    def add_memory(self, cell):
        pins = cell["connections"]
        values = cell["parameters"]
        ports = number(values["RD_PORTS"])
        if ports == 0:
            return
        clocked = number(values["RD_CLK_ENABLE"])
        address = len(pins["RD_ADDR"]) // ports
        width = len(pins["RD_DATA"]) // ports
        for port in range(ports):
            # A synchronous read port is a register
            if clocked >> port & 1:
                continue
            shared = self.shared(pins["RD_ADDR"][port * address:(port + 1) * address] + pins["RD_EN"][port:port + 1])
            for bit in pins["RD_DATA"][port * width:(port + 1) * width]:
                self.drive(bit, [shared])

    @staticmethod
    def pick(bits, index):
        if not bits:
            return None
        return bits[min(index, len(bits) - 1)]

    def shared(self, bits):
        bits = [bit for bit in bits if isinstance(bit, int)]
        if not bits:
            return None
        if len(bits) == 1:
            return bits[0]
        step = self.node()
        self.deps[step] = bits
        return step

    def drive(self, bit, sources):
        if not isinstance(bit, int):
            return
        sources = [source for source in sources if isinstance(source, int)]
        self.deps.setdefault(bit, []).extend(sources)

    def masks(self, roots, seeds):
        """Input-port masks of the roots' cones, by Tarjan's algorithm so that word-level loops merge."""
        mask = {}
        index = {}
        low = {}
        stack = []
        on_stack = set()
        counter = 0
        for root in roots:
            if root in index:
                continue
            work = [(root, iter(self.deps.get(root, ())))]
            index[root] = low[root] = counter
            counter += 1
            stack.append(root)
            on_stack.add(root)
            while work:
                node, children = work[-1]
                advanced = False
                for child in children:
                    if child not in index:
                        index[child] = low[child] = counter
                        counter += 1
                        stack.append(child)
                        on_stack.add(child)
                        work.append((child, iter(self.deps.get(child, ()))))
                        advanced = True
                        break
                    if child in on_stack:
                        low[node] = min(low[node], index[child])
                if advanced:
                    continue
                work.pop()
                if work:
                    parent = work[-1][0]
                    low[parent] = min(low[parent], low[node])
                if low[node] != index[node]:
                    continue
                members = []
                while True:
                    member = stack.pop()
                    on_stack.discard(member)
                    members.append(member)
                    if member == node:
                        break
                group = set(members)
                value = 0
                for member in members:
                    value |= seeds.get(member, 0)
                    for child in self.deps.get(member, ()):
                        if child not in group:
                            value |= mask[child]
                for member in members:
                    mask[member] = value
        return mask


def paths_of(netlist, design):
    """Each output port's input ports in its combinational fan-in."""
    modules = netlist["modules"]
    if design not in modules:
        raise RunError(f"no module {design} in the netlist")
    extra = sorted(name for name, module in modules.items()
                   if name != design and not module.get("attributes", {}).get("blackbox"))
    if extra:
        raise RunError(f"modules left after flattening: {' '.join(extra[:5])}")
    module = modules[design]
    cone = Cone(module)
    inputs = [name for name, port in module["ports"].items()
              if port["direction"] == "input" and name not in IGNORED_PORTS]
    seeds = {}
    for position, name in enumerate(inputs):
        for bit in module["ports"][name]["bits"]:
            if isinstance(bit, int):
                seeds[bit] = seeds.get(bit, 0) | 1 << position
    outputs = {name: [bit for bit in port["bits"] if isinstance(bit, int)]
               for name, port in module["ports"].items() if port["direction"] == "output"}
    mask = cone.masks([bit for bits in outputs.values() for bit in bits], seeds)
    paths = {}
    for name, bits in outputs.items():
        value = 0
        for bit in bits:
            value |= mask.get(bit, 0)
        found = [inputs[position] for position in range(len(inputs)) if value >> position & 1]
        if found:
            paths[name] = found
    return paths, {name: port["direction"] for name, port in module["ports"].items()}


# Budget files

BUDGET_PROBE = r"""
proc get_ports {args} {
  set names {}
  foreach word $args {
    if {[string index $word 0] ne "-"} { lappend names {*}$word }
  }
  return $names
}
proc budget_delay {way argv} {
  set limits {}
  set last {}
  foreach word $argv {
    if {$word eq "-max" || $word eq "-min"} { lappend limits [string range $word 1 end] }
    set last $word
  }
  if {$limits eq {}} { set limits {max min} }
  foreach limit $limits {
    foreach name $last { puts "$way $limit $name" }
  }
}
proc set_input_delay {args} { budget_delay input $args }
proc set_output_delay {args} { budget_delay output $args }
set clk_period 2500
source [lindex $argv 0]
"""


def read_budget(path):
    """The delay limits that the budget file gives each port pattern, by direction."""
    with tempfile.NamedTemporaryFile("w", suffix=".tcl", delete=False) as probe:
        probe.write(BUDGET_PROBE)
    try:
        result = subprocess.run(["tclsh", probe.name, str(path)], capture_output=True, text=True)
    except FileNotFoundError as error:
        raise RunError(f"tclsh is not installed or not on PATH: {error}")
    finally:
        os.unlink(probe.name)
    if result.returncode != 0:
        raise RunError(f"{path.name} does not evaluate: {result.stderr.strip()[-300:]}")
    seen = {}
    for line in result.stdout.splitlines():
        way, limit, name = line.split(maxsplit=2)
        seen.setdefault((way, name), set()).add(limit)
    return seen


def port_matches(patterns, port):
    # A budget on a bit of a bus counts for the whole bus
    return [pattern for pattern in patterns if fnmatch.fnmatchcase(port, pattern.split("[")[0])]


# One run

def elaborate(run, work):
    build, design, form = run
    settings, files, defines = flow_settings(ROOT, run)
    # The behavioural RAM reads through a register as the macros do, and slang does not know the macros
    defines = [word for word in defines if word != "AGT_ASAP7_MACROS"]
    defines = [word for word in defines if word != "-D"]
    files = [name for name in files if not name.endswith("agt_ram_1r1w_macro.sv")]
    parameters = settings.get("VERILOG_TOP_PARAMS", "").split()
    overrides = " ".join(f"-G {name}={value}" for name, value in zip(parameters[::2], parameters[1::2]))
    netlist = work / f"{build}_{design}{'_' + form if form else ''}.json"
    script = (f"read_slang -D SYNTHESIS {' '.join('-D ' + name for name in defines)} {overrides} "
              f"--top {design} {' '.join(files)}; hierarchy -top {design}; proc; flatten; opt_clean; "
              f"write_json {netlist}")
    result = subprocess.run(["yosys", "-q", "-p", script], cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        raise RunError(f"yosys fails: {(result.stderr or result.stdout).strip()[-400:]}")
    budget = settings.get("PORT_BUDGET_FILE", "")
    return netlist, Path(budget) if budget else None


def check_run(run, work):
    netlist, budget = elaborate(run, work)
    try:
        with netlist.open() as handle:
            paths, ports = paths_of(json.load(handle), run[1])
    finally:
        netlist.unlink(missing_ok=True)
    limits = read_budget(budget) if budget else {}
    lines = []
    problems = []
    covered = {"input": [], "output": []}
    for (way, pattern), given in sorted(limits.items()):
        if not any(port_matches([pattern], port) for port, direction in ports.items() if direction == way):
            problems.append(f"budget gives a delay to {pattern}, which is no {way} port")
        elif given != {"max", "min"}:
            problems.append(f"budget gives {pattern} a {' '.join(given)} delay only")
        else:
            covered[way].append(pattern)
    for output, inputs in sorted(paths.items()):
        for source in inputs:
            held = port_matches(covered["input"], source) and port_matches(covered["output"], output)
            lines.append(f"{source} -> {output}{'' if held else '  no budget'}")
            if not held:
                problems.append(f"{source} -> {output} has no budget")
    return lines, problems, budget


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", nargs="+", help="build:design[:form], or unit=run as in PNR_RUNS")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "comb_ports")
    args = parser.parse_args()
    args.work.mkdir(parents=True, exist_ok=True)
    runs = []
    for text in args.runs:
        run = parse_run(text)[1]
        if run not in runs:
            runs.append(run)

    def one(run):
        try:
            return run, *check_run(run, args.work), None
        except RunError as error:
            return run, [], [], None, str(error)

    failed = 0
    report = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for run, lines, problems, budget, error in pool.map(one, runs):
            name = run_name(run)
            if error:
                status = f"error: {error}"
            elif problems:
                status = f"{len(problems)} problems"
            else:
                status = f"{len(lines)} paths, all budgeted" if lines else "no path"
            failed += bool(error or problems)
            head = f"{name}: {status}" + (f" ({budget.relative_to(ROOT)})" if budget else "")
            print(head, flush=True)
            report.append(head)
            report.extend(f"  {line}" for line in lines)
            report.extend(f"  {problem}" for problem in problems if "->" not in problem)
    (args.work / "report.txt").write_text("\n".join(report) + "\n")
    print(f"comb-ports: {len(runs)} designs, {failed} failing, paths in {args.work / 'report.txt'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
