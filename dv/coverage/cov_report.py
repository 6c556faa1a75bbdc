#!/usr/bin/env python3
import argparse
import fnmatch
import os
import re
import sys

# Verilator point kinds that mark one outcome of a decision
BRANCH_KINDS = ("if", "else", "elsif", "case", "cond_then", "cond_else")
LINE_KINDS = ("block",) + BRANCH_KINDS

RECORD_KEYS = ("file", "build", "kind", "match", "case", "reason")
OPTIONAL_KEYS = ("case",)


class CoverageError(Exception):
    pass


# READING
def parse_lines_spec(spec, where):
    lines = set()
    if spec == "":
        return lines
    for part in spec.split(","):
        bounds = part.split("-")
        if len(bounds) == 1 and bounds[0].isdigit():
            lines.add(int(bounds[0]))
        elif len(bounds) == 2 and bounds[0].isdigit() and bounds[1].isdigit():
            lines.update(range(int(bounds[0]), int(bounds[1]) + 1))
        else:
            raise CoverageError(f"{where}: line span '{spec}' not understood")
    return lines


def read_dat(path, rtl_dir):
    """Points of rtl/ in one file: {(file, line, column, kind): [count, lines]}."""
    if not os.path.isfile(path):
        raise CoverageError(f"{path}: coverage file missing")
    points = {}
    other = 0
    with open(path, encoding="latin-1") as handle:
        header = handle.readline().rstrip("\n")
        if header != "# SystemC::Coverage-3":
            raise CoverageError(f"{path}: header '{header}' not understood")
        for number, text in enumerate(handle, start=2):
            text = text.rstrip("\n")
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise CoverageError(f"{path}:{number}: line not understood")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                if "\x02" not in item:
                    raise CoverageError(f"{path}:{number}: field '{item}' not understood")
                key, value = item.split("\x02", 1)
                fields[key] = value
            if "page" not in fields or "f" not in fields:
                raise CoverageError(f"{path}:{number}: no page or file field")
            page = fields["page"].split("/")[0]
            source = os.path.normpath(fields["f"])
            if page not in ("v_line", "v_branch") or not source.startswith(rtl_dir + os.sep):
                other += 1
                continue
            for key in ("l", "n", "o"):
                if key not in fields:
                    raise CoverageError(f"{path}:{number}: no '{key}' field")
            kind = fields["o"]
            if kind not in LINE_KINDS:
                raise CoverageError(f"{path}:{number}: point kind '{kind}' not understood")
            key = (os.path.relpath(source, rtl_dir), int(fields["l"]), int(fields["n"]), kind)
            spans = parse_lines_spec(fields.get("S", ""), f"{path}:{number}")
            entry = points.setdefault(key, [0, set()])
            entry[0] += int(match.group(2))
            entry[1] |= spans
    return points, other


def read_exclusions(path, builds):
    """Records of key: value lines, separated by blank lines."""
    if not os.path.isfile(path):
        raise CoverageError(f"{path}: exclusion file missing")
    records = []
    current = {}
    start = 0
    with open(path) as handle:
        lines = handle.read().split("\n")
    for number, text in enumerate(lines + [""], start=1):
        if text.startswith("#"):
            continue
        if text.strip() == "":
            if current:
                records.append((start, current))
                current = {}
            continue
        if text.startswith((" ", "\t")) and current:
            last = list(current)[-1]
            current[last] += " " + text.strip()
            continue
        match = re.fullmatch(r"([a-z]+):\s*(.*)", text)
        if not match or match.group(1) not in RECORD_KEYS:
            raise CoverageError(f"{path}:{number}: line not understood")
        if not current:
            start = number
        if match.group(1) in current:
            raise CoverageError(f"{path}:{number}: '{match.group(1)}' given twice")
        current[match.group(1)] = match.group(2).strip()
    result = []
    for start, record in records:
        for key in RECORD_KEYS:
            if key not in OPTIONAL_KEYS and not record.get(key):
                raise CoverageError(f"{path}:{start}: record without '{key}'")
        kinds = record["kind"].split()
        for kind in kinds:
            if kind not in LINE_KINDS:
                raise CoverageError(f"{path}:{start}: kind '{kind}' not understood")
        record_builds = record["build"].split()
        if record_builds != ["*"]:
            for build in record_builds:
                if build not in builds:
                    raise CoverageError(f"{path}:{start}: build '{build}' not understood")
        try:
            pattern = re.compile(record["match"])
            selector = re.compile(record["case"]) if record.get("case") else None
        except re.error as error:
            raise CoverageError(f"{path}:{start}: pattern: {error}")
        result.append({
            "at": f"{os.path.basename(path)}:{start}",
            "file": record["file"],
            "builds": record_builds,
            "kinds": kinds,
            "pattern": pattern,
            "selector": selector,
            "reason": record["reason"],
            "matched": 0,
        })
    return result


