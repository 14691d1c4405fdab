#!/usr/bin/env python3
"""Sign-off checks on a routed unit"""

import argparse
import json
import re
import sys
from pathlib import Path


def load(path):
    if not path.is_file():
        raise FileNotFoundError(f"missing {path}")
    return json.loads(path.read_text())


def metric(data, key, source):
    if key not in data:
        raise KeyError(f"no {key} in {source}")
    return data[key]


CHECKS = ("setup", "hold", "recovery", "removal")


def corner_report(path):
    """Worst slack of each check, clock latency and earliest unit output at each corner"""
    if not path.is_file():
        raise FileNotFoundError(f"missing {path}")
    slacks = {}
    latency = {}
    earliest = {}
    current = None
    for line in path.read_text().splitlines():
        heading = re.match(r"^corner (WC|BC) (setup|hold|recovery|removal|clock latency|earliest unit output)$", line)
        if heading:
            current = (heading.group(1), heading.group(2))
            continue
        if current is None:
            continue
        corner, section = current
        if section in CHECKS:
            row = re.match(r"^(\S+)\s+(-?\d+(?:\.\d+)?)$", line)
            if row:
                value = float(row.group(2))
                slacks[current] = min(value, slacks.get(current, value))
        elif section == "clock latency":
            row = re.match(r"^\s+(-?\d+(?:\.\d+)?)\s+(-?\d+(?:\.\d+)?) latency$", line)
            if row:
                low, high = float(row.group(1)), float(row.group(2))
                old_low, old_high = latency.get(corner, (low, high))
                latency[corner] = (min(low, old_low), max(high, old_high))
        else:
            row = re.match(r"^\S+ \(output\)\s+(-?\d+(?:\.\d+)?)\s+(-?\d+(?:\.\d+)?)\s+", line)
            if row:
                value = float(row.group(2))
                earliest[corner] = min(value, earliest.get(corner, value))
    ordered = {}
    for corner in ("WC", "BC"):
        for kind in CHECKS:
            if (corner, kind) not in slacks:
                raise ValueError(f"no {kind} slack at corner {corner} in {path}")
            ordered[(corner, kind)] = slacks[(corner, kind)]
        if corner not in latency:
            raise ValueError(f"no clock latency at corner {corner} in {path}")
        if corner not in earliest:
            raise ValueError(f"no earliest unit output at corner {corner} in {path}")
    return ordered, latency, earliest


def unit_input_delay_min(sdc):
    """Minimum input delay that the constraints give inputs from a neighbouring unit"""
    if not sdc.is_file():
        raise FileNotFoundError(f"missing {sdc}")
    found = re.search(r"^set unit_input_delay_min (\d+(?:\.\d+)?)$", sdc.read_text(), re.MULTILINE)
    if not found:
        raise ValueError(f"no unit_input_delay_min in {sdc}")
    return float(found.group(1))


