#!/usr/bin/env python3
"""Simulate a synthesized netlist with the platform's cell models.

reset: Icarus from unknown state, every listed control output known after reset.
llr: Verilator, one QPSK LLR case of tb_top_llr on dsc_top word-exact against the model.
bench: Verilator, a unit's own cocotb bench on the unit's netlist.
"""

import argparse
import contextlib
import os
import re
import resource
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path[:0] = [str(ROOT / "dv"), str(ROOT / "dv" / "tests")]

from cocotb_tools.check_results import get_results  # noqa: E402
from cocotb_tools.runner import get_runner  # noqa: E402

LLR_CASE = "qpsk_reference_channel"
CHECKER_ERROR = re.compile(r"%Error: \S+: Assertion failed in ([\w.]+)")


def sources(netlist, cells):
    if not netlist.exists():
        raise SystemExit(f"no netlist at {netlist}; run make gate-synth first")
    models = sorted(cells.glob("*RVT*.v"))
    empty = cells / "empty.v"
    if not models or not empty.exists():
        raise SystemExit(f"no RVT cell models or empty.v in {cells}")
    return [netlist, *models, empty]


def top_inputs(netlist, top):
    """Input ports of `top` in a netlist written by Yosys, clock and reset left out."""
    text = netlist.read_text()
    match = re.search(rf"^module {re.escape(top)}\s*\((.*?)^endmodule", text, re.M | re.S)
    if not match:
        raise SystemExit(f"no module {top} in {netlist}")
    names = re.findall(r"^\s*input\s+(?:\[[^\]]+\]\s*)?\\?(\S+?)\s*;", match.group(1), re.M)
    if not names:
        raise SystemExit(f"no input ports of {top} found in {netlist}")
    return [name for name in names if name not in ("clk", "rst")]


def top_ports(netlist, top):
    """Input and output ports of `top` in a netlist written by Yosys."""
    text = netlist.read_text()
    match = re.search(rf"^module {re.escape(top)}\s*\((.*?)^endmodule", text, re.M | re.S)
    if not match:
        raise SystemExit(f"no module {top} in {netlist}")
    names = re.findall(r"^\s*(?:input|output)\s+(?:\[[^\]]+\]\s*)?\\?(\S+?)\s*;", match.group(1), re.M)
    if not names:
        raise SystemExit(f"no ports of {top} found in {netlist}")
    return names


def child_usage():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_maxrss / 2**20


def run_reset(args):
    runner = get_runner("icarus")
    files = sources(args.netlist, args.cells)
    inputs = top_inputs(args.netlist, args.top)
    unknown = [name for name in args.high.split(",") if name and name not in inputs]
    if unknown:
        raise SystemExit(f"not inputs of {args.top}: {' '.join(unknown)}")
    start = time.monotonic()
    runner.build(
        sources=files,
        hdl_toplevel=args.top,
        build_dir=str(args.build),
        always=True,
        timescale=("1ns", "1ps"),
    )
    built = time.monotonic()
    results = runner.test(
        hdl_toplevel=args.top,
        test_module="tb_gate_reset",
        build_dir=str(args.build),
        test_dir=str(args.build),
        extra_env={
            "PYTHONPATH": f"{ROOT / 'dv'}:{ROOT / 'dv' / 'tests'}",
            "DSC_QUIET_INPUTS": ",".join(inputs),
            "DSC_CONTROL_OUTPUTS": args.outputs,
            "DSC_HIGH_INPUTS": args.high,
        },
    )
    done = time.monotonic()
    tests, failed = get_results(results)
    print(f"icarus build {built - start:.0f} s, run {done - built:.0f} s, "
          f"peak memory {child_usage():.1f} GB")
    if tests == 0 or failed:
        print(f"tb_gate_reset: {failed} of {tests} failed")
        return 1
    return 0


def module_file(name):
    """The RTL file of dsc_top's file list that defines module `name`."""
    for path in filelist("dsc_top"):
        if re.search(rf"^\s*module\s+{re.escape(name)}\b", Path(path).read_text(), re.M):
            return path
    raise SystemExit(f"no RTL file of dsc_top defines {name}")


def filelist(name):
    from dsc_tb import runner

    return runner.read_filelist(name)


def place_netlist(netlist, top, parameters, folder):
    """Copy a unit's netlist for use beside the RTL of the rest of dsc_top.

    The submodules of the netlist take the unit's name as a prefix, so that a
    synthesized module never meets an RTL module of the same name. The top
    declares the parameters its parent passes, with the values it was
    synthesized at, because the netlist no longer has them.
    """
    text = netlist.read_text()
    names = re.findall(r"^module\s+(\\\S+|[\w$]+)\s*\(", text, re.M)
    if top not in names:
        raise SystemExit(f"no module {top} in {netlist}")
    for name in names:
        if name == top:
            continue
        if name.startswith("\\"):
            pattern = re.escape(name) + r"(?=\s)"
            renamed = "\\" + top + "__" + name[1:]
        else:
            pattern = rf"(?<![\w$\\]){re.escape(name)}(?![\w$])"
            renamed = f"{top}__{name}"
        text = re.sub(pattern, lambda _: renamed, text)
    header = re.search(rf"^module\s+{re.escape(top)}\s*\(.*?\);\n", text, re.M | re.S)
    declared = "".join(f"  parameter {name} = {value};\n" for name, value in parameters)
    text = text[: header.end()] + declared + text[header.end() :]
    placed = folder / f"{top}_netlist.v"
    placed.write_text(text)
    return placed


