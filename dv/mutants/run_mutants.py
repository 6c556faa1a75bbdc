#!/usr/bin/env python3

import argparse
import os
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from draw_mutants import read_table  # noqa: E402

# Only KILLED counts as caught. A mutant that does not build, whose line is
# gone, that has no test target or that runs out of wall-clock time is not.
KILLED = "killed"
SURVIVED = "survived"
NO_BUILD = "no-build"
LINE_GONE = "line-gone"
NO_TEST = "no-test"
TIMEOUT = "timeout"


def run(command, log, timeout=None, cwd=None):
    """Run a command into a log in its own process group; None on time-out."""
    with open(log, "w") as handle:
        process = subprocess.Popen(
            command, stdout=handle, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
            cwd=cwd, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def prepare(root, row, work):
    """Copy the sources into the mutant's folder and change the one line.
    The whole tree is copied, so test files that reach rtl/ by relative
    paths find the mutant too."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    skip = shutil.ignore_patterns(".git", "build", "__pycache__")
    for entry in root.iterdir():
        if entry.name in (".git", "build"):
            continue
        if entry.is_dir():
            shutil.copytree(entry, work / entry.name, ignore=skip)
        else:
            shutil.copy2(entry, work / entry.name)
    target = work / row["file"]
    lines = target.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != row["old"]:
        return False
    lines[index] = row["new"]
    target.write_text("\n".join(lines))
    return True


def run_one(root, row, timeout, keep):
    """Run one mutant. Its copy goes afterwards unless kept, because test
    builds can take hundreds of megabytes each; the logs stay."""
    work = root / "build" / "mutants" / row["id"] / "tree"
    try:
        return check_one(root, row, timeout, work)
    finally:
        if not keep and work.exists():
            shutil.rmtree(work, ignore_errors=True)


def check_one(root, row, timeout, work):
    base = work.parent
    start = time.time()
    if not prepare(root, row, work):
        return row, LINE_GONE, 0.0

    # The copy must elaborate on its own before a failing test can count.
    filelist = work / "rtl" / "tmo_dpd.f"
    status = run(["slang", "--quiet", "--top", "tmo_dpd", "-F", str(filelist)],
                 base / "build.log", timeout=300)
    if status != 0:
        return row, NO_BUILD, time.time() - start

    make = ["make", "--no-print-directory", "-C", str(work), row["test"]]
    if run(make[:1] + ["-n"] + make[1:], base / "plan.log", timeout=60) != 0:
        return row, NO_TEST, time.time() - start

    status = run(make, base / "test.log", timeout=timeout)
    if status is None:
        result = TIMEOUT
    elif status == 0:
        result = SURVIVED
    else:
        result = KILLED
    return row, result, time.time() - start


def main():
    parser = argparse.ArgumentParser(description="Run mutants against their tests.")
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default="", help="units whose mutants run")
    parser.add_argument("--ids", default="", help="run only these ids")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per test")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--keep", action="store_true", help="keep each copy after its run")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    _, rows = read_table(root / args.table)
    units = set(args.units.split())
    ids = set(args.ids.split())
    chosen = [row for row in rows
              if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]
    if not chosen:
        sys.exit("mutants: no row matches")

    out_dir = root / "build" / "mutants"
    out_dir.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(lambda row: run_one(root, row, args.timeout, args.keep), chosen))

    counts = {}
    with (out_dir / "results.tsv").open("w") as handle:
        handle.write("id\tunit\ttest\tresult\tseconds\n")
        for row, result, seconds in results:
            counts[result] = counts.get(result, 0) + 1
            line = "%s\t%s\t%s\t%s\t%.0f" % (row["id"], row["unit"], row["test"], result, seconds)
            handle.write(line + "\n")
            print(line.replace("\t", "  "))
    killed = counts.get(KILLED, 0)
    print("%d killed, %d not killed (%s)" % (
        killed, len(results) - killed,
        ", ".join("%s %d" % (key, value) for key, value in sorted(counts.items()) if key != KILLED)
        or "none"))
    sys.exit(0 if killed == len(results) else 1)


if __name__ == "__main__":
    main()