class Sources:

    def __init__(self, rtl_dir):
        self.rtl_dir = rtl_dir
        self.files = {}

    def line(self, name, number):
        if name not in self.files:
            path = os.path.join(self.rtl_dir, name)
            if not os.path.isfile(path):
                raise CoverageError(f"{path}: source of coverage points missing")
            with open(path, encoding="utf-8") as handle:
                self.files[name] = handle.read().split("\n")
        text = self.files[name]
        if number < 1 or number > len(text):
            raise CoverageError(f"{name}:{number}: point past the end of the file")
        return text[number - 1]

    def selector(self, name, number):
        """Selector of the case statement that holds the item on a line."""
        item = self.line(name, number)
        indent = len(item) - len(item.lstrip())
        for index in range(number - 2, -1, -1):
            text = self.files[name][index]
            match = re.match(r"(\s*)(unique\s+|priority\s+)?case[xz]?\s*\((.*)\)\s*$", text)
            if match and len(match.group(1)) < indent:
                return match.group(3)
        return ""


# COUNTING
def excluded_by(exclusions, sources, build, key):
    name, line, _, kind = key
    for record in exclusions:
        if record["builds"] != ["*"] and build not in record["builds"]:
            continue
        if kind not in record["kinds"] or not fnmatch.fnmatch(name, record["file"]):
            continue
        if not record["pattern"].search(sources.line(name, line)):
            continue
        if record["selector"] and not record["selector"].search(sources.selector(name, line)):
            continue
        return record
    return None


def tally(points, excluded):
    """Per file: [lines hit, lines, branches hit, branches]."""
    per_file = {}
    line_hits = {}
    for key, (count, spans) in points.items():
        if key in excluded:
            continue
        name, _, _, kind = key
        row = per_file.setdefault(name, [0, 0, 0, 0])
        for line in spans:
            line_hits[(name, line)] = line_hits.get((name, line), False) or count > 0
        if kind in BRANCH_KINDS:
            row[3] += 1
            row[2] += count > 0
    for (name, _), hit in line_hits.items():
        row = per_file.setdefault(name, [0, 0, 0, 0])
        row[1] += 1
        row[0] += hit
    return per_file


def total(per_file):
    sums = [0, 0, 0, 0]
    for row in per_file.values():
        for index in range(4):
            sums[index] += row[index]
    return sums


def percent(hit, count):
    return 100.0 * hit / count if count else 0.0


def figure(row):
    return (f"lines {percent(row[0], row[1]):5.1f}% ({row[0]}/{row[1]})  "
            f"branches {percent(row[2], row[3]):5.1f}% ({row[2]}/{row[3]})")