class GateVerilator:
    """Compile the C++ model without optimization and with few public signals.

    The dsc_top model, with every signal public for the bench, is about 250 MB
    of C++ before any netlist is added, and it compiles slowly at the usual
    levels on two shared cores. The one case of gate-llr is short enough to
    run unoptimized. With every signal public, no cell of a netlist can be
    inlined and each costs about 40 KB of build memory, so only the signals
    of the RTL modules and the ports of the netlist tops are made public, by
    the configuration file in `public`.
    """

    public = None

    def _build_command(self):
        commands = super()._build_command()
        command = [arg for arg in commands[0] if arg != "--public-flat-rw"]
        command.insert(command.index("--vpi") + 1, str(self.public))
        commands[0] = command
        commands[-1] += ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]
        return commands


def public_config(rtl, tops, netlists, folder):
    """A Verilator configuration that makes the RTL signals and the netlist ports public."""
    lines = ["`verilator_config"]
    modules = set()
    for path in rtl:
        modules |= set(re.findall(r"^\s*module\s+(\w+)", Path(path).read_text(), re.M))
    lines += [f'public_flat_rw -module "{name}" -var "*"' for name in sorted(modules)]
    for top, netlist in zip(tops, netlists):
        for name in top_ports(netlist, top):
            lines.append(f'public_flat_rw -module "{top}" -var "{name}"')
    path = folder / "public.vlt"
    path.write_text("\n".join(lines) + "\n")
    return path


FLOPS = ROOT / "dv" / "tests" / "hdl" / "dsc_gate_flops.v"
MODULE = re.compile(r"^module\s+(\w+)\s*\(.*?^endmodule", re.M | re.S)


def verilator_cells(netlists, cells, folder):
    """One file of the cell models that the netlists use, for Verilator.

    Combinational cells come from the platform's RVT files. Flip-flops come
    from the platform's dff.v and the bench's own models, which sample on the
    clock edge like RTL registers.
    """
    used = set()
    for netlist in netlists:
        used |= set(re.findall(r"^\s*(\w+_ASAP7_75t_R)\s", netlist.read_text(), re.M))
    library = {}
    for path in sorted(cells.glob("*RVT*.v")):
        for match in MODULE.finditer(path.read_text()):
            library[match.group(1)] = match.group(0)
    flops = {}
    for path in (cells / "dff.v", FLOPS):
        if not path.exists():
            raise SystemExit(f"no flip-flop models at {path}")
        for match in MODULE.finditer(path.read_text()):
            flops[match.group(1)] = match.group(0)
    models = []
    for name in sorted(used):
        if name in flops:
            models.append(flops[name])
        elif name not in library:
            raise SystemExit(f"no cell model of {name} in {cells}")
        elif "altos_" in library[name]:
            raise SystemExit(f"no Verilator model of the sequential cell {name}")
        else:
            models.append(re.sub(r"^\s*specify\b.*?^\s*endspecify\s*$", "", library[name], flags=re.M | re.S))
    path = folder / "cells_used.v"
    path.write_text("`timescale 1ns/10ps\n" + "\n\n".join(models) + "\n")
    return path


