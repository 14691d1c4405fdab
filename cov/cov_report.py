#!/usr/bin/env python3
"""Coverage figures for the RTL from merged Verilator coverage data."""

import argparse
import hashlib
import os
import re
import sys

RTL_PREFIX = "rtl/"
RTL_SUFFIXES = (".v", ".sv")

# Point kinds as Verilator 5.052 writes them (key t, comment o)
BLOCK_COMMENTS = {"block"}
ARM_COMMENTS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
CODE_TYPES = {"line", "branch"}
USER_TYPES = {"user", "covergroup"}
SKIPPED_BIN_TYPES = {"ignore", "illegal"}

RECORD = re.compile(r"^C '(.*)' (\d+)$")


class Failure(Exception):
    pass


def parse_lines(spec, where):
    """Turn a Verilator line list such as 64,67-69 into line numbers."""
    lines = set()
    for part in spec.split(","):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
        if not match:
            raise Failure(f"{where}: cannot read line list '{spec}'")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        lines.update(range(first, last + 1))
    return lines


def read_data(path):
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            where = f"{path}:{number}"
            if number == 1:
                if not text.startswith("# SystemC::Coverage-"):
                    raise Failure(f"{where}: not a Verilator coverage file")
                continue
            match = RECORD.match(text)
            if not match:
                raise Failure(f"{where}: unparsed line: {text[:80]!r}")
            keys = {}
            for field in match.group(1).split("\x01"):
                if not field:
                    continue
                if "\x02" not in field:
                    raise Failure(f"{where}: unparsed field {field!r}")
                key, value = field.split("\x02", 1)
                keys[key] = value
            for key in ("f", "t"):
                if key not in keys:
                    raise Failure(f"{where}: record without key '{key}'")
            keys["count"] = int(match.group(2))
            keys["text"] = text + "\n"
            keys["where"] = where
            points.append(keys)
    return points


def read_list(path, seen=None):
    """Expand a file list (+incdir+, -f and paths) into source paths."""
    if not os.path.isfile(path):
        raise Failure(f"missing file list {path}")
    seen = seen if seen is not None else set()
    files = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.split("//")[0].strip()
            if not text or text.startswith("#"):
                continue
            if text.startswith("+incdir+") or text.startswith("+define+"):
                continue
            if text.startswith("-f "):
                nested = text[3:].strip()
                if nested not in seen:
                    seen.add(nested)
                    files.extend(read_list(nested, seen))
                continue
            if text.startswith("-") or text.startswith("+") or " " in text:
                raise Failure(f"{path}:{number}: unparsed file list entry '{text}'")
            if not os.path.isfile(text):
                raise Failure(f"{path}:{number}: missing file {text}")
            files.append(text)
    return files


def is_rtl(path):
    return path.startswith(RTL_PREFIX) and path.endswith(RTL_SUFFIXES)


class Source:
    def __init__(self, path):
        if not os.path.isfile(path):
            raise Failure(f"missing source file {path}")
        with open(path, encoding="utf-8") as handle:
            self.lines = handle.read().split("\n")

    def text(self, line):
        if 1 <= line <= len(self.lines):
            return self.lines[line - 1]
        return ""


class Exclusion:
    def __init__(self, path, target, reason, where):
        self.path = path
        self.target = target
        self.reason = reason
        self.where = where
        self.used = 0
        self.pattern = None
        self.function = None
        self.first = self.last = None
        if target == "*":
            return
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", target)
        if match:
            self.first = int(match.group(1))
            self.last = int(match.group(2) or self.first)
        elif target.startswith("re:"):
            try:
                self.pattern = re.compile(target[3:])
            except re.error as error:
                raise Failure(f"{where}: bad pattern: {error}")
        elif target.startswith("function:"):
            self.function = target[len("function:"):]
        else:
            raise Failure(f"{where}: target must be *, N, N-M, re:PATTERN or function:NAME")

    def bind(self, source):
        """Find the lines of a named function in the source."""
        if self.function is None or self.first is not None:
            return
        start = re.compile(r"^\s*function\b.*\b" + re.escape(self.function) + r"\s*[;(]")
        for number, text in enumerate(source.lines, 1):
            if self.first is None and start.search(text):
                self.first = number
            elif self.first is not None and re.match(r"^\s*endfunction\b", text):
                self.last = number
                return
        raise Failure(f"{self.where}: no function {self.function} in {self.path}")

    def matches(self, path, line, spans, source):
        if path != self.path:
            return False
        if self.target == "*":
            return True
        if self.pattern is not None:
            return bool(self.pattern.search(source.text(line)))
        self.bind(source)
        inside = self.first <= line <= self.last
        if self.function is None and spans:
            inside = inside or all(self.first <= n <= self.last for n in spans)
        return inside


