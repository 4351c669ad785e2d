#!/usr/bin/env python3

import argparse
import shutil
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
import run  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description="Check a survivor against the unmutated RTL with the "
                                                 "Yosys script equiv/<id>.ys or the SymbiYosys miter "
                                                 "equiv/<id>.sby.")
    parser.add_argument("id")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds for the proof")
    args = parser.parse_args()

    scripts = [path for path in (HERE / f"{args.id}.ys", HERE / f"{args.id}.sby") if path.exists()]
    rows = [row for row in run.read_csv(run.TABLE) if row["id"] == args.id]
    if len(scripts) != 1 or not rows:
        print(f"no single proof script or no row for {args.id}", file=sys.stderr)
        return 2
    script = scripts[0]
    row = rows[0]

    work = run.WORK / f"equiv_{args.id}"
    if work.exists():
        shutil.rmtree(work)
    name = Path(row["file"]).name
    for side in ("gold", "gate"):
        (work / side).mkdir(parents=True)
        shutil.copy(run.ROOT / row["file"], work / side / name)
    shutil.copytree(run.ROOT / "rtl", work / "rtl")
    for path in list(HERE.glob("*.sv")) + list(HERE.glob("*.v")):
        shutil.copy(path, work)

    # apply_row works on a tree that holds the row's file under its own path
    tree = work / "tree"
    (tree / row["file"]).parent.mkdir(parents=True)
    shutil.copy(run.ROOT / row["file"], tree / row["file"])
    if not run.apply_row(tree, row):
        print(f"{row['file']}:{row['line']} no longer holds the old text", file=sys.stderr)
        return 1
    shutil.copy(tree / row["file"], work / "gate" / name)

    if script.suffix == ".ys":
        command = ["yosys", str(script)]
    else:
        shutil.copy(script, work)
        command = ["sby", "-f", "-d", "proof", script.name]
    log = work / "equiv.log"
    log.unlink(missing_ok=True)
    status, _ = run.run_logged(command, work, log, time.monotonic() + args.timeout)

    # A proof counts only when the tool ends cleanly and, for SymbiYosys, reports PASS.
    proved = status == 0
    if proved and script.suffix == ".sby":
        proved = "DONE (PASS" in log.read_text()

    # Yosys's equiv_induct has no base case, so a script that uses it may come with a bounded
    # check of the first cycles after a common start, equiv/<id>_base.sby, which must pass too.
    base = HERE / f"{args.id}_base.sby"
    if proved and base.exists():
        shutil.copy(base, work)
        start = len(log.read_text())
        status, _ = run.run_logged(["sby", "-f", "-d", "base", base.name], work, log,
                                   time.monotonic() + args.timeout)
        proved = status == 0 and "DONE (PASS" in log.read_text()[start:]
    outcome = "equivalent" if proved else ("time-out" if status is None else "not proved")
    print(f"{args.id}: {outcome}, log in {log}")
    return 0 if proved else 1


if __name__ == "__main__":
    sys.exit(main())
