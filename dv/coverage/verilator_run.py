#!/usr/bin/env python3
"""Build or run one cocotb testbench on Verilator with coverage counters."""
import argparse
import json
import sys
from pathlib import Path

from cocotb_tools.runner import get_runner

BUILD_OPTIONS = [
    "--coverage-line",
    "--coverage-user",
    "--assert",
    "--timing",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
]


def build(spec):
    runner = get_runner("verilator")
    runner.build(
        sources=spec["sources"],
        includes=spec["includes"],
        defines=spec["defines"],
        parameters=spec["parameters"],
        hdl_toplevel=spec["top"],
        build_args=BUILD_OPTIONS,
        build_dir=spec["model"],
        timescale=("1ns", "1ps"),
        log_file=str(Path(spec["model"]) / "build.log"),
    )


def test(spec):
    # Random state covers the whole model here, not one module, because the
    # simulator fills every variable from one seed at time zero.
    plusargs = [f"+verilator+coverage+file+{spec['coverage']}"]
    if spec["random_init"]:
        plusargs += ["+verilator+rand+reset+2", f"+verilator+seed+{spec['seed']}"]

    runner = get_runner("verilator")
    runner.test(
        test_module=spec["module"],
        hdl_toplevel=spec["top"],
        hdl_toplevel_lang="verilog",
        build_dir=spec["model"],
        test_dir=spec["run"],
        seed=spec["seed"],
        test_filter=spec["test_filter"] or None,
        plusargs=plusargs,
        results_xml=str(Path(spec["run"]) / "results.xml"),
        log_file=str(Path(spec["run"]) / "sim.log"),
    )


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("step", choices=["build", "test"])
    parser.add_argument("spec", help="JSON file describing the build or run")
    args = parser.parse_args()

    spec = json.loads(Path(args.spec).read_text())
    if args.step == "build":
        build(spec)
    else:
        test(spec)
    return 0


if __name__ == "__main__":
    sys.exit(main())
