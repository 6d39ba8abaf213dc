#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the project and run its unit tests."""
import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(ROOT / "dv"))
from draw import read_table  # noqa: E402
from run_all import hand_down_settings  # noqa: E402

TABLE = HERE / "mutants.tsv"
WAIVERS = HERE / "waivers.txt"
MAX_WAIVED = 2
NOT_COPIED = {".git", "build", "__pycache__", ".pytest_cache", "sim_build"}

# Row results that count as a pass of the flow
ACCEPTED = {"killed", "equivalent", "waived"}


def read_waivers(path, ids):
    waivers = {}
    if not path.exists():
        return waivers
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3 or fields[1] not in ("equivalent", "waived"):
            raise SystemExit(f"{path}: expected 'ID equivalent|waived REASON': {line}")
        if fields[0] not in ids:
            raise SystemExit(f"{path}: {fields[0]} is not in the table")
        waivers[fields[0]] = (fields[1], fields[2])
    waived = [key for key, (kind, _) in waivers.items() if kind == "waived"]
    if len(waived) > MAX_WAIVED:
        raise SystemExit(f"{path}: {len(waived)} waived rows, at most {MAX_WAIVED} are allowed")
    return waivers


def unit_runs(tree, spec):
    """Named dv/run_test.py argument lists for the test column of a row."""
    runs = []
    for item in spec.split():
        path, _, pick = item.partition(":")
        args_file = tree / path
        if not args_file.exists():
            raise RuntimeError(f"{path} does not exist")
        unit = args_file.parent.name
        lines = [l.strip() for l in args_file.read_text().splitlines()]
        lines = [l for l in lines if l and not l.startswith("#")]
        numbers = [int(n) for n in pick.split(",")] if pick else range(len(lines))
        for number in numbers:
            if number >= len(lines):
                raise RuntimeError(f"{path} has no line {number}")
            runs.append((f"{unit}-{number}", shlex.split(lines[number])))
    if not runs:
        raise RuntimeError(f"no test lines in {spec}")
    return runs


def copy_tree(target):
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(ROOT, target, symlinks=True,
                    ignore=lambda folder, names: [n for n in names if n in NOT_COPIED])


def apply(tree, row):
    """Put the new text in place of the old one. Returns (line used, note)."""
    path = tree / row["file"]
    if not path.exists():
        return None, "file gone"
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        # Lines above may have been added or removed since the draw
        matches = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return None, "line gone"
        number = min(matches, key=lambda m: (abs(m - int(row["line"])), m))
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    note = "" if number == int(row["line"]) else f"found at line {number}"
    return number, note


