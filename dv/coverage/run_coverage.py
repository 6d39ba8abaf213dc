#!/usr/bin/env python3
"""Line, branch and cover point coverage of the RTL over every unit and top-level run."""
import argparse
import concurrent.futures
import fnmatch
import hashlib
import json
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = Path(__file__).resolve().parent
EXCLUSIONS = HERE / "exclusions.txt"
TOP_RUNS = HERE / "top_runs.txt"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
TARGET = 90.0
BUILD_TIMEOUT = 1800
# C++ optimisation of each model's hot code (OPT_FAST of verilated.mk). At -O1 the model of bby_top
# built in 307 s against 542 s at the default -Os on one core, and test_block_rate_limit ran in 13 s
# against 17 s. The unit models gained nothing from it.
TOP_MODEL_OPT = "-O1"
UNIT_MODEL_OPT = "-Os"
RUN_TIMEOUT = 1800


class FlowError(Exception):
    pass


# Run lines

def run_line_parser():
    parser = argparse.ArgumentParser(prog="run.args", add_help=False, exit_on_error=False)
    parser.add_argument("--top", required=True)
    parser.add_argument("--filelist", action="append", default=[])
    parser.add_argument("--source", action="append", default=[])
    parser.add_argument("--module", required=True)
    parser.add_argument("--testcase", default="")
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--pythonpath", action="append", default=[])
    parser.add_argument("--sim-arg", action="append", default=[])
    parser.add_argument("--random-init", default="")
    return parser


def collect_runs(only, units):
    sources = []
    if only in (None, "unit"):
        sources += sorted(ROOT.glob("dv/unit/*/run.args"))
    if only in (None, "top"):
        sources += sorted(ROOT.glob("dv/top/run.args"))
    if units:
        sources = [source for source in sources if source.parent.name in units]
        missing = set(units) - {source.parent.name for source in sources}
        if missing:
            raise FlowError(f"no run.args for {', '.join(sorted(missing))}")
    parser = run_line_parser()
    runs = []
    for args_file in sources:
        group = args_file.parent.name
        lines = [line.strip() for line in args_file.read_text().splitlines()]
        lines = [line for line in lines if line and not line.startswith("#")]
        for number, line in enumerate(lines):
            name = f"{group}-{number}"
            try:
                options, unknown = parser.parse_known_args(shlex.split(line))
            except (argparse.ArgumentError, SystemExit) as error:
                raise FlowError(f"{args_file.relative_to(ROOT)} line {number + 1}: {error}")
            if unknown:
                raise FlowError(f"{args_file.relative_to(ROOT)} line {number + 1}: unknown {unknown}")
            runs.append((name, options))
    return runs


def run_identity(options):
    words = [options.module, options.testcase or "*"]
    if options.random_init:
        words += ["--random-init", options.random_init]
    for flag, values in (("--define", options.define), ("--param", options.param), ("--sim-arg", options.sim_arg)):
        for value in values:
            words += [flag, value]
    return " ".join(words)


