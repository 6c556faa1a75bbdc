#!/usr/bin/env python3

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from draw_mutants import locate, read_table  # noqa: E402

# Only KILLED counts as caught. A mutant that does not build, whose line is
# gone, that has no test target or that runs out of wall-clock time is not.
# A light target of mutants.mk prints NO_BUILD_MARK when the simulator refused
# the copy, so that a build error inside a test is not taken for a kill.
NO_BUILD_MARK = "mutant: no build"
KILLED = "killed"
EQUIVALENT = "equivalent"
NOT_PROVED = "not-proved"
SURVIVED = "survived"
NO_BUILD = "no-build"
LINE_GONE = "line-gone"
NO_TEST = "no-test"
TIMEOUT = "timeout"
WAIVED = "waived"
WAIVER_LIMIT = 2


def kill_tree(pid):
    """Kill a process and every process below it. The proof tool starts its
    steps in sessions of their own, so a process group does not reach them.
    The tree is stopped first, so nothing is orphaned before it is found."""
    def below(root):
        children = {}
        for entry in Path("/proc").iterdir():
            if not entry.name.isdigit():
                continue
            try:
                stat = (entry / "stat").read_text()
            except OSError:
                continue
            children.setdefault(int(stat.rsplit(")", 1)[1].split()[1]), []).append(
                int(entry.name))
        found, queue = [], [root]
        while queue:
            current = queue.pop()
            found.append(current)
            queue.extend(children.get(current, []))
        return found

    for sig in (signal.SIGSTOP, signal.SIGKILL):
        for current in below(pid):
            try:
                os.kill(current, sig)
            except ProcessLookupError:
                pass