def run_one(tree, build, name, args, seed, timeout):
    """Run one dv/run_test.py line. Returns (outcome, detail)."""
    folder = build / name
    cmd = [sys.executable, str(tree / "dv" / "run_test.py"), "--build", str(folder), "--seed", str(seed)] + args
    proc = subprocess.Popen(cmd, cwd=tree, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return "time-out", f"no result after {timeout} s"
    if proc.returncode == 0:
        return "pass", ""

    failed = [m.group(1).split(".")[-1] for m in re.finditer(r"^FAIL (\S+\.\S+)$", output, re.M)]
    if (folder / "results.xml").exists():
        if not failed:
            return "fail", "every test passed but the simulation ended in error (an RTL assertion, see sim.log)"
        more = f" and {len(failed) - 3} more" if len(failed) > 3 else ""
        return "fail", ", ".join(failed[:3]) + more

    # Without a results file, a log that never reached the testbench means the build failed
    log = folder / "sim.log"
    text = log.read_text(errors="replace") if log.exists() else ""
    if not re.search(r"cocotb\.(initialize|regression)", text):
        first = next((l.strip() for l in text.splitlines() if "error" in l.lower()), text.strip()[:200])
        return "no build", first
    return "crash", f"stopped without results, see {log}"


def run_row(row, args, waivers):
    start = time.monotonic()
    work = args.build / row["id"]
    tree = work / "tree"
    result = dict(row, result="", killed_by="", detail="")
    try:
        copy_tree(tree)
        number, note = apply(tree, row)
        if number is None:
            result.update(result=note, detail=f"{row['file']}:{row['line']}")
            return finish(result, start)
        result["detail"] = note
        if args.dry_run:
            result["result"] = "applied"
            return finish(result, start)

        outcomes = []
        for name, run_args in unit_runs(tree, row["test"]):
            outcome, detail = run_one(tree, work, name, run_args, args.seed, args.timeout)
            outcomes.append((name, outcome, detail))
            if outcome != "pass" and not args.all_tests:
                break
        failing = [(n, d) for n, o, d in outcomes if o == "fail"]
        others = [(n, o, d) for n, o, d in outcomes if o not in ("pass", "fail")]
        if failing:
            result.update(result="killed", killed_by=" ".join(n for n, _ in failing),
                          detail="; ".join(d for _, d in failing))
        elif others:
            name, outcome, detail = others[0]
            result.update(result=outcome, killed_by="", detail=f"{name}: {detail}")
        elif row["id"] in waivers:
            kind, reason = waivers[row["id"]]
            result.update(result=kind, detail=reason)
        else:
            result["result"] = "survived"
    except Exception as error:  # a row that cannot run is reported, never skipped
        result.update(result="error", detail=str(error))
    if not args.keep and result["result"] in ("killed", "survived", "equivalent", "waived"):
        shutil.rmtree(tree, ignore_errors=True)
    return finish(result, start)


def finish(result, start):
    result["seconds"] = f"{time.monotonic() - start:.0f}"
    return result


def newest_source(unit_folder):
    """Latest change to the RTL, the testbench code or the unit's own bench."""
    folders = [ROOT / "rtl", ROOT / "dv" / "tb", ROOT / "dv" / "model", unit_folder]
    # Python's byte-code caches are written by the test stage itself, so they do not count
    times = [p.stat().st_mtime for folder in folders if folder.exists() for p in folder.rglob("*")
             if p.is_file() and "__pycache__" not in p.parts]
    return max(times, default=0.0)


def earlier_pass(unit_spec, args):
    """True when the test stage of the same build already passed every line of the spec on this tree."""
    if args.baseline_from is None:
        return False
    try:
        runs = unit_runs(ROOT, unit_spec)
    except RuntimeError:
        return False
    unit_folder = (ROOT / unit_spec.split()[0].partition(":")[0]).parent
    newest = newest_source(unit_folder)
    for name, _ in runs:
        results = args.baseline_from / name / "results.xml"
        if not results.exists() or results.stat().st_mtime < newest:
            return False
        cases = list(ET.parse(results).iter("testcase"))
        if not cases or any(case.find(tag) is not None for case in cases for tag in ("failure", "error", "skipped")):
            return False
    return True


def baseline(unit_spec, args):
    """Run a unit's tests on an unchanged copy, so that a kill means something."""
    if earlier_pass(unit_spec, args):
        print(f"baseline {unit_spec}: passed in {args.baseline_from} on the same tree", flush=True)
        return "", ""
    work = args.build / "baseline" / unit_spec.split("/")[-2]
    tree = work / "tree"
    copy_tree(tree)
    try:
        runs = unit_runs(tree, unit_spec)
    except RuntimeError as error:
        return "no tests", str(error)
    for name, run_args in runs:
        outcome, detail = run_one(tree, work, name, run_args, args.seed, args.timeout)
        if outcome != "pass":
            return "baseline fails", f"{name} {outcome} without a mutant: {detail}"
    return "", ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--waivers", type=Path, default=WAIVERS)
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--ids", default="", help="comma list of rows to run")
    parser.add_argument("--units", default="", help="comma list of units whose rows run")
    parser.add_argument("-j", "--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per test line")
    parser.add_argument("--all-tests", action="store_true", help="go on after the first failing test line")
    parser.add_argument("--no-baseline", action="store_true", help="skip the unchanged run of each unit")
    parser.add_argument("--baseline-from", type=Path, default=None,
                        help="test build whose passing unit runs, newer than every source, stand for the unchanged run")
    parser.add_argument("--dry-run", action="store_true", help="apply the rows to copies and stop")
    parser.add_argument("--keep", action="store_true", help="keep the copies of judged rows")
    args = parser.parse_args()
    args.build = args.build.resolve()
    hand_down_settings()
    if args.baseline_from is not None:
        args.baseline_from = args.baseline_from.resolve()

    rows = read_table(args.table)
    ids = {row["id"] for row in rows}
    if len(ids) != len(rows):
        raise SystemExit(f"{args.table}: duplicate ids")
    waivers = read_waivers(args.waivers, ids)

    # Selection
    if args.ids:
        wanted = set(args.ids.split(","))
        if wanted - ids:
            raise SystemExit(f"not in the table: {', '.join(sorted(wanted - ids))}")
        rows = [row for row in rows if row["id"] in wanted]
    if args.units:
        units = set(args.units.split(","))
        unknown = units - {row["unit"] for row in rows}
        if unknown:
            raise SystemExit(f"no rows for {', '.join(sorted(unknown))}")
        rows = [row for row in rows if row["unit"] in units]
    if not rows:
        raise SystemExit("no rows selected")
    args.build.mkdir(parents=True, exist_ok=True)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Unchanged runs first
        broken = {}
        if not args.no_baseline and not args.dry_run:
            specs = sorted({row["test"] for row in rows})
            for spec, (problem, detail) in zip(specs, pool.map(lambda s: baseline(s, args), specs)):
                if problem:
                    broken[spec] = (problem, detail)
                    print(f"baseline {spec}: {problem}, {detail}", flush=True)
        runnable = []
        for row in rows:
            if row["test"] in broken:
                problem, detail = broken[row["test"]]
                results.append(dict(row, result=problem, killed_by="", detail=detail, seconds="0"))
            else:
                runnable.append(row)

        futures = [pool.submit(run_row, row, args, waivers) for row in runnable]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            results.append(result)
            print(f"{result['id']} {result['unit']} {result['class']}: {result['result']} "
                  f"{result['killed_by']} {result['detail']} ({result['seconds']} s)".rstrip(), flush=True)

    # Results table
    results.sort(key=lambda r: r["id"])
    columns = ["id", "file", "line", "unit", "class", "result", "killed_by", "detail", "seconds"]
    report = args.build / "results.tsv"
    with open(report, "w") as handle:
        handle.write("\t".join(columns) + "\n")
        for result in results:
            handle.write("\t".join(str(result[c]).replace("\t", " ") for c in columns) + "\n")

    counts = {}
    for result in results:
        counts[result["result"]] = counts.get(result["result"], 0) + 1
    print(", ".join(f"{n} {k}" for k, n in sorted(counts.items())) + f"; table in {report}")
    if args.dry_run:
        return 0 if set(counts) <= {"applied"} else 1
    return 0 if set(counts) <= ACCEPTED else 1


if __name__ == "__main__":
    sys.exit(main())
