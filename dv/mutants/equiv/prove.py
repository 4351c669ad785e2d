#!/usr/bin/env python3

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
import run  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description="Check a survivor against the unmutated RTL with the "
                                                 "Yosys script equiv/<id>.ys.")
    parser.add_argument("id")
    args = parser.parse_args()

    script = HERE / f"{args.id}.ys"
    rows = [row for row in run.read_csv(run.TABLE) if row["id"] == args.id]
    if not script.exists() or not rows:
        print(f"no proof script or no row for {args.id}", file=sys.stderr)
        return 2
    row = rows[0]

    work = run.WORK / f"equiv_{args.id}"
    if work.exists():
        shutil.rmtree(work)
    name = Path(row["file"]).name
    for side in ("gold", "gate"):
        (work / side).mkdir(parents=True)
        shutil.copy(run.ROOT / row["file"], work / side / name)
    (work / "rtl" / "common").mkdir(parents=True)
    shutil.copy(run.ROOT / "rtl" / "common" / "pds_pkg.sv", work / "rtl" / "common")
    for path in HERE.glob(f"{args.id}_*.sv"):
        shutil.copy(path, work)

    # apply_row works on a tree that holds the row's file under its own path
    tree = work / "tree"
    (tree / row["file"]).parent.mkdir(parents=True)
    shutil.copy(run.ROOT / row["file"], tree / row["file"])
    if not run.apply_row(tree, row):
        print(f"{row['file']}:{row['line']} no longer holds the old text", file=sys.stderr)
        return 1
    shutil.copy(tree / row["file"], work / "gate" / name)

    status = subprocess.run(["yosys", "-q", "-l", "equiv.log", str(script)], cwd=work).returncode
    print(f"{args.id}: {'equivalent' if status == 0 else 'not proved'}, log in {work / 'equiv.log'}")
    return 0 if status == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