def load_top_selection():
    if not TOP_RUNS.exists():
        raise FlowError(f"{TOP_RUNS.relative_to(ROOT)} not found")
    selection = {}
    for number, raw in enumerate(TOP_RUNS.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ", 2)]
        if len(fields) != 3 or not all(fields) or fields[0] not in ("measure", "skip"):
            raise FlowError(f"{TOP_RUNS.relative_to(ROOT)} line {number}: needs measure or skip, run and reason")
        action, identity, reason = fields
        identity = " ".join(identity.split())
        if identity in selection:
            raise FlowError(f"{TOP_RUNS.relative_to(ROOT)} line {number}: {identity} is named twice")
        selection[identity] = {"measure": action == "measure", "reason": reason, "line": number}
    return selection


def select_top_runs(runs):
    # Every top-level line must be named, so a new test is never left out
    # without a written reason.
    selection = load_top_selection()
    named = set()
    for name, options in runs:
        if not name.startswith("top-"):
            continue
        identity = run_identity(options)
        if identity not in selection:
            raise FlowError(f"dv/top/run.args line {int(name.split('-')[1]) + 1} ({identity}) is not named in "
                            f"{TOP_RUNS.relative_to(ROOT)}. Add it as measure or skip, with a reason.")
        if identity in named:
            raise FlowError(f"dv/top/run.args holds {identity} twice")
        named.add(identity)
    stale = [f"line {entry['line']} ({identity})" for identity, entry in selection.items() if identity not in named]
    if stale and named:
        raise FlowError(f"{TOP_RUNS.relative_to(ROOT)} names runs that dv/top/run.args does not hold: "
                        + ", ".join(stale))
    return selection


def load_known_failures():
    known = set()
    if KNOWN_FAILURES.exists():
        for line in KNOWN_FAILURES.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                known.add(line.split()[0])
    return known


def test_filter(module, testcase):
    if not testcase:
        return ""
    names = [t if "." in t else f"{module}.{t}" for t in testcase.split(",")]
    return "|".join("^" + re.escape(name) + "$" for name in names)


# File lists

def expand_filelist(path, sources, includes, defines):
    path = path.resolve()
    if not path.exists():
        raise FlowError(f"file list {path} not found")
    tokens = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith("#"):
            tokens += shlex.split(line)
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token in ("-F", "-f"):
            index += 1
            expand_filelist(path.parent / tokens[index], sources, includes, defines)
        elif token.startswith("+incdir+"):
            includes += [str((path.parent / d).resolve()) for d in token[8:].split("+") if d]
        elif token.startswith("+define+"):
            defines += [d for d in token[8:].split("+") if d]
        elif token.startswith(("-", "+")):
            raise FlowError(f"{path}: option {token} is not understood by the coverage flow")
        else:
            source = (path.parent / token).resolve()
            if not source.exists():
                raise FlowError(f"{path}: source {token} not found")
            if str(source) not in sources:
                sources.append(str(source))
        index += 1


def model_spec(options, models, opt_fast):
    sources, includes, defines = [], [], []
    for filelist in options.filelist:
        expand_filelist(ROOT / filelist, sources, includes, defines)
    for source in options.source:
        resolved = (ROOT / source).resolve()
        if not resolved.exists():
            raise FlowError(f"source {source} not found")
        if str(resolved) not in sources:
            sources.append(str(resolved))
    defines += options.define

    define_map = {}
    for define in defines:
        key, _, value = define.partition("=")
        define_map[key] = value or "1"
    parameters = {}
    for param in options.param:
        key, _, value = param.partition("=")
        parameters[key] = value

    key = json.dumps([options.top, sources, includes, define_map, parameters], sort_keys=True)
    digest = hashlib.sha1(key.encode()).hexdigest()[:8]
    name = f"{options.top}-{digest}"
    return {
        "name": name,
        "top": options.top,
        "sources": sources,
        "includes": includes,
        "defines": define_map,
        "parameters": parameters,
        "model": str(models / name),
        "opt_fast": opt_fast,
        "object_cache": str(models.parent / "object_cache"),
    }


# Build and run

def model_opt(name, args):
    if args.opt_fast:
        return args.opt_fast
    return TOP_MODEL_OPT if name.startswith("top-") else UNIT_MODEL_OPT


def worker(step, spec, spec_file, log, timeout, pythonpath):
    spec_file.write_text(json.dumps(spec, indent=1))
    env = dict(os.environ)
    env["PYTHONPATH"] = os.pathsep.join(pythonpath + [env.get("PYTHONPATH", "")])
    cmd = [sys.executable, str(HERE / "verilator_run.py"), step, str(spec_file)]
    with open(log, "w") as handle:
        try:
            return subprocess.run(cmd, cwd=ROOT, env=env, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            handle.write(f"\ncoverage flow: stopped after {timeout} s\n")
            return "timeout"


def model_current(model):
    path = Path(model["model"])
    binary = path / model["top"]
    spec = path / "spec.json"
    if not binary.exists() or not spec.exists() or json.loads(spec.read_text()) != model:
        return False
    newest = max(Path(source).stat().st_mtime for source in model["sources"] + [str(HERE / "verilator_run.py")])
    return newest < binary.stat().st_mtime


def build_model(model):
    path = Path(model["model"])
    if model_current(model):
        return True, "", 0.0
    shutil.rmtree(path, ignore_errors=True)
    path.mkdir(parents=True)
    start = time.monotonic()
    rc = worker("build", model, path / "spec.json", path / "worker.log", BUILD_TIMEOUT, [])
    binary = path / model["top"]
    ok = rc == 0 and binary.exists()
    return ok, f"exit {rc}" if not ok else "", time.monotonic() - start


def run_test(run):
    path = Path(run["run"])
    shutil.rmtree(path, ignore_errors=True)
    path.mkdir(parents=True)
    pythonpath = [str(ROOT / "dv"), str(ROOT / "dv" / "model"), str(ROOT / "dv" / "tests")]
    pythonpath += [str((ROOT / p).resolve()) for p in run["pythonpath"]]
    start = time.monotonic()
    rc = worker("test", run, path / "spec.json", path / "worker.log", RUN_TIMEOUT, pythonpath)
    elapsed = time.monotonic() - start

    results = path / "results.xml"
    if not results.exists():
        return [], f"no results file (exit {rc})", elapsed
    cases = list(ET.parse(results).iter("testcase"))
    if not cases:
        return [], f"no test ran (exit {rc})", elapsed
    outcomes = []
    for case in cases:
        failed = case.find("failure") is not None or case.find("error") is not None
        outcomes.append((case.get("name"), not failed))
    problem = ""
    if rc != 0:
        problem = f"simulator exit {rc}"
    elif not Path(run["coverage"]).exists():
        problem = "no coverage file"
    return outcomes, problem, elapsed


def share_results(plan, twin):
    path = Path(twin["run"])
    shutil.rmtree(path, ignore_errors=True)
    path.mkdir(parents=True)
    for name in ("results.xml", "coverage.dat"):
        if (Path(plan["run"]) / name).exists():
            shutil.copy(Path(plan["run"]) / name, path / name)
    (path / "same_run.txt").write_text(f"the same run as {plan['name']}, in {plan['run']}\n")


# Exclusions

def matching_endif(lines, start):
    depth = 0
    for number in range(start, len(lines)):
        text = lines[number].strip()
        if text.startswith(("`ifdef", "`ifndef")):
            depth += 1
        elif text.startswith("`endif"):
            depth -= 1
            if depth == 0:
                return number
    raise FlowError(f"no `endif for line {start + 1}")


def load_exclusions(rtl_files):
    if not EXCLUSIONS.exists():
        raise FlowError(f"{EXCLUSIONS.relative_to(ROOT)} not found")
    entries = []
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ", 2)]
        if len(fields) != 3 or not all(fields):
            raise FlowError(f"exclusions line {number}: needs file pattern, selector and reason")
        pattern, selector, reason = fields
        kind, _, argument = selector.partition(" ")
        if kind not in ("region", "function", "line") or not argument:
            raise FlowError(f"exclusions line {number}: selector must be 'region TEXT', 'function NAME...' "
                            "or 'line REGEX'")
        entries.append((number, pattern, kind, argument.strip(), reason))

    excluded = {}
    for number, pattern, kind, argument, reason in entries:
        hits = 0
        for path in rtl_files:
            if not fnmatch.fnmatch(str(path.relative_to(ROOT)), pattern):
                continue
            lines = path.read_text().splitlines()
            marked = excluded.setdefault(str(path), {})
            for index, text in enumerate(lines):
                if kind == "region" and text.strip().startswith(argument):
                    for covered in range(index, matching_endif(lines, index) + 1):
                        marked[covered + 1] = number
                    hits += 1
                elif kind == "function" and re.match(r"\s*function\b.*\b(" + "|".join(argument.split()) + r")\s*\(", text):
                    end = next(n for n in range(index, len(lines)) if lines[n].strip().startswith("endfunction"))
                    for covered in range(index, end + 1):
                        marked[covered + 1] = number
                    hits += 1
                elif kind == "line" and re.search(argument, text):
                    marked[index + 1] = number
                    hits += 1
        if kind == "function" and hits < len(argument.split()):
            raise FlowError(f"exclusions line {number}: only {hits} of the functions '{argument}' found")
        if hits == 0:
            raise FlowError(f"exclusions line {number}: '{pattern} | {kind} {argument}' matches nothing")
    return entries, excluded


# Merge and report

ARMS = {("branch", "if"), ("branch", "else"), ("branch", "cond_then"), ("branch", "cond_else"),
        ("line", "if"), ("line", "elsif"), ("line", "else"), ("line", "case")}


def read_points(path):
    points = []
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if match:
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            points.append((fields, int(match.group(2))))
    if not points:
        raise FlowError(f"{path} holds no coverage point")
    return points


def source_figures(points):
    # Instances of one source point are summed, so a line counts as soon as
    # any instance or testbench reaches it.
    merged = {}
    for fields, count in points:
        if fields.get("t") not in ("line", "branch"):
            continue
        key = (str(Path(fields["f"]).resolve()), fields["l"], fields.get("n", ""), fields["t"], fields.get("o", ""),
               fields.get("S", fields["l"]))
        merged[key] = merged.get(key, 0) + count

    files = {}
    for (name, line, column, kind, comment, span), count in merged.items():
        entry = files.setdefault(name, {"lines": {}, "branches": {}})
        for part in span.split(","):
            first, _, last = part.partition("-")
            for number in range(int(first), int(last or first) + 1):
                entry["lines"][number] = max(entry["lines"].get(number, 0), count)
        if (kind, comment) in ARMS:
            entry["branches"][(int(line), column, comment, span)] = count
    return files


def user_points(points):
    found = {}
    for fields, count in points:
        if fields.get("t") == "user" or fields.get("page", "").startswith("v_user"):
            key = (fields.get("f", "?"), fields.get("l", "?"), fields.get("o", ""))
            found[key] = found.get(key, 0) + count
    return [(file, line, name, count) for (file, line, name), count in sorted(found.items())]


def reached(points, excluded):
    found = set()
    for name, data in source_figures(points).items():
        marks = excluded.get(name, {})
        found |= {("line", Path(name).name, number) for number, count in data["lines"].items()
                  if count > 0 and number not in marks}
        found |= {("branch", Path(name).name, key[0], key[1], key[2]) for key, count in data["branches"].items()
                  if count > 0 and key[0] not in marks}
    found |= {("cover", Path(file).name, line, name) for file, line, name, count in user_points(points) if count > 0}
    return found


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figures(info, rtl_files, compiled, excluded):
    rows = []
    for path in rtl_files:
        key = str(path)
        name = str(path.relative_to(ROOT))
        if key not in compiled:
            rows.append({"file": name, "measured": False})
            continue
        data = info.get(key, {"lines": {}, "branches": {}})
        marks = excluded.get(key, {})
        lines = {n: c for n, c in data["lines"].items() if n not in marks}
        branches = {k: c for k, c in data["branches"].items() if k[0] not in marks}
        rows.append({
            "file": name,
            "measured": True,
            "lines": len(lines),
            "lines_hit": sum(1 for c in lines.values() if c > 0),
            "lines_excluded": len(data["lines"]) - len(lines),
            "branches": len(branches),
            "branches_hit": sum(1 for c in branches.values() if c > 0),
            "branches_excluded": len(data["branches"]) - len(branches),
            "missed_lines": sorted(n for n, c in lines.items() if c == 0),
            "missed_branches": sorted(f"{k[0]}:{k[2]}" for k, c in branches.items() if c == 0),
        })
    return rows


def print_table(rows):
    print(f"{'file':32} {'lines':>15} {'branches':>15} {'excluded':>9}")
    for row in rows:
        if not row["measured"]:
            print(f"{row['file']:32} {'not measured':>15}")
            continue
        if row["lines"] == 0 and row["branches"] == 0:
            print(f"{row['file']:32} {'no points':>15}")
            continue
        lines = f"{row['lines_hit']}/{row['lines']} {percent(row['lines_hit'], row['lines']):5.1f}%"
        branches = f"{row['branches_hit']}/{row['branches']} {percent(row['branches_hit'], row['branches']):5.1f}%"
        excluded = f"{row['lines_excluded']}+{row['branches_excluded']}"
        print(f"{row['file']:32} {lines:>15} {branches:>15} {excluded:>9}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, help="build folder")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", choices=["unit", "top"], help="measure one group of runs")
    parser.add_argument("--unit", action="append", default=[], help="measure the runs of this unit only")
    parser.add_argument("--random-init", action="store_true",
                        help="start the lines that ask for it from random state (fails under Verilator, see doc)")
    parser.add_argument("--opt-fast", default="", help="C++ optimisation of every model, such as -O0 or -Os")
    parser.add_argument("--report-only", action="store_true", help="merge the coverage files of the last runs")
    parser.add_argument("--all-top", action="store_true",
                        help="measure the skipped top-level lines too and check that they add nothing")
    args = parser.parse_args()

    missing_tools = [tool for tool in ("verilator", "verilator_coverage") if not shutil.which(tool)]
    if missing_tools:
        print(f"FAIL coverage flow: {' and '.join(missing_tools)} not found")
        return 1

    build = Path(args.build).resolve()
    rtl_files = sorted((ROOT / "rtl").glob("*.sv"))
    failures = []

    # Runs and models
    try:
        runs = collect_runs(args.only, args.unit)
        entries, excluded = load_exclusions(rtl_files)
        selection = select_top_runs(runs)
        models = {}
        plans = []
        skipped = []
        for name, options in runs:
            choice = selection.get(run_identity(options)) if name.startswith("top-") else None
            if choice and not choice["measure"]:
                skipped.append({"run": name, "test": run_identity(options), "reason": choice["reason"]})
                if not args.all_top:
                    continue
            model = model_spec(options, build / "models", model_opt(name, args))
            models[model["name"]] = model
            notes = []
            if options.random_init and not args.random_init:
                notes.append("starts from zero state, not from random state")
            if options.sim_arg:
                notes.append("simulator options not carried over: " + " ".join(options.sim_arg))
            plans.append({
                "name": name,
                "model": model["model"],
                "model_name": model["name"],
                "top": options.top,
                "module": options.module,
                "pythonpath": options.pythonpath,
                "test_filter": test_filter(options.module, options.testcase),
                "seed": args.seed,
                "random_init": bool(options.random_init) and args.random_init,
                "run": str(build / "runs" / name),
                "coverage": str(build / "runs" / name / "coverage.dat"),
                "notes": notes,
                "skipped": bool(choice and not choice["measure"]),
                "identity": run_identity(options),
            })
    except FlowError as error:
        print(f"FAIL coverage flow: {error}")
        return 1
    if not plans:
        print("FAIL coverage flow: no run.args line found")
        return 1

    # Under Verilator a --random-init line starts from zero state, and then it can be exactly the run of
    # another line: the same model, test filter and seed. Such a line takes that run's results.
    first = {}
    for plan in plans:
        key = (plan["model_name"], plan["module"], plan["test_filter"], plan["seed"], plan["random_init"],
               tuple(plan["pythonpath"]))
        if key in first:
            plan["same_as"] = first[key]
        else:
            first[key] = plan

    # Build every distinct model once and start its runs as soon as it is ready
    known = load_known_failures()
    for skip in skipped:
        state = "measured for the check" if args.all_top else "not measured"
        print(f"skip {skip['run']} ({skip['test']}), {state}: {skip['reason']}")
    if not args.report_only:
        shutil.rmtree(build / "runs", ignore_errors=True)
        print(f"{len(plans)} runs on {len(models)} models, {args.jobs} jobs", flush=True)
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            # Largest models first, so the longest build and its runs do not come last
            order = sorted(models, key=lambda name: -len(models[name]["sources"]))
            pending = {pool.submit(build_model, models[name]): ("build", name) for name in order}
            while pending:
                done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
                for future in done:
                    step, subject = pending.pop(future)
                    if step == "build":
                        ok, problem, elapsed = future.result()
                        print(f"-- build {subject}: {'ok' if ok else 'FAIL ' + problem} in {elapsed:.0f} s", flush=True)
                        if not ok:
                            failures.append(f"build {subject}: {problem}, see {models[subject]['model']}/build.log")
                        for plan in plans:
                            if plan["model_name"] != subject or plan.get("same_as"):
                                continue
                            if ok:
                                pending[pool.submit(run_test, plan)] = ("run", plan)
                            else:
                                failures.append(f"run {plan['name']}: model {subject} did not build")
                        continue

                    plan = subject
                    outcomes, problem, elapsed = future.result()
                    twins = [other for other in plans if other.get("same_as") is plan]
                    for twin in twins:
                        share_results(plan, twin)
                    for member in [plan] + twins:
                        names = {name: f"{member['module']}.{name}" for name, _ in outcomes}
                        failed = [name for name, passed in outcomes if not passed and names[name] not in known]
                        expected = [name for name, passed in outcomes if not passed and names[name] in known]
                        status = "ok" if not failed and not problem else "FAIL"
                        member["status"] = "passed" if status == "ok" else "failed"
                        timing = f"in {elapsed:.0f} s" if member is plan else f"as the same run as {plan['name']}"
                        print(f"-- run {member['name']}: {len(outcomes)} tests, {len(failed)} failed, "
                              f"{len(expected)} known failures, {status} {timing}", flush=True)
                        for note in member["notes"]:
                            print(f"   note: {note}")
                        for name in expected:
                            print(f"   XFAIL {names[name]} (listed as a known issue)")
                        for name, passed in outcomes:
                            if passed and names[name] in known:
                                print(f"   XPASS {names[name]} (listed as a known issue, passes here)")
                        for name in failed:
                            failures.append(f"run {member['name']}: {name} failed, see {plan['run']}/sim.log")
                        if problem:
                            failures.append(f"run {member['name']}: {problem}, see {plan['run']}/sim.log")

    # Merge
    data_files = [plan["coverage"] for plan in plans if Path(plan["coverage"]).exists()]
    missing = [plan["name"] for plan in plans if not Path(plan["coverage"]).exists()]
    if missing and args.report_only:
        failures += [f"run {name}: no coverage file" for name in missing]
    if not data_files:
        print("FAIL coverage flow: no coverage file to merge")
        for failure in failures:
            print(f"FAIL {failure}")
        return 1
    merged = build / "merged.dat"
    annotate = build / "annotate"
    shutil.rmtree(annotate, ignore_errors=True)
    for cmd in (["verilator_coverage", "--write", str(merged)] + data_files,
                ["verilator_coverage", "--annotate", str(annotate), "--annotate-min", "1", str(merged)]):
        proc = subprocess.run(cmd, capture_output=True, text=True)
        if proc.returncode != 0:
            print(f"FAIL coverage flow: {' '.join(cmd[:2])} exit {proc.returncode}\n{proc.stderr}")
            return 1
    try:
        points = read_points(merged)
    except FlowError as error:
        print(f"FAIL coverage flow: {error}")
        return 1
    info = source_figures(points)

    # Figures of the RTL files
    compiled = set()
    for plan in plans:
        if Path(plan["coverage"]).exists():
            compiled.update(models[plan["model_name"]]["sources"])
    partial = bool(args.only or args.unit)
    rows = figures(info, rtl_files, compiled, excluded)
    if partial:
        rows = [row for row in rows if row["measured"]]
    measured = [row for row in rows if row["measured"]]
    lines = sum(row["lines"] for row in measured)
    lines_hit = sum(row["lines_hit"] for row in measured)
    branches = sum(row["branches"] for row in measured)
    branches_hit = sum(row["branches_hit"] for row in measured)
    line_total = percent(lines_hit, lines)
    branch_total = percent(branches_hit, branches)
    print()
    print_table(rows)
    print(f"{'total':32} {f'{lines_hit}/{lines} {line_total:5.1f}%':>15} "
          f"{f'{branches_hit}/{branches} {branch_total:5.1f}%':>15}")
    for row in rows:
        if not row["measured"]:
            failures.append(f"{row['file']} is compiled by no run that finished")

    # Per unit, over the RTL files that its own runs compile
    print(f"\n{'unit':20} {'runs':>5} {'lines':>15} {'branches':>15}")
    units = []
    for group in sorted({plan["name"].rsplit("-", 1)[0] for plan in plans}):
        members = [plan for plan in plans if plan["name"].rsplit("-", 1)[0] == group]
        done = [plan for plan in members if Path(plan["coverage"]).exists()]
        if not done:
            print(f"{group:20} {len(members):>5} {'not measured':>15}")
            units.append({"unit": group, "measured": False})
            continue
        try:
            unit_info = source_figures([point for plan in done for point in read_points(Path(plan["coverage"]))])
        except FlowError as error:
            print(f"FAIL coverage flow: {error}")
            return 1
        unit_compiled = set()
        for plan in done:
            unit_compiled.update(models[plan["model_name"]]["sources"])
        own = [path for path in rtl_files if group == "top" or path.stem == group or path.stem.startswith(group + "_")]
        unit_rows = [row for row in figures(unit_info, own, unit_compiled, excluded) if row["measured"]]
        unit = {
            "unit": group,
            "measured": True,
            "runs": f"{len(done)}/{len(members)}",
            "lines": sum(row["lines"] for row in unit_rows),
            "lines_hit": sum(row["lines_hit"] for row in unit_rows),
            "branches": sum(row["branches"] for row in unit_rows),
            "branches_hit": sum(row["branches_hit"] for row in unit_rows),
        }
        units.append(unit)
        line_figure = f"{unit['lines_hit']}/{unit['lines']} {percent(unit['lines_hit'], unit['lines']):5.1f}%"
        branch_figure = f"{unit['branches_hit']}/{unit['branches']} {percent(unit['branches_hit'], unit['branches']):5.1f}%"
        print(f"{group:20} {unit['runs']:>5} {line_figure:>15} {branch_figure:>15}")

    # Cover points
    covers = user_points(points)
    print(f"\n{len(covers)} cover points, {sum(1 for cover in covers if cover[3] > 0)} hit")
    for file, line, name, count in covers:
        print(f"{Path(file).name}:{line} {name} {count}")
        if count == 0:
            failures.append(f"cover point {Path(file).name}:{line} {name} never hit")

    # Skipped top-level lines against the measured ones
    comparison = []
    if args.all_top and skipped:
        try:
            kept = set()
            for plan in plans:
                if not plan["skipped"] and Path(plan["coverage"]).exists():
                    kept |= reached(read_points(Path(plan["coverage"])), excluded)
            together = set(kept)
            for plan in plans:
                if not plan["skipped"]:
                    continue
                row = {"run": plan["name"], "test": plan["identity"], "result": plan.get("status", "earlier" if args.report_only else "not run")}
                if not Path(plan["coverage"]).exists():
                    # the run itself is already a failure, as every run must leave a coverage file
                    row["checked"] = False
                else:
                    found = reached(read_points(Path(plan["coverage"])), excluded)
                    together |= found
                    extra = sorted(found - kept)
                    row.update(checked=True, **{kind: sum(1 for point in extra if point[0] == kind)
                                                for kind in ("line", "branch", "cover")})
                    row["points"] = [" ".join(str(field) for field in point) for point in extra]
                    if extra:
                        shown = ", ".join(f"{point[1]}:{point[2]} {point[0]}" for point in extra[:5])
                        failures.append(f"run {plan['name']} is skipped but reaches {len(extra)} points that the "
                                        f"measured runs miss ({shown}); measure it in {TOP_RUNS.relative_to(ROOT)}")
                comparison.append(row)
        except FlowError as error:
            print(f"FAIL coverage flow: {error}")
            return 1

        measured_runs = sum(1 for plan in plans if not plan["skipped"])
        print(f"\nSkipped top-level lines against the {measured_runs} measured runs "
              "(points that the measured runs miss)")
        print(f"{'run':8} {'result':8} {'lines':>6} {'branches':>8} {'covers':>6}  test")
        for row in comparison:
            if not row["checked"]:
                print(f"{row['run']:8} {row['result']:8} {'not checked, no coverage file':>22}  {row['test']}")
                continue
            print(f"{row['run']:8} {row['result']:8} {row['line']:>6} {row['branch']:>8} {row['cover']:>6}  {row['test']}")
        counts = [(kind, sum(1 for point in kept if point[0] == kind), sum(1 for point in together if point[0] == kind))
                  for kind in ("line", "branch", "cover")]
        print("reached by the measured runs: " + ", ".join(f"{alone} {kind} points" for kind, alone, _ in counts))
        print("reached by every run: " + ", ".join(f"{both} {kind} points" for kind, _, both in counts))
        checked = [row for row in comparison if row["checked"]]
        adding = [row for row in checked if row["line"] or row["branch"] or row["cover"]]
        failed_runs = [row["run"] for row in comparison if row["result"] == "failed"]
        print(f"{len(comparison)} skipped lines: {len(checked) - len(adding)} add nothing, {len(adding)} add points, "
              f"{len(comparison) - len(checked)} not checked; "
              f"{len(failed_runs)} failed on the coverage model{' (' + ', '.join(failed_runs) + ')' if failed_runs else ''}")

    if line_total < TARGET:
        failures.append(f"line coverage {line_total:.1f}% is below {TARGET:.0f}%")
    if branch_total < TARGET:
        failures.append(f"branch coverage {branch_total:.1f}% is below {TARGET:.0f}%")

    summary = {
        "runs": [plan["name"] for plan in plans],
        "skipped": skipped,
        "exclusions": [{"line": e[0], "files": e[1], "selector": f"{e[2]} {e[3]}", "reason": e[4]} for e in entries],
        "units": units,
        "files": rows,
        "total": {"lines": lines, "lines_hit": lines_hit, "branches": branches, "branches_hit": branches_hit},
        "cover_points": [{"file": c[0], "line": c[1], "name": c[2], "count": c[3]} for c in covers],
        "all_top": comparison,
        "failures": failures,
    }
    (build / "summary.json").write_text(json.dumps(summary, indent=1))
    print(f"\nannotated sources in {annotate}, figures in {build / 'summary.json'}")

    for failure in failures:
        print(f"FAIL {failure}")
    print(f"line {line_total:.1f}%, branch {branch_total:.1f}%, "
          f"{'passed' if not failures else f'{len(failures)} problems'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