def run_llr(args):
    os.environ["DSC_COVERAGE"] = "0"
    from dsc_tb import runner

    runner.BUILD = args.build.resolve()
    rows = read_table(args.table)
    units = args.top.split()
    missing = [unit for unit in units if unit not in rows]
    if not units or missing:
        raise SystemExit(f"not in {args.table}: {' '.join(missing) or 'no unit given'}")
    cones = [unit for unit in units if rows[unit]["scope"] == "control cone"]
    if cones:
        raise SystemExit(f"only the control outputs of {' '.join(cones)} are synthesized")
    tops = [rows[unit]["top"] for unit in units]
    netlists = [args.gate_build / unit / "results/asap7" / top / "base/1_2_yosys.v" for unit, top in zip(units, tops)]
    params = [parse_params(rows[unit]["parameters"]) for unit in units]
    replaced = {module_file(top) for top in tops}
    rtl = [path for path in filelist("dsc_top") if path not in replaced]
    for netlist in netlists:
        if not netlist.exists():
            raise SystemExit(f"no netlist at {netlist}; run make gate-synth first")
    placed = [place_netlist(net, top, par, args.build) for net, top, par in zip(netlists, tops, params)]
    cells = [verilator_cells(placed, args.cells, args.build)]
    public = public_config(rtl, tops, placed, args.build)
    runner.Verilator = type("Verilator", (GateVerilator, runner.Verilator), {"public": public})
    log = args.build / "simulation.log"
    start = time.monotonic()
    with redirected(log):
        outcomes, crash = runner.run_cases(
            "dsc_top",
            "dsc_top",
            "tb_top_llr",
            "llr_" + "_".join(units),
            sources=rtl + placed + cells,
            parameters={"P": 16, "N": 256},
            assertions=False,
            testcase=LLR_CASE,
            extra_env={"DSC_P": "16", "DSC_N": "256", "DSC_SEED": "1"},
            seed=1,
            build_args=["-Wno-lint", "-Wno-style", "-Wno-SPECIFYIGN"],
        )
    print(f"verilator build and run {time.monotonic() - start:.0f} s, "
          f"peak memory {child_usage():.1f} GB, output in {log}")
    stops = sorted({path.rsplit(".", 1)[-1] for path in CHECKER_ERROR.findall(log.read_text())})
    if stops:
        print(f"checker errors: {', '.join(stops)}")
        return 1
    if LLR_CASE not in outcomes:
        print(f"{LLR_CASE} did not run: {crash}")
        return 1
    if outcomes[LLR_CASE] is not None:
        print(f"{LLR_CASE} failed: {outcomes[LLR_CASE]}")
        return 1
    print(f"{LLR_CASE} passed with the netlist of {', '.join(units)}")
    return 0


def read_table(path):
    """Rows of the gate-level unit table by unit name."""
    fields = ("unit", "top", "list", "parameters", "scope", "outputs", "high", "flow")
    rows = {}
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        values = line.split("\t")
        if len(values) < len(fields):
            raise SystemExit(f"{path}: row with {len(values)} fields: {line}")
        rows[values[0]] = dict(zip(fields, values))
    return rows


def parse_params(text):
    pairs = [item.split("=", 1) for item in text.split(",") if item and item != "-"]
    if any(len(pair) != 2 for pair in pairs):
        raise SystemExit(f"parameters not in NAME=VALUE form: {text}")
    return pairs


@contextlib.contextmanager
def redirected(log):
    """Send the output of this process and its children to `log`."""
    sys.stdout.flush()
    sys.stderr.flush()
    saved = os.dup(1), os.dup(2)
    with open(log, "w") as stream:
        os.dup2(stream.fileno(), 1)
        os.dup2(stream.fileno(), 2)
        try:
            yield
        finally:
            sys.stdout.flush()
            sys.stderr.flush()
            os.dup2(saved[0], 1)
            os.dup2(saved[1], 2)
            os.close(saved[0])
            os.close(saved[1])


def run_bench(args):
    from dsc_tb import runner

    if not args.bench:
        raise SystemExit("no bench given")
    runner.BUILD = args.build.resolve()
    env = dict(item.split("=", 1) for item in args.env)
    start = time.monotonic()
    runner.run(
        args.top,
        args.top,
        args.bench,
        f"{args.bench}_gate",
        sources=sources(args.netlist, args.cells),
        assertions=False,
        extra_env=env,
        build_args=["-Wno-lint", "-Wno-style"],
    )
    print(f"verilator build and run {time.monotonic() - start:.0f} s, "
          f"peak memory {child_usage():.1f} GB")
    print(f"{args.bench} passed on the {args.top} netlist")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=("reset", "llr", "bench"))
    parser.add_argument("--bench", help="cocotb module for the bench mode")
    parser.add_argument("--env", nargs="*", default=[], help="NAME=VALUE for the bench")
    parser.add_argument("--top", default="dsc_top")
    parser.add_argument("--outputs", default="", help="control outputs, comma separated")
    parser.add_argument("--high", default="", help="inputs raised after reset, comma separated")
    parser.add_argument("--netlist", type=Path)
    parser.add_argument("--table", type=Path, help="llr: the gate-level unit table")
    parser.add_argument("--gate-build", type=Path, help="llr: the folder of the units' synthesis runs")
    parser.add_argument("--cells", type=Path, required=True)
    parser.add_argument("--build", type=Path, required=True)
    args = parser.parse_args()
    args.build.mkdir(parents=True, exist_ok=True)
    if args.mode == "reset" and not args.outputs:
        raise SystemExit("no control outputs given")
    if args.mode != "llr" and not args.netlist:
        raise SystemExit("no netlist given")
    if args.mode == "llr" and not (args.table and args.gate_build):
        raise SystemExit("no unit table or synthesis folder given")
    modes = {"reset": run_reset, "llr": run_llr, "bench": run_bench}
    return modes[args.mode](args)


if __name__ == "__main__":
    sys.exit(main())
