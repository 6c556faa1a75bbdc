#!/usr/bin/env python3
"""Run the SymbiYosys proofs listed in proofs.tsv and report one line per proof."""

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent


def read_table(path):
    rows = []
    with path.open() as handle:
        lines = [line for line in handle if line.strip() and not line.startswith("#")]
    for row in csv.DictReader(lines, delimiter="\t"):
        rows.append(row)
    return rows


def task_lines(text, section, task):
    """Lines of one .sby section as the task sees them."""
    lines = []
    current = None
    for raw in text.splitlines():
        line = raw.strip()
        header = re.fullmatch(r"\[(\w+)\]", line)
        if header:
            current = header.group(1)
            continue
        if current != section or not line or line.startswith("#"):
            continue
        prefix = re.match(r"^([\w ]+):\s*(.*)$", line)
        if prefix and "[" not in prefix.group(1):
            if task in prefix.group(1).split():
                lines.append(prefix.group(2))
            continue
        lines.append(line)
    return lines


def describe(sby_path, task):
    """Engine and depth of a task, read from its .sby file."""
    text = sby_path.read_text()
    options = dict()
    for line in task_lines(text, "options", task):
        parts = line.split(None, 1)
        if len(parts) == 2:
            options[parts[0]] = parts[1]
    engines = task_lines(text, "engines", task)
    if len(engines) != 1 or "mode" not in options:
        return None, None
    if options["mode"] == "bmc":
        depth = "bounded %s" % options.get("depth", "20")
    elif options["mode"] == "prove":
        depth = "unbounded"
    else:
        return None, None
    return engines[0], depth


def run_one(row, args):
    name = row["proof"]
    sby_path = args.formal / row["sby"]
    task = row["task"]
    work = args.out / name
    log = args.out / ("%s.log" % name)
    engine, depth = describe(sby_path, task) if sby_path.exists() else (None, None)
    start = time.time()
    if engine is None:
        return name, "-", "-", "ERROR", 0, "cannot read %s task %s" % (row["sby"], task)
    if work.exists():
        shutil.rmtree(work)
    env = dict(os.environ, TMPDIR="/tmp")
    with log.open("w") as handle:
        process = subprocess.Popen(
            ["sby", "-f", "-d", str(work), row["sby"]] + ([] if task == "-" else [task]),
            cwd=args.formal, stdout=handle, stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL, start_new_session=True, env=env)
        try:
            code = process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return name, engine, depth, "TIMEOUT", time.time() - start, "log in %s" % log
    seconds = time.time() - start
    text = log.read_text(errors="replace")
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
    status = done[-1][0] if done else "ERROR"
    if status == "PASS" and code != 0:
        status = "ERROR"
    note = "" if status == "PASS" else "log in %s" % log
    return name, engine, depth, status, seconds, note


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, default=HERE.parent.parent)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="", help="proof names, separated by spaces")
    args = parser.parse_args()
    args.root = args.root.resolve()
    args.formal = args.root / "dv" / "formal"
    args.out = args.out.resolve()
    args.out.mkdir(parents=True, exist_ok=True)

    for tool in ("sby", "yosys", "yosys-abc", "yices-smt2"):
        if shutil.which(tool) is None:
            print("formal: %s is not on PATH, so no proof can run" % tool)
            print("formal: 0 passed, 1 failed")
            return 1

    rows = read_table(args.formal / "proofs.tsv")
    wanted = args.only.split()
    if wanted:
        unknown = [name for name in wanted if name not in {row["proof"] for row in rows}]
        if unknown:
            print("formal: no proof named %s" % " ".join(unknown))
            return 1
        rows = [row for row in rows if row["proof"] in wanted]
    if not rows:
        print("formal: the table lists no proof")
        return 1

    results = []
    begin = time.time()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for result in pool.map(lambda row: run_one(row, args), rows):
            name, engine, depth, status, seconds, note = result
            verdict = "PASS" if status == "PASS" else "FAIL"
            line = "formal: %-18s %-16s %-12s %s %5.0f s" % (name, engine, depth, verdict, seconds)
            if verdict == "FAIL":
                line += "  (%s, %s)" % (status, note)
            print(line, flush=True)
            results.append(verdict)
    passed = results.count("PASS")
    failed = len(results) - passed
    print("formal: %d passed, %d failed (%.0f s)" % (passed, failed, time.time() - begin))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
