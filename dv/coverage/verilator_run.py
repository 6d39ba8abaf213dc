#!/usr/bin/env python3
"""Build or run one cocotb testbench on Verilator with coverage counters."""
import argparse
import json
import os
import shutil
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
    # Make variables given in MAKEFLAGS override those of verilated.mk. The optimisation level only
    # changes how fast the model's C++ runs, never which counters it holds. Every model compiles the
    # same run-time library with the same flags (about 35 s of processor time), so an object cache
    # shared by the models of one build folder compiles it once.
    overrides = []
    if spec.get("opt_fast"):
        overrides.append(f"OPT_FAST={spec['opt_fast']}")
    if spec.get("object_cache") and shutil.which("ccache"):
        overrides.append("OBJCACHE=ccache")
        os.environ["CCACHE_DIR"] = spec["object_cache"]
    elif spec.get("object_cache"):
        print("ccache not found, so every model compiles the run-time library itself")
    if overrides:
        os.environ["MAKEFLAGS"] = " ".join(overrides)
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
