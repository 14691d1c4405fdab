#!/usr/bin/env python3
"""Mutant proof report check"""

import json
import re
import sys

OUTPUT = re.compile(r"^\s*output\s+(?:signed\s+)?(?:\[(\d+):(\d+)\]\s*)?\S+\s*;", re.M)


def output_bits(reference):
    """Count the output bits of the reference's one flat module."""
    with open(reference) as handle:
        text = handle.read()
    return sum(abs(int(high) - int(low)) + 1 if high else 1
               for high, low in OUTPUT.findall(text))


def main():
    reference, report_path, side = sys.argv[1:4]
    try:
        return check(reference, report_path, side)
    except (OSError, ValueError, KeyError, TypeError) as error:
        print(f"mutant proof: {side} report {report_path} could not be read: {error!r}")
        return 1


def check(reference, report_path, side):
    with open(report_path) as handle:
        report = json.load(handle)
    counted = report["counted"]
    problems = []

    # Check the pass itself
    if report["verdict"] != "EQUIVALENT" or report["exit_code"] != 0:
        problems.append(f"verdict {report['verdict']}, exit {report['exit_code']}")

    # Check that every output of the top was compared
    bits = output_bits(reference)
    if bits == 0 or counted["outputs_compared"] != bits:
        problems.append(f"{counted['outputs_compared']} outputs compared of {bits}")

    # Check that no point was left out on either side
    for design in report["designs"]:
        points = design["compare_points"]
        left = {name: points[name] for name in ("one_sided", "open", "broken") if points[name]}
        left.update({name: count for name, count in points["skipped"].items() if count})
        if left:
            problems.append(f"{design['role']} points left out: {left}")
    if counted["sinks_let_off"] or any(counted["instances_dropped"]):
        problems.append(f"sinks let off {counted['sinks_let_off']}, "
                        f"instances dropped {counted['instances_dropped']}")

    if problems:
        print(f"mutant proof: {side} report refused: " + "; ".join(problems))
        return 1
    print(f"mutant proof: {side} compared {bits} output bits and "
          f"{counted['box_pins_compared']} macro pins")
    return 0


if __name__ == "__main__":
    sys.exit(main())
