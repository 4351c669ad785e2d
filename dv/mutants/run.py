#!/usr/bin/env python3

import argparse
import concurrent.futures
import csv
import io
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
TABLE = HERE / "table.csv"
KNOWN = HERE / "known.csv"
WORK = ROOT / "build" / "mutants"
TREES = ["rtl", "dv", "tools"]

# Lines of a failing test log worth quoting as the reason for a kill, best first
REASONS = [re.compile(pattern) for pattern in (
    r"^(?!.*unit test failed)(?!.*\b0 mismatches).*(Assertion failed|ERROR|MISMATCH|mismatch|watchdog|[Tt]imeout)",
    r"%Error|ERROR|FAIL|[1-9][0-9]* failed",
)]


def read_csv(path):
    text = "".join(line for line in path.read_text().splitlines(keepends=True)
                   if not line.startswith("#"))
    return list(csv.DictReader(io.StringIO(text)))


# TEST TARGETS
# Make directory and build goals of each test target. The build runs on its own
# first, so that a mutant that does not compile is never counted as a kill.
def fifo_binaries(tree):
    makefile = (tree / "dv" / "Makefile").read_text()
    match = re.search(r"^FIFO_CONFIGS\s*:=\s*(\S.*)$", makefile, re.M)
    if not match:
        raise RuntimeError("FIFO_CONFIGS not found in dv/Makefile")
    return [f"../build/dv/fifo_{config}/tb" for config in match.group(1).split()]


TARGETS = {
    "fifo":  ("dv", fifo_binaries),
    "ctrl":  ("dv", lambda tree: ["../build/dv/ctrl/tb"]),
    "fetch": ("dv", lambda tree: ["../build/dv/fetch/tb"]),
    "valu":  ("dv/unit/valu", lambda tree: [f"{tree}/build/valu/obj/Vtb_pds_valu"]),
    "vfma":  ("dv/unit/vfma", lambda tree: [f"{tree}/build/vfma/obj/tb"]),
    "vlsu":  ("dv/unit/vlsu", lambda tree: [f"{tree}/build/vlsu/obj_dir/Vtb_pds_vlsu",
                                             f"{tree}/build/vlsu/sched_lat1/Vtb_pds_vlsu_sched",
                                             f"{tree}/build/vlsu/sched_lat2/Vtb_pds_vlsu_sched"]),
    "jacc":  ("dv/unit/jacc", lambda tree: [f"{tree}/build/jacc/obj/tb"]),
    "dma":   ("dv/unit/dma", lambda tree: ["build", f"BUILD={tree}/build/dma"]),
    "agu":   ("dv/unit/agu", lambda tree: ["build", f"BUILD={tree}/build/agu"]),
    "csr":   ("dv/unit/csr", lambda tree: ["build", f"BUILD={tree}/build/csr"]),
    "regs":  ("dv/unit/regs", lambda tree: [f"{tree}/build/regs/obj/tb"]),
    "scalar": ("dv/unit/scalar", lambda tree: [f"{tree}/build/scalar/obj/tb"]),
    "front": ("dv", lambda tree: ["../build/dv/front/tb"]),
}

# CPU seconds of the costliest copy measured for each target, build and test. A row that
# hangs its test until the watchdog costs more than the baseline (vlsu and dma). They only
# set the order of the copies.
COST = {
    "vlsu": 272, "ctrl": 189, "dma": 108, "jacc": 77, "csr": 77, "vfma": 67, "valu": 56,
    "scalar": 53, "front": 45, "fetch": 44, "regs": 44, "agu": 42, "fifo": 17,
}


# Under make -j the caller's MAKEFLAGS would hand its job count and jobserver to
# every copy, so the copies run without them and --build-jobs alone sets the width.
CHILD_ENV = {key: value for key, value in os.environ.items()
             if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}

# COMPILER CACHE
# The copies of one target differ in one line, so most of their generated C++ and the
# simulator's run-time library compile the same. With ccache on the PATH every compile
# goes through it. Paths are hashed relative to the copies' folder, so one copy's objects
# serve the next, and the cache is kept under build/ apart from the user's own.
CCACHE_ENV = {
    "OBJCACHE": "ccache",
    "CCACHE_DIR": str(ROOT / "build" / "ccache"),
    "CCACHE_BASEDIR": str(WORK),
    "CCACHE_NOHASHDIR": "1",
    "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,include_file_ctime",
    "CCACHE_MAXSIZE": "5G",
}