def read_exclusions(path):
    if not os.path.isfile(path):
        raise Failure(f"missing exclusion list {path}")
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            where = f"{path}:{number}"
            fields = text.split("\t")
            if len(fields) != 3 or not all(f.strip() for f in fields):
                raise Failure(f"{where}: want file, line or pattern, reason (tab separated)")
            if not os.path.isfile(fields[0]):
                raise Failure(f"{where}: missing file {fields[0]}")
            rules.append(Exclusion(fields[0], fields[1], fields[2].strip(), where))
    return rules


def read_plan(path, pattern):
    """Cover points of the test plan's "Cover points" table.

    Returns the required names and those the plan marks as reported only.
    """
    with open(path, encoding="utf-8") as handle:
        text = handle.read().split("\n")
    start = None
    for number in range(len(text) - 1):
        if text[number].strip() == "Cover points" and re.fullmatch(r"[-=~^]{3,}", text[number + 1].strip()):
            start = number + 2
            break
    if start is None:
        raise Failure(f"{path}: no section 'Cover points'")
    section = []
    for number in range(start, len(text)):
        if number + 1 < len(text) and text[number].strip() and \
                re.fullmatch(r"[-=~^]{3,}", text[number + 1].strip()):
            break
        section.append(text[number])

    # Split the list-table into rows and cells
    rows = []
    for line in section:
        if re.match(r"^\s*\* - ", line):
            rows.append([line.split("- ", 1)[1]])
        elif rows and re.match(r"^\s+- ", line):
            rows[-1].append(line.split("- ", 1)[1])
        elif rows:
            rows[-1][-1] += " " + line.strip()
    required = set()
    reported = set()
    for cells in rows[1:]:
        names = set(re.findall(pattern, cells[0]))
        if cells[-1].strip().lower().startswith("reported only"):
            reported |= names
        else:
            required |= names
    if not required | reported:
        raise Failure(f"{path}: the cover point table names no cover points")
    return required, reported


def line_ranges(lines):
    ranges = []
    for line in sorted(lines):
        if ranges and line == ranges[-1][1] + 1:
            ranges[-1][1] = line
        else:
            ranges.append([line, line])
    return ranges


