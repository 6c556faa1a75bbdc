#!/usr/bin/env python3
import argparse
import os
import re
import sys

POINT = re.compile(r"[a-z]+\.[a-z0-9_]+")


class PlanError(Exception):
    pass


def plan_points(path):
    """Names in the first column of the table under the Cover points heading."""
    if not os.path.isfile(path):
        raise PlanError(f"{path}: test plan missing")
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    start = None
    for index in range(len(lines) - 1):
        if lines[index].strip() == "Cover points" and re.fullmatch(r"-+", lines[index + 1]):
            start = index + 2
            break
    if start is None:
        raise PlanError(f"{path}: no 'Cover points' section")
    borders = []
    for index in range(start, len(lines)):
        if re.fullmatch(r"=+( +=+)+ *", lines[index]):
            borders.append(index)
            if len(borders) == 3:
                break
        elif re.fullmatch(r"-+", lines[index]) and index > start:
            break
    if len(borders) != 3:
        raise PlanError(f"{path}: no table of points in the 'Cover points' section")
    width = len(lines[borders[0]].split(" ")[0])
    names = []
    for index in range(borders[1] + 1, borders[2]):
        cell = lines[index][:width].strip()
        if not cell:
            continue
        found = POINT.findall(cell)
        rest = POINT.sub("", cell).replace(",", "").strip()
        if not found or rest:
            raise PlanError(f"{path}:{index + 1}: point cell '{cell}' not understood")
        names.extend(found)
    if len(set(names)) != len(names):
        raise PlanError(f"{path}: a point is listed twice")
    return names


def log_counts(paths):
    """Summed TB_COVER counts, and the logs that printed no cover table."""
    counts = {}
    missing = []
    for path in paths:
        if not os.path.isfile(path):
            missing.append(f"{path}: log missing")
            continue
        table = False
        with open(path, encoding="utf-8", errors="replace") as handle:
            for text in handle:
                if re.match(r"TB_COVER \d+ of \d+ points hit", text):
                    table = True
                    continue
                match = re.fullmatch(r"TB_COVER (\S+) +(\d+)\s*", text)
                if match:
                    counts[match.group(1)] = counts.get(match.group(1), 0) + int(match.group(2))
        if not table:
            missing.append(f"{path}: no cover table")
    return counts, missing


def main():
    parser = argparse.ArgumentParser(description="Cover points of the test plan")
    parser.add_argument("--plan", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("logs", nargs="+")
    args = parser.parse_args()

    names = plan_points(args.plan)
    counts, failures = log_counts(args.logs)
    report = [f"Cover points of the test plan, from {len(args.logs)} runs (make coverage)", ""]
    missed = 0
    for name in names:
        if name not in counts:
            report.append(f"  {name:26s} not counted by the testbench")
            failures.append(f"{name}: not counted by the testbench")
            missed += 1
        else:
            report.append(f"  {name:26s} {counts[name]}")
            if counts[name] == 0:
                failures.append(f"{name}: not hit")
                missed += 1
    for name in sorted(set(counts) - set(names)):
        report.append(f"  {name:26s} {counts[name]} (counted, not in the test plan)")
    report.append("")
    report.append(f"cover points hit: {len(names) - missed} of {len(names)}")
    for failure in failures:
        report.append(f"FAIL: {failure}")
    report.append("cover points: " + ("FAIL" if failures else "PASS"))

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "cover_points.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    for line in report:
        if line.startswith(("cover points", "FAIL:")):
            print(line)
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except PlanError as error:
        print(f"cover points: FAIL: {error}")
        sys.exit(1)