# JOB SLOTS
# Under a make -j that offers its job slots by a named pipe (GNU make 4.4), every copy also
# takes one of those slots, so that the copies share the cores with the other targets of
# that make. The slot that make gave this script is put back at the start, so that every
# copy takes a slot of its own, and it is taken again at the end.
class JobSlots:
    def __init__(self):
        self.fd = None
        match = re.search(r"(?:^| )--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match and Path(match.group(1)).is_fifo():
            self.fd = os.open(match.group(1), os.O_RDWR)
            os.write(self.fd, b"+")

    def take(self):
        return os.read(self.fd, 1) if self.fd is not None else b""

    def give(self, token):
        if self.fd is not None:
            os.write(self.fd, token)

    def close(self):
        if self.fd is not None:
            os.read(self.fd, 1)
            os.close(self.fd)
            self.fd = None


def run_logged(command, cwd, log, deadline):
    """Run a command into log. Returns the exit code, or None when the deadline passes, and
    the CPU seconds (user and system) of the command and every process it waited for."""
    if deadline - time.monotonic() <= 0:
        return None, 0.0
    with open(log, "a") as out:
        out.write(f"$ {' '.join(command)}\n")
        out.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=CHILD_ENV)

        # The child is reaped here rather than by Popen, because only wait4 gives its usage.
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                process.returncode = os.waitstatus_to_exitcode(status)
                return process.returncode, usage.ru_utime + usage.ru_stime
            if time.monotonic() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                pid, status, usage = os.wait4(process.pid, 0)
                process.returncode = os.waitstatus_to_exitcode(status)
                return None, usage.ru_utime + usage.ru_stime
            time.sleep(0.2)


def export_tree(rev, tree):
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    archive = subprocess.run(["git", "-C", str(ROOT), "archive", rev] + TREES,
                             check=True, capture_output=True).stdout
    subprocess.run(["tar", "-x", "-C", str(tree)], input=archive, check=True)


def apply_row(tree, row):
    """Replace the row's line in the copy. False when the line no longer holds the old text."""
    path = tree / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    original = lines[index]
    indent = original[:len(original) - len(original.lstrip())]
    ending = "\n" if original.endswith("\n") else ""
    lines[index] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return True


def reason_of(log, start):
    with open(log) as text:
        text.seek(start)
        lines = [line.strip() for line in text
                 if not line.startswith("$ ") and not line.startswith("make")]
    for pattern in REASONS:
        for line in lines:
            if pattern.search(line):
                return line[:120]
    return "test exited non-zero"


def run_in_slot(slots, token, name, row, target, args):
    try:
        return run_one(name, row, target, args)
    finally:
        slots.give(token)


def run_one(name, row, target, args):
    """Build and test one copy. The row is None for the unmutated baseline of a target."""
    tree = WORK / name
    log = WORK / f"{name}.log"
    log.unlink(missing_ok=True)
    started = time.monotonic()
    deadline = started + args.timeout
    result = {"name": name, "target": target, "detail": "", "build_cpu": 0.0, "test_cpu": 0.0}

    export_tree(args.rev, tree)
    if row is not None and not apply_row(tree, row):
        result.update(result="line gone", detail=f"{row['file']}:{row['line']} no longer holds the old text")
        shutil.rmtree(tree)
        return finish(result, started)

    directory, goals = TARGETS[target]
    jobs = f"JOBS={args.build_jobs}"
    status, result["build_cpu"] = run_logged(["make", "-C", str(tree / directory), jobs] + goals(tree),
                                             tree, log, deadline)
    if status is None:
        result.update(result="time-out", detail="build passed the wall-clock limit")
    elif status < 0:
        result.update(result="stopped", detail=f"build ended by signal {-status}")
    elif status != 0:
        result.update(result="does not build")
    else:
        start = log.stat().st_size
        status, result["test_cpu"] = run_logged(["make", "-C", str(tree / "dv"), jobs, target], tree, log, deadline)
        if status is None:
            result.update(result="time-out", detail="test passed the wall-clock limit")
        elif status < 0:
            # Make itself was ended from outside, so the test gave no verdict.
            result.update(result="stopped", detail=f"test ended by signal {-status}")
        elif status != 0:
            result.update(result="killed", detail=reason_of(log, start))
        else:
            result.update(result="survived")

    if not args.keep:
        shutil.rmtree(tree)
    return finish(result, started)


def finish(result, started):
    result["seconds"] = round(time.monotonic() - started)
    return result