def shown(value, entries):
    return f"{value:>6.1f}" if entries else f"{'-':>6}"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--compiled", action="append", default=[],
                        help="file list that a run compiled")
    parser.add_argument("--require", help="file list whose RTL must all be measured")
    parser.add_argument("--expect", action="append", default=[],
                        help="data file that a run must have written")
    parser.add_argument("--plan", help="test plan naming the cover points")
    parser.add_argument("--plan-gate", action="store_true",
                        help="fail on a cover point of the test plan that is never hit")
    parser.add_argument("--plan-names", default=r"\bCP_[A-Z0-9_]+\b",
                        help="pattern of a cover point name in the test plan")
    parser.add_argument("--min", type=float, default=90.0,
                        help="lowest total line and branch percentage")
    parser.add_argument("--manifest", help="SHA-1 sums of the RTL taken before the first build")
    parser.add_argument("--write-rtl", help="write the RTL points alone here")
    parser.add_argument("--missed", help="write missed lines and branches here")
    parser.add_argument("--summary", help="write the per-file table here")
    options = parser.parse_args()

    errors = []

    # Check every run left its data
    for path in options.expect:
        if not os.path.isfile(path):
            errors.append(f"missing data file {path}")

    if not os.path.isfile(options.data):
        raise Failure(f"missing data file {options.data}")
    print(f"coverage: reading {options.data}")
    points = read_data(options.data)
    rules = read_exclusions(options.exclusions)

    # Collect the RTL that the runs compiled
    compiled = set()
    for path in options.compiled:
        compiled.update(f for f in read_list(path) if is_rtl(f))

    sources = {}
    lines = {}      # file -> line -> [hits, counted, excluded by]
    arms = {}       # file -> (line, column, comment) -> [hits, excluded by, text]
    user = {}       # (file, line, label) -> hits
    rtl_records = []
    for point in points:
        path = point["f"]
        kind = point["t"]
        if kind in USER_TYPES:
            if point.get("bin_type") in SKIPPED_BIN_TYPES:
                continue
            if kind == "covergroup":
                label = point.get("h", point.get("bin", "?"))
            else:
                label = point.get("o", "cover")
                if label == "cover":
                    label = point.get("h", "cover")
            key = (path, int(point.get("l", "0")), label)
            user[key] = user.get(key, 0) + point["count"]
            continue
        if not is_rtl(path):
            continue
        rtl_records.append(point["text"])
        if kind not in CODE_TYPES:
            raise Failure(f"{point['where']}: unexpected point type '{kind}' in {path}")
        comment = point.get("o", "")
        if comment not in BLOCK_COMMENTS | ARM_COMMENTS:
            raise Failure(f"{point['where']}: unexpected point comment '{comment}' in {path}")
        if "l" not in point or "n" not in point:
            raise Failure(f"{point['where']}: point without line or column")
        if path not in sources:
            sources[path] = Source(path)
            lines[path] = {}
            arms[path] = {}
        source = sources[path]
        line = int(point["l"])
        column = int(point["n"])
        if "S" in point:
            spans = parse_lines(point["S"], point["where"])
        else:
            spans = {line} if kind == "line" else set()

        # Find the exclusion of the point, if any
        rule = next((r for r in rules if r.matches(path, line, spans, source)), None)
        if rule is not None and rule.target == "*":
            errors.append(f"{rule.where}: {path} has coverage points, so it cannot be excluded whole")
            rule = None
        if rule is not None:
            rule.used += 1

        # Lines count where a point that is not excluded holds them
        for number in spans:
            entry = lines[path].setdefault(number, [0, False, None])
            if rule is None:
                entry[0] += point["count"]
                entry[1] = True
            else:
                entry[2] = rule

        # Arms of if, case and ?: are branches whether filed as line or branch
        if comment in ARM_COMMENTS:
            key = (line, column, comment)
            entry = arms[path].setdefault(key, [0, None, source.text(line).strip()])
            entry[0] += point["count"]
            if rule is not None:
                entry[1] = rule

    if options.write_rtl:
        with open(options.write_rtl, "w", encoding="utf-8") as handle:
            handle.write("# SystemC::Coverage-3\n")
            handle.write("".join(rtl_records))
        print(f"coverage: RTL points in {options.write_rtl}")

    # Refuse sources edited after the builds started, as the lines would not match
    if options.manifest:
        if not os.path.isfile(options.manifest):
            raise Failure(f"missing manifest {options.manifest}")
        digests = {}
        with open(options.manifest, encoding="utf-8") as handle:
            for number, text in enumerate(handle, 1):
                match = re.fullmatch(r"([0-9a-f]{40}) [ *](\S+)", text.rstrip("\n"))
                if not match:
                    raise Failure(f"{options.manifest}:{number}: unparsed line")
                digests[match.group(2)] = match.group(1)
        for path in sorted(sources):
            with open(path, "rb") as handle:
                digest = hashlib.sha1(handle.read()).hexdigest()
            if digests.get(path) != digest:
                errors.append(f"{path} changed during the coverage run, so run it again")

    # Files that were compiled but have no points need a whole-file exclusion
    # A single testbench may leave modules of a shared list uninstantiated, so
    # only the whole run checks these
    for path in sorted(compiled - set(sources)):
        rule = next((r for r in rules if r.path == path and r.target == "*"), None)
        if rule is None:
            if options.require:
                errors.append(f"{path}: compiled but has no coverage points")
        else:
            rule.used += 1

    # Every RTL file of the design must be measured
    if options.require:
        for path in sorted(f for f in read_list(options.require) if is_rtl(f)):
            if path not in compiled and path not in sources:
                errors.append(f"{path}: not compiled by any testbench")

    for rule in rules:
        if options.require and rule.used == 0:
            errors.append(f"{rule.where}: exclusion matches nothing")

    # Per-file table
    table = []
    header = f"{'file':<44} {'lines':>13} {'%':>6}  {'branches':>13} {'%':>6}  {'excl':>5}"
    table.append(header)
    table.append("-" * len(header))
    total_lines = [0, 0]
    total_arms = [0, 0]
    low = []
    for path in sorted(sources):
        kept_lines = [e for e in lines[path].values() if e[1]]
        kept_arms = [e for e in arms[path].values() if e[1] is None]
        excluded = (len(lines[path]) - len(kept_lines)) + (len(arms[path]) - len(kept_arms))
        line_hit = sum(1 for e in kept_lines if e[0] > 0)
        arm_hit = sum(1 for e in kept_arms if e[0] > 0)
        total_lines[0] += line_hit
        total_lines[1] += len(kept_lines)
        total_arms[0] += arm_hit
        total_arms[1] += len(kept_arms)
        line_pct = percent(line_hit, len(kept_lines))
        arm_pct = percent(arm_hit, len(kept_arms))
        if line_pct < 90.0 or arm_pct < 90.0:
            low.append(path)
        table.append(f"{path:<44} {line_hit:>6}/{len(kept_lines):<6} {shown(line_pct, kept_lines)}  "
                     f"{arm_hit:>6}/{len(kept_arms):<6} {shown(arm_pct, kept_arms)}  {excluded:>5}")
    for path in sorted(compiled - set(sources)):
        table.append(f"{path:<44} {'no points':>13}")
    line_pct = percent(*total_lines)
    arm_pct = percent(*total_arms)
    table.append("-" * len(header))
    table.append(f"{'total':<44} {total_lines[0]:>6}/{total_lines[1]:<6} {line_pct:>6.1f}  "
                 f"{total_arms[0]:>6}/{total_arms[1]:<6} {arm_pct:>6.1f}")
    print("\n".join(table))
    if options.summary:
        with open(options.summary, "w", encoding="utf-8") as handle:
            handle.write("\n".join(table) + "\n")

    # Missed lines and arms, grouped by file
    report = []
    for path in sorted(sources):
        missed_lines = [n for n, e in lines[path].items() if e[1] and e[0] == 0]
        missed_arms = sorted(k for k, e in arms[path].items() if e[1] is None and e[0] == 0)
        if not missed_lines and not missed_arms:
            continue
        report.append(f"{path}")
        for first, last in line_ranges(missed_lines):
            span = f"{first}" if first == last else f"{first}-{last}"
            report.append(f"  line {span:<10} {sources[path].text(first).strip()[:70]}")
        for number, column, comment in missed_arms:
            text = arms[path][(number, column, comment)][2][:60]
            report.append(f"  arm  {number}:{column:<6} {comment:<9} {text}")
    if options.missed:
        with open(options.missed, "w", encoding="utf-8") as handle:
            handle.write("\n".join(report) + "\n")
        print(f"coverage: missed lines and branches in {options.missed}")
    if low:
        print("coverage: files under 90%: " + " ".join(low))

    # Cover points from testbenches and checkers
    print("coverage: cover points")
    names = {}
    for (path, line, label), hits in sorted(user.items()):
        print(f"  {'hit ' if hits else 'MISS'} {hits:>8}  {label}  ({path}:{line})")
        leaf = label.split(".")[-1]
        names[leaf] = names.get(leaf, 0) + hits
    if not user:
        print("  none in the data")
    if options.plan:
        if os.path.isfile(options.plan):
            required, reported = read_plan(options.plan, options.plan_names)
            missed = []
            for name in sorted(required | reported):
                if name not in names:
                    text = f"cover point {name} of {options.plan} is not in the data"
                elif names[name] == 0:
                    text = f"cover point {name} of {options.plan} is never hit"
                else:
                    continue
                if name in required:
                    missed.append(text)
                else:
                    print(f"coverage: {text} (the plan reports it only)")
            print(f"coverage: {options.plan} requires {len(required)} cover points "
                  f"and reports {len(reported)}")
            if options.plan_gate:
                errors.extend(missed)
            elif missed:
                print(f"coverage: {len(missed)} cover points of {options.plan} "
                      f"not hit here (reported only)")
        else:
            print(f"coverage: no {options.plan}, cover points are reported only")

    # Apply the gate
    print(f"coverage: total line {line_pct:.1f}%, branch {arm_pct:.1f}% "
          f"of the RTL, gate {options.min:g}%")
    if line_pct < options.min:
        errors.append(f"total line coverage {line_pct:.1f}% is below {options.min:g}%")
    if arm_pct < options.min:
        errors.append(f"total branch coverage {arm_pct:.1f}% is below {options.min:g}%")
    for error in dict.fromkeys(errors):
        print(f"coverage: error: {error}")
    return 1 if errors else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Failure as failure:
        print(f"coverage: error: {failure}")
        sys.exit(1)
