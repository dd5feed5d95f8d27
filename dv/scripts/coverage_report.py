#!/usr/bin/env python3
"""Merge the coverage data of make coverage and report it per unit and covergroup."""

import argparse
import collections
import glob
import os
import subprocess
import sys

# Source folders under rtl/ and the unit each one belongs to
UNITS = {
    "rx": "rx",
    "bm": "bm",
    "fwd": "fwd",
    "cq": "commit/qm",
    "tx": "tx",
    "time": "time",
    "psfp": "psfp",
    "mgmt": "mgmt",
    "common": "common",
    "pkg": "pkg",
    "top": "top",
}


def read_points(path):
    """Yield (fields, count) for every point of a Verilator coverage file."""
    with open(path, encoding="utf-8", errors="replace") as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            key, _, count = line.rstrip("\n").rpartition("' ")
            fields = {}
            for item in key[3:].split("\x01"):
                name, sep, value = item.partition("\x02")
                if sep:
                    fields[name] = value
            yield fields, int(count)


def unit_of(source):
    parts = os.path.normpath(source).split(os.sep)
    if "rtl" not in parts:
        return None
    at = parts.index("rtl")
    if len(parts) - at < 3:
        return None
    return UNITS.get(parts[at + 1])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="folder of per-run .dat files")
    parser.add_argument("--out", required=True, help="folder for the merged file and report")
    parser.add_argument("--target", type=float, default=90.0, help="line target per unit, in %%")
    args = parser.parse_args()

    runs = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    if not runs:
        print(f"coverage: no data files in {args.data}")
        return 1
    merged = os.path.join(args.out, "merged.dat")
    annotated = os.path.join(args.out, "annotated")
    subprocess.run(["verilator_coverage", "--write", merged] + runs, check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", annotated, merged], check=True,
                   stdout=subprocess.DEVNULL)

    # A line or branch point counts once per source position, hit when any instance hit it
    lines = {}
    bins = collections.defaultdict(dict)
    for fields, count in read_points(merged):
        kind = fields.get("t", "")
        page = fields.get("page", "")
        if kind in ("line", "branch") or page.startswith(("v_line/", "v_branch/")):
            unit = unit_of(fields.get("f", ""))
            if unit is None:
                continue
            key = (unit, fields.get("f"), int(fields.get("l", 0)), fields.get("n"),
                   fields.get("o"), kind)
            lines[key] = max(lines.get(key, 0), count)
        elif kind == "covergroup" or page.startswith("v_covergroup/"):
            group = page.split("/", 1)[-1]
            name = fields.get("h", "").split(".", 1)[-1]
            bins[group][name] = bins[group].get(name, 0) + count
        elif page.startswith("v_user/") and unit_of(fields.get("f", "")):
            name = f'{fields.get("f")}:{fields.get("l")} {fields.get("o", "")}'.strip()
            bins["rtl cover properties"][name] = \
                bins["rtl cover properties"].get(name, 0) + count

    totals = collections.defaultdict(lambda: [0, 0])
    missed = collections.defaultdict(list)
    for (unit, source, line, _, what, kind), count in lines.items():
        totals[unit][1] += 1
        if count:
            totals[unit][0] += 1
        else:
            missed[unit].append((source, line, kind, what))

    report = []
    below = []
    report.append(f"Line coverage over {len(runs)} runs (branch arms count as lines), "
                  f"target {args.target:g} %")
    report.append(f"{'unit':<10} {'hit':>7} {'lines':>7} {'percent':>8}")
    for unit in UNITS.values():
        if unit not in totals:
            continue
        hit, total = totals[unit]
        percent = 100.0 * hit / total
        flag = "" if percent >= args.target else "  below target"
        if flag:
            below.append(unit)
        report.append(f"{unit:<10} {hit:>7} {total:>7} {percent:>7.1f}%{flag}")

    for group in sorted(bins):
        hit = sorted(name for name, count in bins[group].items() if count)
        empty = sorted(name for name, count in bins[group].items() if not count)
        report.append("")
        report.append(f"{group}: {len(hit)} of {len(hit) + len(empty)} bins hit")
        for name in hit:
            report.append(f"  hit    {name} ({bins[group][name]})")
        for name in empty:
            report.append(f"  empty  {name}")

    text = "\n".join(report) + "\n"
    with open(os.path.join(args.out, "report.txt"), "w", encoding="utf-8") as out:
        out.write(text)
    with open(os.path.join(args.out, "uncovered.txt"), "w", encoding="utf-8") as out:
        for unit in sorted(missed):
            for source, line, kind, what in sorted(missed[unit]):
                out.write(f"{unit} {source}:{line} {kind} {what}\n")
    print(text, end="")
    print(f"coverage: report in {args.out}/report.txt, uncovered lines in "
          f"{args.out}/uncovered.txt, annotated sources in {annotated}")
    if below:
        print(f"coverage: {', '.join(below)} below {args.target:g} %")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