# MAIN
def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of rtl/")
    parser.add_argument("--root", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--builds", required=True, help="build names, in report order")
    parser.add_argument("--run", action="append", default=[],
                        help="BUILD:top|unit:NAME:STEM, with STEM.status and STEM.dat")
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    rtl_dir = os.path.join(root, "rtl")
    builds = args.builds.split()
    failures = []
    notes = []

    # Runs
    top_points = {build: {} for build in builds}
    unit_points = {build: {} for build in builds}
    runs = {build: [] for build in builds}
    for spec in args.run:
        parts = spec.split(":")
        if len(parts) != 4 or parts[0] not in builds or parts[1] not in ("top", "unit"):
            raise CoverageError(f"run '{spec}' not understood")
        build, kind, name, stem = parts
        status_file = stem + ".status"
        dat = stem + ".dat"
        status = ""
        if os.path.isfile(status_file):
            with open(status_file) as handle:
                status = handle.read().strip()
        if status != "PASS":
            failures.append(f"{build} {kind} run {name}: status '{status or 'missing'}' "
                            f"({status_file}), so its coverage is not counted")
            continue
        points, _ = read_dat(dat, rtl_dir)
        if not points:
            failures.append(f"{build} {kind} run {name}: no point of rtl/ in {dat}")
            continue
        target = top_points[build] if kind == "top" else unit_points[build]
        for key, (count, spans) in points.items():
            entry = target.setdefault(key, [0, set()])
            entry[0] += count
            entry[1] |= spans
        runs[build].append(f"{kind} {name}")

    exclusions = read_exclusions(args.exclusions, builds)
    sources = Sources(rtl_dir)

    # Per build, points of the top-level runs with the unit hits added
    merged = {}
    excluded = {}
    for build in builds:
        if not top_points[build]:
            failures.append(f"{build}: no top-level run counted, so the build has no figure")
        points = {key: [count, set(spans)] for key, (count, spans) in top_points[build].items()}
        outside = 0
        for key, (count, _) in unit_points[build].items():
            if key in points:
                points[key][0] += count
            else:
                outside += 1
        if outside:
            notes.append(f"{build}: {outside} unit points are not in the top-level build "
                         f"(other parameters or modules), so they are not counted")
        merged[build] = points
        excluded[build] = {}
        for key in points:
            record = excluded_by(exclusions, sources, build, key)
            if record:
                record["matched"] += 1
                excluded[build][key] = record
                if points[key][0] > 0:
                    failures.append(f"{build}: excluded point {key[0]}:{key[1]} {key[3]} was hit "
                                    f"{points[key][0]} times ({record['at']})")

    # Overall, a point is hit in any build and excluded where it exists
    overall = {}
    overall_excluded = {}
    for build in builds:
        for key, (count, spans) in merged[build].items():
            entry = overall.setdefault(key, [0, set()])
            entry[0] += count
            entry[1] |= spans
    for key in overall:
        records = [excluded[build].get(key) for build in builds if key in merged[build]]
        if all(records):
            overall_excluded[key] = records[0]

    tables = {build: tally(merged[build], excluded[build]) for build in builds}
    tables["overall"] = tally(overall, overall_excluded)

    # Report
    os.makedirs(args.out, exist_ok=True)
    report = []
    report.append("Line and branch coverage of rtl/ (make coverage)")
    report.append("")
    report.append("A point is one of Verilator's line coverage points, keyed by file, line, column")
    report.append("and kind over every instance and run. A line is a source line in the span of a")
    report.append("point, hit when any point over it was hit. A branch is a point of kind if, else,")
    report.append("elsif, case or cond_then and cond_else: either side of each if (an if without else")
    report.append("included), each arm of an else-if chain, each case item with default, and either")
    report.append("side of each ?: operator.")
    report.append("")
    excluded["overall"] = overall_excluded
    for build in builds + ["overall"]:
        report.append(f"{build:8s} {figure(total(tables[build]))}  "
                      f"{len(excluded[build])} points excluded")
    report.append("")
    for build in builds:
        report.append(f"{build} runs: {len(runs[build])} ({', '.join(runs[build])})")
    report.append("")
    for build in builds + ["overall"]:
        report.append(f"Per file, {build}")
        for name in sorted(tables[build]):
            report.append(f"  {name:22s} {figure(tables[build][name])}")
        report.append("")
    report.append("Exclusions")
    for record in exclusions:
        within = f" in case /{record['selector'].pattern}/" if record["selector"] else ""
        report.append(f"  {record['at']} {record['file']} {' '.join(record['kinds'])} "
                      f"/{record['pattern'].pattern}/{within} on {' '.join(record['builds'])}: "
                      f"{record['matched']} points. {record['reason']}")
        if record["matched"] == 0:
            notes.append(f"exclusion {record['at']} matched no point")
    report.append("")
    for note in notes:
        report.append(f"note: {note}")

    uncovered = []
    for build in builds:
        for key in sorted(merged[build]):
            if key in excluded[build] or merged[build][key][0] > 0:
                continue
            name, line, column, kind = key
            text = sources.line(name, line).strip()
            uncovered.append(f"{build:8s} {name}:{line}:{column} {kind:9s} {text}")
    with open(os.path.join(args.out, "uncovered.txt"), "w") as handle:
        handle.write("\n".join(uncovered) + "\n")

    for build in builds + ["overall"]:
        row = total(tables[build])
        line_pct = percent(row[0], row[1])
        branch_pct = percent(row[2], row[3])
        if line_pct < args.min_line or branch_pct < args.min_branch:
            failures.append(f"{build}: lines {line_pct:.1f}% and branches {branch_pct:.1f}% "
                            f"against {args.min_line:.0f}% and {args.min_branch:.0f}%")

    for failure in failures:
        report.append(f"FAIL: {failure}")
    report.append("coverage: " + ("FAIL" if failures else "PASS"))
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")

    for line in report:
        if re.match(r"(" + "|".join(builds) + r"|overall) +lines", line):
            print(line)
    for line in report:
        if line.startswith(("note:", "FAIL:", "coverage:")):
            print(line)
    print(f"report in {os.path.join(args.out, 'report.txt')}, "
          f"uncovered points in {os.path.join(args.out, 'uncovered.txt')}")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except CoverageError as error:
        print(f"coverage: FAIL: {error}")
        sys.exit(1)
