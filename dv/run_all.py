#!/usr/bin/env python3
"""Run every simulation and pytest suite of the project and summarize."""
import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
PYTEST_SUITES = ["dv/model", "dv/tests"]


def load_known_failures():
    known = {}
    if KNOWN_FAILURES.exists():
        for line in KNOWN_FAILURES.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def hand_down_settings():
    """Ask once for the cocotb settings that every run's simulator script would otherwise look up itself."""
    proc = subprocess.run(["bash", str(ROOT / "tools" / "simulate.sh"), "--settings"], capture_output=True, text=True)
    if proc.returncode != 0:
        return
    for line in proc.stdout.splitlines():
        name, _, value = line.partition("=")
        os.environ[name] = value


def simulation_runs(only):
    runs = []
    sources = []
    if only in (None, "unit"):
        sources += sorted(ROOT.glob("dv/unit/*/run.args"))
        sources += sorted(ROOT.glob("formal/sim/run.args"))
    if only in (None, "top"):
        sources += sorted(ROOT.glob("dv/top/run.args"))
    if only == "perf":
        sources += sorted(ROOT.glob("dv/top/perf.args"))
    for args_file in sources:
        group = {"sim": "formal", "top": args_file.stem.replace("run", "top")}.get(
            args_file.parent.name, args_file.parent.name)
        lines = [l.strip() for l in args_file.read_text().splitlines()]
        lines = [l for l in lines if l and not l.startswith("#")]
        for number, line in enumerate(lines):
            runs.append((f"{group}-{number}", shlex.split(line)))
    return runs


def exit_name(name, args):
    """Name of a run whose simulator failed with every test passed: the test when the run has only one."""
    module = args[args.index("--module") + 1] if "--module" in args else None
    cases = args[args.index("--testcase") + 1].split(",") if "--testcase" in args else []
    if module and len(cases) == 1:
        return f"{module}.{cases[0]}.exit"
    return f"{name}.run"


def run_simulation(name, args, build, seed):
    cmd = [sys.executable, str(ROOT / "dv" / "run_test.py"), "--build", str(build / name), "--seed", str(seed)]
    cmd += args
    start = time.monotonic()
    proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    elapsed = time.monotonic() - start
    results = []
    for line in proc.stdout.splitlines():
        match = re.match(r"^(PASS|FAIL) (\S+)$", line.strip())
        if match and "." in match.group(2):
            results.append((match.group(2), match.group(1) == "PASS"))
    errors = [l for l in proc.stdout.splitlines() if l.startswith("FAIL ") and ":" in l]
    if proc.returncode != 0 and not any(not ok for _, ok in results):
        results.append((f"{exit_name(name, args)}", False))
    return name, results, errors + proc.stderr.splitlines()[-5:], elapsed


def run_pytest(build):
    suites = [s for s in PYTEST_SUITES if (ROOT / s).exists()]
    if not suites:
        return "pytest", [], [], 0.0
    junit = build / "pytest.xml"
    build.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    proc = subprocess.run([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
                           f"--junitxml={junit}", *suites], cwd=ROOT, capture_output=True, text=True)
    elapsed = time.monotonic() - start
    results = []
    if junit.exists():
        for case in ET.parse(junit).iter("testcase"):
            name = f"{case.get('classname')}.{case.get('name')}"
            failed = case.find("failure") is not None or case.find("error") is not None
            skipped = case.find("skipped") is not None
            results.append((name, not failed and not skipped))
    if proc.returncode not in (0, 1) or not results:
        results.append(("pytest.run", False))
    return "pytest", results, proc.stdout.splitlines()[-15:], elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", choices=["unit", "top", "pytest", "perf"])
    args = parser.parse_args()

    build = Path(args.build).resolve()
    known = load_known_failures()
    hand_down_settings()
    runs = simulation_runs(args.only)
    # The top-level runs are the longest, so they start first and the short unit runs fill in behind them
    runs.sort(key=lambda run: not run[0].startswith("top-"))

    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_simulation, name, run_args, build, args.seed) for name, run_args in runs]
        if args.only in (None, "pytest"):
            futures.append(pool.submit(run_pytest, build / "pytest"))
        for future in concurrent.futures.as_completed(futures):
            name, results, notes, elapsed = future.result()
            outcomes.append((name, results, notes, elapsed))
            print(f"-- {name}: {len(results)} tests in {elapsed:.0f} s", flush=True)

    passed = failed = known_failed = unexpected_pass = 0
    for name, results, notes, _ in sorted(outcomes):
        for test, ok in results:
            if test in known:
                if ok:
                    unexpected_pass += 1
                    print(f"XPASS {test} (listed as a known issue, now passes)")
                else:
                    known_failed += 1
                    print(f"XFAIL {test} ({known[test]})")
            elif ok:
                passed += 1
                print(f"PASS  {test}")
            else:
                failed += 1
                print(f"FAIL  {test}")
                for note in notes:
                    print(f"      {note}")

    if passed + failed + known_failed + unexpected_pass == 0:
        print("no test ran")
        return 1
    print(f"known issues: {known_failed} failing as listed, {unexpected_pass} listed but passing")
    print(f"{passed + unexpected_pass} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