def run(command, log, timeout=None, cwd=None):
    """Run a command into a log in its own process group; None on time-out."""
    with open(log, "w") as handle:
        process = subprocess.Popen(
            command, stdout=handle, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
            cwd=cwd, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            kill_tree(process.pid)
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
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
    if not target.exists():
        return None
    lines = target.read_text().split("\n")
    index = locate(lines, row)
    if index is None:
        return None
    lines[index] = row["new"]
    target.write_text("\n".join(lines))
    return index + 1


def run_one(root, row, timeout, keep, out):
    """Run one mutant. Its copy goes afterwards unless kept, because test
    builds can take hundreds of megabytes each; the logs stay."""
    work = root / out / row["id"] / "tree"
    try:
        return check_one(root, row, timeout, work)
    finally:
        if not keep and work.exists():
            shutil.rmtree(work, ignore_errors=True)


def read_equivalent(path):
    """Ids of the rows that are proved equivalent instead of tested."""
    ids = set()
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#") and not line.startswith("id\t"):
                ids.add(line.split("\t")[0])
    return ids


def read_waived(path):
    """Ids of the survivors that are waived, each with its reason."""
    ids = set()
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#") and not line.startswith("id\t"):
                fields = line.split("\t")
                if len(fields) < 2 or not fields[1].strip():
                    sys.exit("mutants: waiver of %s gives no reason" % fields[0])
                ids.add(fields[0])
    return ids


def prove_one(root, row, timeout, table, out):
    """Prove the mutant equivalent again, so that an RTL change that makes it
    visible turns the row back into a survivor. The proof gets timeout
    seconds and its process a minute more for elaboration and clean-up."""
    base = root / out / row["id"]
    base.mkdir(parents=True, exist_ok=True)
    start = time.time()
    command = [sys.executable, str(Path(__file__).resolve().parent / "prove_equivalent.py"),
               "--root", str(root), "--table", table, "--id", row["id"],
               "--out", "%s/%s/proof" % (out, row["id"]), "--timeout", str(timeout)]
    status = run(command, base / "proof.log", timeout=timeout + 60)
    text = (base / "proof.log").read_text(errors="replace")
    found = re.search(r"^prove: %s, \S+ line (\d+)," % row["id"], text, re.M)
    line = found.group(1) if found else "-"
    if status is None or "ran out of time" in text:
        return row, TIMEOUT, line, time.time() - start
    if "line of %s is gone" % row["id"] in text:
        return row, LINE_GONE, line, time.time() - start
    return row, EQUIVALENT if status == 0 else NOT_PROVED, line, time.time() - start


def check_one(root, row, timeout, work):
    base = work.parent
    start = time.time()
    line = prepare(root, row, work)
    if line is None:
        return row, LINE_GONE, "-", 0.0

    # The copy must elaborate on its own before a failing test can count.
    filelist = work / "rtl" / "tmo_dpd.f"
    status = run(["slang", "--quiet", "--top", "tmo_dpd", "-F", str(filelist)],
                 base / "build.log", timeout=300)
    if status != 0:
        return row, NO_BUILD, line, time.time() - start

    make = ["make", "--no-print-directory", "-C", str(work), row["test"]]
    if run(make[:1] + ["-n"] + make[1:], base / "plan.log", timeout=60) != 0:
        return row, NO_TEST, line, time.time() - start

    status = run(make, base / "test.log", timeout=timeout)
    if status is None:
        result = TIMEOUT
    elif status == 0:
        result = SURVIVED
    elif any(text.startswith(NO_BUILD_MARK) for text in
             (base / "test.log").read_text(errors="replace").splitlines()):
        result = NO_BUILD
    else:
        result = KILLED
    return row, result, line, time.time() - start


def main():
    parser = argparse.ArgumentParser(description="Run mutants against their tests.")
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default="", help="units whose mutants run")
    parser.add_argument("--ids", default="", help="run only these ids")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per test")
    parser.add_argument("--proof-timeout", type=int, default=900,
                        help="wall-clock seconds per equivalence proof")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--keep", action="store_true", help="keep each copy after its run")
    parser.add_argument("--out", default="build/mutants",
                        help="folder below the root for the copies and logs")
    parser.add_argument("--results", default="",
                        help="results file below the root (results.tsv in --out)")
    parser.add_argument("--equivalent", default="dv/mutants/equivalent.tsv",
                        help="rows that are proved equivalent instead of tested")
    parser.add_argument("--waived", default="dv/mutants/waived.tsv",
                        help="survivors waived with a written reason, two at most")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    _, rows = read_table(root / args.table)
    units = set(args.units.split())
    ids = set(args.ids.split())
    chosen = [row for row in rows
              if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]
    if not chosen:
        sys.exit("mutants: no row matches")

    out_dir = root / args.out
    out_dir.mkdir(parents=True, exist_ok=True)
    equivalent = read_equivalent(root / args.equivalent)
    waived = read_waived(root / args.waived)
    if len(waived) > WAIVER_LIMIT:
        sys.exit("mutants: %d rows are waived, more than %d" % (len(waived), WAIVER_LIMIT))

    def one(row):
        if row["id"] in equivalent:
            return prove_one(root, row, args.proof_timeout, args.table, args.out)
        return run_one(root, row, args.timeout, args.keep, args.out)

    # Proofs take longest, so they start first.
    chosen.sort(key=lambda row: row["id"] not in equivalent)
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(one, chosen))
    results.sort(key=lambda result: result[0]["id"])

    # A waiver covers a survivor only. A waived row that is killed counts as
    # killed, and one that fails in any other way still fails.
    results = [(row, WAIVED if result == SURVIVED and row["id"] in waived else result,
                line, seconds) for row, result, line, seconds in results]

    counts = {}
    results_file = root / (args.results or "%s/results.tsv" % args.out)
    results_file.parent.mkdir(parents=True, exist_ok=True)
    with results_file.open("w") as handle:
        handle.write("id\tunit\tfile\tline\ttest\tresult\tseconds\n")
        for row, result, line, seconds in results:
            counts[result] = counts.get(result, 0) + 1
            text = "%s\t%s\t%s\t%s\t%s\t%s\t%.0f" % (
                row["id"], row["unit"], row["file"], line, row["test"], result, seconds)
            handle.write(text + "\n")
            print(text.replace("\t", "  "))
    killed = counts.get(KILLED, 0)
    proved = counts.get(EQUIVALENT, 0)
    excused = counts.get(WAIVED, 0)
    print("%d killed, %d not killed (%s), %d proved equivalent, %d waived" % (
        killed, len(results) - killed - proved - excused,
        ", ".join("%s %d" % (key, value) for key, value in sorted(counts.items())
                  if key not in (KILLED, EQUIVALENT, WAIVED)) or "none", proved, excused))
    sys.exit(0 if killed + proved + excused == len(results) else 1)


if __name__ == "__main__":
    main()
