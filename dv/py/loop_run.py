#!/usr/bin/env python3
import argparse
import concurrent.futures
import contextlib
import io
import os
import subprocess
import sys
import time

import adapt_metrics
from ofdm import read_case

LOG_TAIL = 40


def block_rows(path):
    with open(path) as f:
        return [line.split() for line in f if line.strip() and not line.startswith("#")]


# The model on the design's timing must give the design's blocks, word for word.
def compare_blocks(replay_dir, design_dir):
    replay = block_rows(os.path.join(replay_dir, "blocks.txt"))
    design = block_rows(os.path.join(design_dir, "blocks.txt"))
    for mine, theirs in zip(replay, design):
        if mine != theirs:
            return "block %s differs from the design's run:\n  model  %s\n  design %s" % (
                mine[0], " ".join(mine), " ".join(theirs))
    if len(replay) != len(design):
        return "%d blocks against %d in the design's run" % (len(replay) - 1, len(design) - 1)
    return None


def tail(path, lines):
    with open(path, errors="replace") as f:
        text = f.read().splitlines()
    return text[-lines:]


def measure(metric_args):
    out = io.StringIO()
    with contextlib.redirect_stdout(out):
        code = adapt_metrics.main(metric_args)
    return code, out.getvalue()


def main(argv=None):
    parser = argparse.ArgumentParser(description="Run closed-loop and delay cases side by side and judge them")
    parser.add_argument("cases", nargs="+")
    parser.add_argument("--exe", required=True)
    parser.add_argument("--dut", default="rtl", choices=["rtl", "model"])
    parser.add_argument("--build", required=True)
    parser.add_argument("--case-dir", required=True)
    parser.add_argument("--blocks", type=int, help="capture blocks of an adaptation case")
    parser.add_argument("--nmse-max", type=float, default=-40.0)
    parser.add_argument("--acpr-gain", type=float, default=15.0)
    parser.add_argument("--no-lockstep", action="store_true", help="do not step the model beside the RTL")
    parser.add_argument("--tag", default="", help="suffix of the run folders")
    parser.add_argument("--replay", action="store_true",
                        help="model: run on the timing of the design's run of the same case, and give its blocks")
    parser.add_argument("--arm-signal", help="VPI name of the capture arm pulse, for the lockstep model")
    parser.add_argument("--every-from", type=int, help="long run: every block from this one on meets the targets")
    parser.add_argument("--print-every", type=int, default=1, help="rows of the block table printed")
    parser.add_argument("--drop-windows", action="store_true",
                        help="remove the measurement windows once they are measured, keeping block 0 and the last")
    args = parser.parse_args(argv)
    if args.replay and args.dut != "model":
        parser.error("--replay runs the model alone")
    if args.replay and not args.tag:
        args.tag = "replay"

    runs = []
    for name in args.cases:
        case = os.path.join(args.case_dir, name + ".case")
        rundir = os.path.join(args.build, "%s-%s%s" % (name, args.dut, "-" + args.tag if args.tag else ""))
        os.makedirs(rundir, exist_ok=True)
        for old in os.listdir(rundir):
            os.remove(os.path.join(rundir, old))
        cmd = [args.exe, "--case", case, "--input", os.path.join(args.build, name + ".s16"),
               "--dut", args.dut, "--outdir", rundir]
        if args.dut == "rtl" and not args.no_lockstep:
            cmd += ["--timing", os.path.join(rundir, "timing.txt")]
        if args.replay:
            cmd += ["--timing", os.path.join(args.build, name + "-rtl", "timing.txt")]
        if args.blocks is not None:
            cmd += ["--blocks", str(args.blocks)]
        if args.no_lockstep:
            cmd += ["--no-lockstep"]
        if args.arm_signal:
            cmd += ["--arm-signal", args.arm_signal]
        log = open(os.path.join(rundir, "run.log"), "w")
        runs.append((name, case, rundir, subprocess.Popen(cmd, stdout=log, stderr=subprocess.STDOUT), log,
                     time.time()))

    ends = {}
    while len(ends) < len(runs):
        for name, case, rundir, proc, log, start in runs:
            if name not in ends and proc.poll() is not None:
                log.close()
                ends[name] = time.time() - start
        time.sleep(0.2)
    finished = [(name, case, rundir, proc.returncode, ends[name]) for name, case, rundir, proc, _, _ in runs]

    # The block windows of the cases are measured side by side too.
    jobs = {}
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, len(finished))) as pool:
        for name, case, rundir, code, seconds in finished:
            keys = read_case(case)
            if "sweep" in keys:
                continue
            blocks = args.blocks if args.blocks is not None else int(keys.get("blocks", ["20"])[0])
            metric_args = [rundir, "--carriers", keys["carriers"][0], "--blocks", str(blocks),
                           "--nmse-max", str(args.nmse_max), "--acpr-gain", str(args.acpr_gain),
                           "--print-every", str(args.print_every)]
            if args.every_from is not None:
                metric_args += ["--every-from", str(args.every_from)]
            jobs[name] = pool.submit(measure, metric_args)
        results = {name: job.result() for name, job in jobs.items()}

    passed = failed = 0
    for name, case, rundir, code, seconds in finished:
        print("==== %s on the %s: exit %d, %.1f s wall" % (name, args.dut, code, seconds))
        for line in tail(os.path.join(rundir, "run.log"), LOG_TAIL):
            print(line)
        ok = code == 0
        if args.replay and ok:
            differs = compare_blocks(rundir, os.path.join(args.build, name + "-rtl"))
            print("%s: blocks of the model on the design's timing %s" % (name, differs or "equal to the design's run"))
            ok = differs is None
        if name in results:
            metric_code, text = results[name]
            print(text, end="")
            with open(os.path.join(rundir, "metrics.log"), "w") as f:
                f.write(text)
            ok = ok and metric_code == 0
        if args.drop_windows:
            found = adapt_metrics.find_blocks(rundir)
            for block, stem in found.items():
                if block in (0, max(found, default=0)):
                    continue
                for suffix in ("_x.s16", "_y.f64", "_y0.f64"):
                    if os.path.exists(stem + suffix):
                        os.remove(stem + suffix)
        with open(os.path.join(rundir, "result"), "w") as f:
            f.write("PASS\n" if ok else "FAIL\n")
        if ok:
            passed += 1
        else:
            failed += 1
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
