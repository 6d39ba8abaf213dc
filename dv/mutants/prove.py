#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original RTL with eqy or a SymbiYosys miter."""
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
    parser.add_argument("id", help="row of the table, with a proof script in equiv/ID.eqy or equiv/ID.sby")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants" / "equiv")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table(args.table)}
    if args.id not in rows:
        raise SystemExit(f"{args.id} is not in {args.table}")
    scripts = [HERE / "equiv" / f"{args.id}.{kind}" for kind in ("eqy", "sby")]
    scripts = [script for script in scripts if script.exists()]
    if len(scripts) != 1:
        raise SystemExit(f"{args.id}: needs exactly one of equiv/{args.id}.eqy and equiv/{args.id}.sby")
    script = scripts[0]

    # Gate is a copy with the fault in place
    work = args.build.resolve() / args.id
    tree = work / "tree"
    copy_tree(tree)
    number, note = apply(tree, rows[args.id])
    if number is None:
        raise SystemExit(f"{args.id}: {note}")

    text = script.read_text().replace("@GOLD@", str(ROOT / "rtl")).replace("@GATE@", str(tree / "rtl"))
    text = text.replace("@HERE@", str(HERE / "equiv"))
    config = work / script.name
    config.write_text(text)
    if script.suffix == ".eqy":
        command = ["eqy", "-f", config.name]
    else:
        command = ["sby", "-f", "-d", "proof", config.name]
    result = subprocess.run(command, cwd=work)
    print(f"{args.id}: {'proved equivalent' if result.returncode == 0 else 'not proved'}")
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
