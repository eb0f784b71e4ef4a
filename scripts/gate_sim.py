#!/usr/bin/env python3
"""Simulate a synthesized netlist with the platform's cell models.

reset: Icarus from unknown state, every listed control output known after reset.
llr: Verilator, one QPSK LLR case of tb_top_llr on dsc_top word-exact against the model.
bench: Verilator, a unit's own cocotb bench on the unit's netlist.
"""

import argparse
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


def run_llr(args):
    from dsc_tb import runner

    if args.top != "dsc_top":
        raise SystemExit("the LLR case runs on dsc_top only")
    runner.BUILD = args.build.resolve()
    start = time.monotonic()
    outcomes, crash = runner.run_cases(
        "dsc_top",
        "dsc_top",
        "tb_top_llr",
        f"llr_p16_n256_s1_{LLR_CASE}",
        sources=sources(args.netlist, args.cells),
        assertions=False,
        testcase=LLR_CASE,
        extra_env={"DSC_P": "16", "DSC_N": "256", "DSC_SEED": "1"},
        seed=1,
        build_args=["-Wno-lint", "-Wno-style"],
    )
    print(f"verilator build and run {time.monotonic() - start:.0f} s, "
          f"peak memory {child_usage():.1f} GB")
    if LLR_CASE not in outcomes:
        print(f"{LLR_CASE} did not run: {crash}")
        return 1
    if outcomes[LLR_CASE] is not None:
        print(f"{LLR_CASE} failed: {outcomes[LLR_CASE]}")
        return 1
    print(f"{LLR_CASE} passed at gate level")
    return 0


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
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--cells", type=Path, required=True)
    parser.add_argument("--build", type=Path, required=True)
    args = parser.parse_args()
    args.build.mkdir(parents=True, exist_ok=True)
    if args.mode == "reset" and not args.outputs:
        raise SystemExit("no control outputs given")
    modes = {"reset": run_reset, "llr": run_llr, "bench": run_bench}
    return modes[args.mode](args)


if __name__ == "__main__":
    sys.exit(main())
