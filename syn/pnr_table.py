#!/usr/bin/env python3
import argparse
import pathlib
import sys

CORNERS = ("WC", "BC")
KEYS = ["cells", "area_um2", "utilization_pct", "unrouted_nets", "drc_violations"]
KEYS += [f"{kind}_slack_ps_{corner}" for corner in CORNERS for kind in ("setup", "hold")]
COLUMNS = [
    "unit", "cells", "area um2", "util %", "setup WC", "hold WC", "setup BC", "hold BC",
    "unrouted", "DRC", "equivalence", "layout s",
]


class ReportError(Exception):
    pass


def read_layout(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        key, sep, value = line.partition(":")
        if not sep or not value.strip():
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        values[key.strip()] = value.strip()
    for key in KEYS:
        if key not in values:
            raise ReportError(f"{path} has no {key}")
        try:
            float(values[key])
        except ValueError as error:
            raise ReportError(f"{path}: {key} is '{values[key]}', not a number") from error
    return values


def read_equivalence(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    lines = path.read_text().split("\n")
    text = lines[0].strip()
    if text != "proved" and not text.startswith("not proved"):
        raise ReportError(f"{path}: cannot read '{text}'")
    return text


def read_layout_time(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[0] == "layout" and fields[2] == "s":
            return fields[1]
    raise ReportError(f"{path} has no layout time")


def unit_row(unit_dir):
    errors = []
    try:
        layout = read_layout(unit_dir / "report" / "layout.rpt")
    except ReportError as error:
        errors.append(str(error))
        layout = {key: "-" for key in KEYS}
    try:
        equivalence = read_equivalence(unit_dir / "lec" / "lec.txt")
    except ReportError as error:
        errors.append(str(error))
        equivalence = "-"
    try:
        seconds = read_layout_time(unit_dir / "times.txt")
    except ReportError as error:
        errors.append(str(error))
        seconds = "-"
    row = [unit_dir.name, layout["cells"], layout["area_um2"], layout["utilization_pct"]]
    row += [layout[f"{kind}_slack_ps_{corner}"] for corner in CORNERS for kind in ("setup", "hold")]
    row += [layout["unrouted_nets"], layout["drc_violations"], equivalence, seconds]
    if layout["cells"] != "-":
        for corner in CORNERS:
            for kind in ("setup", "hold"):
                if float(layout[f"{kind}_slack_ps_{corner}"]) < 0:
                    errors.append(f"{kind} at {corner}")
        if int(layout["unrouted_nets"]) != 0:
            errors.append("unrouted nets")
        if int(layout["drc_violations"]) != 0:
            errors.append("router DRC")
    if equivalence not in ("proved", "-"):
        errors.append("equivalence")
    return row, errors


def grouped(cell):
    try:
        number = float(cell)
    except ValueError:
        return cell
    if "." in cell:
        return f"{number:,.1f}"
    return f"{int(number):,}"


def print_rst(rows):
    header = [name[:1].upper() + name[1:] for name in rows[0]]
    body = [[cell if column == 0 else grouped(cell) for column, cell in enumerate(row)]
            for row in rows[1:]]
    widths = [max(len(row[column]) for row in [header] + body) for column in range(len(header))]
    rule = " ".join("=" * width for width in widths)
    print(rule)
    print(" ".join(cell.ljust(width) for cell, width in zip(header, widths)).rstrip())
    print(rule)
    for row in body:
        print(" ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    print(rule)


def main():
    parser = argparse.ArgumentParser(description="Layout table of the units in build/pnr.")
    parser.add_argument("pnr_dir", type=pathlib.Path)
    parser.add_argument("units", nargs="+")
    parser.add_argument("--rst", action="store_true",
                        help="print a reStructuredText table with grouped digits")
    args = parser.parse_args()

    rows = [COLUMNS]
    failed = []
    for unit in args.units:
        row, errors = unit_row(args.pnr_dir / unit)
        rows.append(row)
        if errors:
            failed.append(f"{unit}: {', '.join(errors)}")

    if args.rst:
        print_rst(rows)
    else:
        widths = [max(len(row[column]) for row in rows) for column in range(len(COLUMNS))]
        for row in rows:
            print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    print("slacks in ps, WC slow corner and BC fast corner")
    for line in failed:
        print(f"FAIL {line}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
