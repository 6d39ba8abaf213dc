#!/usr/bin/env python3
"""Compile and run one cocotb test module, then fail on any failed or missing test."""
import argparse
import os
import re
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True, help="toplevel module")
    parser.add_argument("--filelist", action="append", default=[], help=".f file, relative to the repository")
    parser.add_argument("--source", action="append", default=[], help="extra source file")
    parser.add_argument("--module", required=True, help="Python test module")
    parser.add_argument("--testcase", default="", help="run only these tests (comma list)")
    parser.add_argument("--build", required=True, help="build folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE")
    parser.add_argument("--pythonpath", action="append", default=[])
    parser.add_argument("--sim-arg", action="append", default=[], help="passed to the simulator as is")
    parser.add_argument("--random-init", default="", help="module whose state starts random")
    args = parser.parse_args()

    build = Path(args.build).resolve()
    shutil.rmtree(build, ignore_errors=True)
    build.mkdir(parents=True)

    cmd = ["bash", str(ROOT / "tools" / "simulate.sh"), args.top, str(args.seed), args.random_init or "-"]
    for f in args.filelist:
        cmd += ["-F", str(ROOT / f)]
    for d in args.define:
        cmd += ["-D", d]
    for p in args.param:
        cmd += ["-G", p]
    cmd += [str(Path(s).resolve()) for s in args.source]
    cmd += args.sim_arg

    env = dict(os.environ)
    paths = [str(ROOT / "dv"), str(ROOT / "dv" / "model"), str(ROOT / "dv" / "tests")]
    paths += [str(Path(p).resolve()) for p in args.pythonpath]
    env["PYTHONPATH"] = os.pathsep.join(paths + [env.get("PYTHONPATH", "")])
    env["COCOTB_TEST_MODULES"] = args.module
    env["COCOTB_TOPLEVEL"] = args.top
    env["COCOTB_RANDOM_SEED"] = str(args.seed)
    env["COCOTB_RESULTS_FILE"] = str(build / "results.xml")
    if args.testcase:
        names = [t if "." in t else f"{args.module}.{t}" for t in args.testcase.split(",")]
        env["COCOTB_TEST_FILTER"] = "|".join("^" + re.escape(name) + "$" for name in names)

    log = build / "sim.log"
    with open(log, "w") as handle:
        rc = subprocess.run(cmd, cwd=build, env=env, stdout=handle, stderr=subprocess.STDOUT).returncode

    results = build / "results.xml"
    if not results.exists():
        print(f"FAIL {args.module}: no results file (simulator exit {rc}), see {log}")
        return 1
    tree = ET.parse(results)
    cases = list(tree.iter("testcase"))
    failed = [c.get("name") for c in cases if c.find("failure") is not None or c.find("error") is not None]
    if not cases:
        print(f"FAIL {args.module}: no test ran, see {log}")
        return 1
    for case in cases:
        status = "FAIL" if case.get("name") in failed else "PASS"
        print(f"{status} {args.module}.{case.get('name')}")
    if rc != 0:
        print(f"FAIL {args.module}: simulator exit {rc}, see {log}")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
