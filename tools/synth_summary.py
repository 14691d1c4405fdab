#!/usr/bin/env python3
"""Synthesis summary and checks"""

import argparse
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"empty report {path}")
    return text


def field(text, pattern, source):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError(f"no match for '{pattern}' in {source}")
    return match


def parse_results(folder):
    text = read(folder, "results.txt")
    return {
        "cells": int(field(text, r"^cells (\d+)$", "results.txt").group(1)),
        "registers": int(field(text, r"^registers (\d+)$", "results.txt").group(1)),
        "area": float(field(text, r"^area ([\d.]+)$", "results.txt").group(1)),
        "wns": float(field(text, r"^worst slack (-?[\d.]+)$", "results.txt").group(1)),
        "tns": float(
            field(text, r"^total negative slack (-?[\d.]+)$", "results.txt").group(1)
        ),
    }


def parse_estimate(folder):
    # The closing note gives the slack against the layout estimate
    text = read(folder, "synth.log")
    match = field(
        text,
        r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
        r"the clock of (\d+) ps is (?:met with (-?\d+) ps to spare|missed by (\d+) ps)",
        "synth.log",
    )
    if match.group(5) is not None:
        return float(match.group(5))
    return -float(match.group(6))


def parse_area(folder):
    text = read(folder, "area.txt")
    return float(field(text, r"^area ([\d.]+)$", "area.txt").group(1))


def parse_tns(folder):
    text = read(folder, "tns.txt")
    return float(field(text, r"^tns (-?[\d.]+)$", "tns.txt").group(1))


def parse_macros(folder):
    text = read(folder, "macros.txt")
    kinds = {}
    total = None
    for line in text.splitlines():
        words = line.split()
        if len(words) == 3 and words[0] == "macro":
            kinds[words[1]] = int(words[2])
        elif len(words) == 2 and words[0] == "macro_total":
            total = int(words[1])
        else:
            raise ReportError(f"unparsed line in macros.txt: {line}")
    if total is None or total != sum(kinds.values()):
        raise ReportError("macros.txt total missing or inconsistent")
    return kinds


def parse_units(folder):
    text = read(folder, "unit_slack.txt")
    units = {}
    for line in text.splitlines():
        words = line.split()
        if len(words) != 3 or words[0] != "unit_slack":
            raise ReportError(f"unparsed line in unit_slack.txt: {line}")
        units[words[1]] = float(words[2])
    return units


def parse_paths(folder):
    text = read(folder, "paths.txt")
    paths = []
    for block in re.split(r"\n(?=Endpoint )", text.strip()):
        head = re.match(r"Endpoint (\S+), slack (-?[\d.]+)\nStartpoint (\S+),", block)
        if not head:
            raise ReportError("unparsed path in paths.txt")
        depth = len(re.findall(r"^\s+[\d.]+\s+[\d.]+ [v^]\s.*->.*\(", block, re.M))
        paths.append(
            {
                "end": head.group(1),
                "slack": float(head.group(2)),
                "start": head.group(3),
                "depth": depth,
            }
        )
    if not paths:
        raise ReportError("no path in paths.txt")
    return paths


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument(
        "--macros", default="", help="expected macro counts as KIND:COUNT words"
    )
    args = parser.parse_args()

    print(f"summary: {args.top} in {args.dir}")
    failures = []
    try:
        results = parse_results(args.dir)
        estimate = parse_estimate(args.dir)
        area = parse_area(args.dir)
        tns = parse_tns(args.dir)
        macros = parse_macros(args.dir)
        units = parse_units(args.dir)
        paths = parse_paths(args.dir)
        if not (args.dir / f"{args.top}.v").is_file():
            raise ReportError(f"missing netlist {args.top}.v")
    except (ReportError, ValueError) as error:
        print(f"FAIL {args.top}: {error}")
        return 1

    print(f"worst slack             {estimate:10.1f} ps (layout estimate)")
    print(f"worst path slack        {results['wns']:10.1f} ps (before buffering)")
    print(f"total negative slack    {tns:10.1f} ps (before buffering)")
    print(f"cells                   {results['cells']:10d}")
    print(f"registers               {results['registers']:10d}")
    print(f"area                    {area:10.1f} um2")
    print(f"macros                  {sum(macros.values()):10d}")
    for kind, count in sorted(macros.items()):
        print(f"  {kind:22s}{count:10d}")
    print("worst slack by instance (before buffering)")
    for unit, slack in sorted(units.items()):
        print(f"  {unit:22s}{slack:10.1f} ps")
    print("worst paths before buffering (slack, depth, start -> end)")
    for path in paths:
        print(
            f"  {path['slack']:9.1f} {path['depth']:4d}  {path['start']} -> {path['end']}"
        )

    # Checks
    expected = {}
    for word in args.macros.split():
        kind, _, count = word.partition(":")
        expected[kind] = int(count)
    for kind in sorted(set(expected) | set(macros)):
        if macros.get(kind, 0) != expected.get(kind, 0):
            failures.append(
                f"{kind}: {macros.get(kind, 0)} macros, expected {expected.get(kind, 0)}"
            )
    # The gate is the slack with the layout estimate (wires, clock tree and
    # the buffers that layout adds). The path report has no buffers on wide
    # fan-outs, so its slack is lower and is only printed.
    if estimate < 0:
        failures.append(f"worst slack {estimate:.1f} ps")
    if abs(results["tns"] - tns) > 1.0:
        failures.append("total negative slack differs between reports")

    if failures:
        for failure in failures:
            print(f"FAIL {args.top}: {failure}")
        return 1
    print(f"PASS {args.top}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