def macro_kinds(netlist, expected):
    """Instances of each expected macro kind in the routed netlist"""
    text = netlist.read_text()
    return {
        kind: len(re.findall(rf"^\s*{re.escape(kind)}\s+\S+\s*\(", text, re.MULTILINE))
        for kind in expected
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--corners", required=True, type=Path, help="report of the slack at each corner")
    parser.add_argument("--sdc", required=True, type=Path, help="constraints of the layout")
    parser.add_argument("--macros", help="expected macros as KIND:COUNT words")
    args = parser.parse_args()

    logs = args.dir / "logs" / "asap7" / args.top / "base"
    reports = args.dir / "reports" / "asap7" / args.top / "base"
    results = args.dir / "results" / "asap7" / args.top / "base"
    print(f"check: {args.top} in {args.dir}")

    try:
        finish = load(logs / "6_report.json")
        route = load(logs / "5_2_route.json")
        figures = {
            "cells": metric(finish, "finish__design__instance__count__stdcell", "6_report"),
            "area": metric(finish, "finish__design__instance__area__stdcell", "6_report"),
            "macros": metric(finish, "finish__design__instance__count__macros", "6_report"),
            "die_area": metric(finish, "finish__design__die__area", "6_report"),
            "setup_ws": metric(finish, "finish__timing__setup__ws", "6_report"),
            "setup_tns": metric(finish, "finish__timing__setup__tns", "6_report"),
            "hold_ws": metric(finish, "finish__timing__hold__ws", "6_report"),
            "hold_tns": metric(finish, "finish__timing__hold__tns", "6_report"),
            "nets": metric(finish, "finish__design__nets", "6_report"),
            "routed": metric(route, "detailedroute__route__net", "5_2_route")
            + metric(route, "detailedroute__route__net__special", "5_2_route"),
            "drc": metric(route, "detailedroute__route__drc_errors", "5_2_route"),
            "antenna": metric(route, "detailedroute__antenna__violating__nets", "5_2_route"),
        }
        corners, latency, earliest = corner_report(args.corners)
        input_min = unit_input_delay_min(args.sdc)
        drc_report = reports / "5_route_drc.rpt"
        if not drc_report.is_file():
            raise FileNotFoundError(f"missing {drc_report}")
        for name in ("6_final.v", "6_final.gds", "6_final.def"):
            if not (results / name).is_file():
                raise FileNotFoundError(f"missing {results / name}")
        expected = {}
        if args.macros is not None:
            for word in args.macros.split():
                kind, count = word.split(":")
                expected[kind] = int(count)
            kinds = macro_kinds(results / "6_final.v", expected)
    except (FileNotFoundError, KeyError, ValueError) as error:
        print(f"FAIL {args.top}: {error}")
        return 1

    print(f"standard cells     {figures['cells']:10d}")
    print(f"cell area          {figures['area']:10.1f} um2")
    print(f"macros             {figures['macros']:10d}")
    for kind in expected:
        print(f"  {kind:<18}{kinds[kind]:9d}")
    print(f"die area           {figures['die_area']:10.1f} um2")
    print(f"setup slack        {figures['setup_ws']:10.1f} ps (WC and BC)")
    print(f"setup TNS          {figures['setup_tns']:10.1f} ps")
    print(f"hold slack         {figures['hold_ws']:10.1f} ps (WC and BC)")
    print(f"hold TNS           {figures['hold_tns']:10.1f} ps")
    for (corner, kind), value in corners.items():
        label = f"{kind} slack {corner}"
        print(f"{label:<19}{value:10.1f} ps")
    for corner in ("WC", "BC"):
        low, high = latency[corner]
        label = f"clock latency {corner}"
        print(f"{label:<19}{low:10.1f} to {high:.1f} ps")
    for corner in ("WC", "BC"):
        label = f"unit output {corner}"
        print(f"{label:<19}{earliest[corner]:10.1f} ps")
    print(f"nets routed        {figures['routed']:10d} of {figures['nets']}")
    print(f"router DRC errors  {figures['drc']:10d}")
    print(f"antenna nets       {figures['antenna']:10d}")

    failures = []
    if figures["setup_ws"] < 0:
        failures.append(f"setup slack {figures['setup_ws']:.1f} ps")
    if figures["hold_ws"] < 0:
        failures.append(f"hold slack {figures['hold_ws']:.1f} ps")
    if args.macros is not None:
        if figures["macros"] != sum(expected.values()):
            failures.append(f"{figures['macros']} macros, expected {sum(expected.values())}")
        for kind, count in expected.items():
            if kinds[kind] != count:
                failures.append(f"{kinds[kind]} {kind}, expected {count}")
    for (corner, kind), value in corners.items():
        if value < 0:
            failures.append(f"{kind} slack {value:.1f} ps at corner {corner}")
    # The neighbours' input delays assume that no output changes earlier
    for corner, value in earliest.items():
        if value < input_min:
            failures.append(
                f"an output to a neighbouring unit changes {value:.1f} ps after the clock at corner "
                f"{corner}, before the {input_min:.0f} ps minimum delay of unit inputs"
            )
    if figures["routed"] < figures["nets"]:
        failures.append(f"{figures['nets'] - figures['routed']} nets not routed")
    if figures["drc"] != 0:
        failures.append(f"{figures['drc']} router DRC errors")
    if drc_report.stat().st_size != 0:
        failures.append(f"{drc_report} is not empty")
    if figures["antenna"] != 0:
        failures.append(f"{figures['antenna']} nets with antenna violations")

    for failure in failures:
        print(f"FAIL {args.top}: {failure}")
    if failures:
        return 1
    print(f"PASS {args.top}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
