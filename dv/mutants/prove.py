#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original RTL with eqy."""
import argparse
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
from draw import read_table  # noqa: E402
from run import ROOT, TABLE, apply, copy_tree  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id", help="row of the table, with a proof script in equiv/ID.eqy")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants" / "equiv")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table(args.table)}
    if args.id not in rows:
        raise SystemExit(f"{args.id} is not in {args.table}")
    script = HERE / "equiv" / f"{args.id}.eqy"
    if not script.exists():
        raise SystemExit(f"no proof script {script}")

    # Gate is a copy with the fault in place
    work = args.build.resolve() / args.id
    tree = work / "tree"
    copy_tree(tree)
    number, note = apply(tree, rows[args.id])
    if number is None:
        raise SystemExit(f"{args.id}: {note}")

    text = script.read_text().replace("@GOLD@", str(ROOT / "rtl")).replace("@GATE@", str(tree / "rtl"))
    config = work / f"{args.id}.eqy"
    config.write_text(text)
    result = subprocess.run(["eqy", "-f", config.name], cwd=work)
    print(f"{args.id}: {'proved equivalent' if result.returncode == 0 else 'not proved'}")
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