def main():
    parser = argparse.ArgumentParser(description="Apply rows of table.csv to copies of the committed RTL "
                                                 "and run the test of each row.")
    parser.add_argument("ids", nargs="*", help="rows to run, all when none are given")
    parser.add_argument("--tests", nargs="+", choices=sorted(TARGETS), help="only rows of these tests")
    parser.add_argument("--rev", default="HEAD", help="commit whose rtl/, dv/ and tools/ are copied")
    parser.add_argument("--parallel", type=int, default=1, help="copies built and run at once")
    parser.add_argument("--build-jobs", type=int, default=1, help="compile jobs inside one build")
    parser.add_argument("--timeout", type=int, default=1200, help="wall-clock seconds for one copy")
    parser.add_argument("--keep", action="store_true", help="keep the copies after the run")
    parser.add_argument("--no-ccache", action="store_true", help="compile without the compiler cache")
    args = parser.parse_args()

    rows = read_csv(TABLE)
    if args.ids:
        unknown = set(args.ids) - {row["id"] for row in rows}
        if unknown:
            print(f"not in the table: {' '.join(sorted(unknown))}", file=sys.stderr)
            return 2
        rows = [row for row in rows if row["id"] in args.ids]
    if args.tests:
        rows = [row for row in rows if row["test"] in args.tests]
    missing = sorted({row["test"] for row in rows} - set(TARGETS))
    if missing:
        print(f"no test target known for: {' '.join(missing)}", file=sys.stderr)
        return 2
    known = {row["id"]: row for row in read_csv(KNOWN)} if KNOWN.exists() else {}

    # Every copy comes from one commit, even if the branch moves during the run.
    args.rev = subprocess.run(["git", "-C", str(ROOT), "rev-parse", "--verify", f"{args.rev}^{{commit}}"],
                              check=True, capture_output=True, text=True).stdout.strip()
    print(f"copies of {args.rev}", flush=True)

    if not args.no_ccache and shutil.which("ccache"):
        CHILD_ENV.update(CCACHE_ENV)
        subprocess.run(["ccache", "--zero-stats"], env=CHILD_ENV, check=True, capture_output=True)
        print(f"compiler cache {CCACHE_ENV['CCACHE_DIR']}", flush=True)
    else:
        print("no compiler cache", flush=True)

    # SCHEDULE
    # Baselines go first, and then the rows of the costliest targets, so that the copies
    # left running at the end are short ones. A target's rows are ready once its
    # baseline passes.
    WORK.mkdir(parents=True, exist_ok=True)
    # Every target named by --tests has its baseline run, rows or not, because CI takes the
    # verdicts of those unit tests from the baselines.
    targets = sorted({row["test"] for row in rows} | set(args.tests or []), key=lambda target: -COST[target])
    ready = [(f"base_{target}", None, target) for target in targets]
    results = {}
    baselines = {}
    slots = JobSlots()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
        running = {}
        while ready or running:
            while ready and len(running) < args.parallel:
                token = slots.take()
                name, row, target = ready.pop(0)
                running[pool.submit(run_in_slot, slots, token, name, row, target, args)] = (name, row, target)
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                name, row, target = running.pop(future)
                result = future.result()
                cpu = f"CPU {result['build_cpu']:.0f} s build, {result['test_cpu']:.0f} s test"
                if row is None:
                    passed = result["result"] == "survived"
                    baselines[target] = result["result"]
                    print(f"baseline {target}: {'passes' if passed else result['result']} "
                          f"({result['seconds']} s, {cpu})", flush=True)
                    if passed:
                        ready += [(row["id"], row, target) for row in rows if row["test"] == target]
                        ready.sort(key=lambda job: (job[1] is not None, -COST[job[2]]))
                else:
                    results[row["id"]] = result
                    print(f"{row['id']} {row['test']:6} {result['result']:14} {result['seconds']:4} s "
                          f"({cpu})  {result['detail']}", flush=True)

    slots.close()

    for row in rows:
        if row["id"] not in results:
            results[row["id"]] = {"result": "baseline fails", "detail": f"{row['test']} fails unmutated",
                                  "seconds": 0, "build_cpu": 0.0, "test_cpu": 0.0}
            print(f"{row['id']} {row['test']:6} baseline fails", flush=True)

    with open(WORK / "results.csv", "w", newline="") as out:
        writer = csv.writer(out, lineterminator="\n")
        writer.writerow(["id", "test", "class", "operator", "result", "seconds", "build_cpu", "test_cpu", "detail"])
        for row in rows:
            result = results[row["id"]]
            writer.writerow([row["id"], row["test"], row["class"], row["operator"],
                             result["result"], result["seconds"], round(result["build_cpu"]),
                             round(result["test_cpu"]), result["detail"]])

    # VERDICT
    # A survivor listed in known.csv is a known issue and does not fail the run.
    failures = [f"baseline {target} {outcome}" for target, outcome in sorted(baselines.items())
                if outcome != "survived"]
    for row in rows:
        outcome = results[row["id"]]["result"]
        if outcome == "killed":
            if row["id"] in known:
                print(f"{row['id']} is killed now, so its line in known.csv can go")
            continue
        if outcome == "survived" and row["id"] in known:
            continue
        failures.append(f"{row['id']} {outcome}")

    if "OBJCACHE" in CHILD_ENV:
        stats = subprocess.run(["ccache", "--print-stats"], env=CHILD_ENV, capture_output=True, text=True).stdout
        values = dict(line.split("\t", 1) for line in stats.splitlines() if "\t" in line)
        hits = sum(int(values.get(key, 0)) for key in ("direct_cache_hit", "preprocessed_cache_hit"))
        misses = int(values.get("cache_miss", 0))
        print(f"compiler cache: {hits} hits, {misses} misses")

    counts = {}
    for result in results.values():
        counts[result["result"]] = counts.get(result["result"], 0) + 1
    print("summary: " + ", ".join(f"{count} {name}" for name, count in sorted(counts.items())))
    if failures:
        print("not accepted: " + ", ".join(failures))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
