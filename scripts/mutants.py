#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants of a block's table."""

import argparse
import collections
import csv
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import threading
from concurrent.futures import ThreadPoolExecutor
from functools import lru_cache

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "tools"))
from sim_log import BUILD_ERROR, RUN_FAILURE, RUN_FAILURE_SCOPE  # noqa: E402
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "note"]

# Each block: its table, file list and top, its RTL folder, include folders,
# the test that runs against each unit, and files whose own testbench
# differs from their unit's
BLOCKS = {
    "bridge": {
        "table": "dv/mutants.tsv",
        "files": "rtl/pal_bridge.f",
        "top": "pal_bridge",
        "rtl": "rtl",
        "include": ["rtl/include", "rtl/common"],
        "units": {
            "adm": "unit-adm",
            "store": "unit-cell_store",
            "pack": "unit-pack",
            "rpl": "unit-rpl",
            "rxchk": "unit-rxchk",
            "coal": "unit-coal",
            "rxbuf": "unit-rxbuf",
            "lnk": "unit-lnk",
        },
        "file_tests": {
            "rtl/store/pal_cell_queue.v": "unit-cell_queue",
        },
    },
    "flink": {
        "table": "dv/flink/mutants.tsv",
        "files": "rtl/pal_flink.f",
        "top": "pal_flink",
        "rtl": "rtl/flink",
        "include": ["rtl/flink/include", "rtl/common"],
        "units": {
            "enc": "flunit-enc",
            "dec": "flunit-dec",
            "tx": "flunit-tx",
            "rpl": "flunit-rpl",
            "rx": "flunit-rx",
            "lnk": "flunit-lnk",
        },
        "file_tests": {},
    },
    "tm": {
        "table": "dv/tm/mutants.tsv",
        "files": "rtl/pal_tm.f",
        "top": "pal_tm",
        "rtl": "rtl/tm",
        "include": ["rtl/tm/include", "rtl/common"],
        "units": {
            "in": "tmunit-in",
            "adm": "tmunit-adm",
            "buf": "tmunit-buf",
            "qm": "tmunit-qm",
            "sch": "tmunit-sch",
            "out": "tmunit-out",
            "regs": "tmtop-smoke",
        },
        "file_tests": {},
    },
}

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("gt-to-ge", r"(?<![->=])>(?![>=])", ">="),
    ("plus-to-minus", r"\+ \d*'[bd]1\b", None),
    ("minus-to-plus", r"- \d*'[bd]1\b", None),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?=[\w(])", ""),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|_(valid|ready|state|count|cnt|ptr|busy|req|ack|en|full|empty|take|done)\w*\b"
)
SKIP = re.compile(
    r"^\s*(//|`|localparam|parameter|input|output|wire|reg|integer|genvar|module|endmodule|for\b|\.)"
)


def mutate(text):
    """Return (operator, new text) for the first operator that applies."""
    for name, pattern, repl in OPERATORS:
        match = re.search(pattern, text)
        if not match:
            continue
        if repl is None:
            old = match.group(0)
            repl = old.replace("+", "-") if name == "plus-to-minus" else old.replace("-", "+")
        return name, text[: match.start()] + repl + text[match.end():]
    return None, None


RESET_TEST = re.compile(r"^(\s*)(end\s+else\s+)?if\s*\(\s*!rst_n\s*\)")


def candidates(block, units):
    """List every RTL line that an operator can change, split by kind.

    The reset test itself and the lines of a reset branch are left out: a
    fault there either breaks every test at once or only changes a value
    that is written before it is used.
    """
    lines = {"control": [], "data": []}
    for unit in units:
        folder = os.path.join(ROOT, block["rtl"], unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".v"):
                continue
            path = os.path.join(block["rtl"], unit, name)
            reset_indent = None
            with open(os.path.join(ROOT, path)) as handle:
                for number, text in enumerate(handle, 1):
                    text = text.rstrip("\n")
                    indent = len(text) - len(text.lstrip())
                    match = RESET_TEST.match(text)
                    if match:
                        reset_indent = indent if text.rstrip().endswith("begin") else None
                        continue
                    if reset_indent is not None:
                        if indent <= reset_indent and text.strip().startswith("end"):
                            reset_indent = None
                        continue
                    if SKIP.match(text) or not text.strip():
                        continue
                    operator, _ = mutate(text)
                    if operator is None:
                        continue
                    kind = "control" if CONTROL_WORDS.search(text) else "data"
                    lines[kind].append(f"{unit}\t{path}\t{number}")
    return lines


def shuf(items, count, seed):
    """Draw count items with shuf from a fixed random source."""
    source = os.path.join(ROOT, "build", "mutants", f"random-{seed}")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write(random.Random(seed).randbytes(1 << 16))
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split("\n")[:count]


def read_table(table):
    if not os.path.exists(table):
        return []
    with open(table) as handle:
        rows = [row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t")]
    for row in rows:
        row["note"] = row.get("note") or ""
    return rows


def draw(block, units, count, seed, kind_only=None):
    """Add count new rows, half control and half data, to the table."""
    table = os.path.join(ROOT, block["table"])
    rows = read_table(table)
    taken = {(row["file"], row["line"]) for row in rows}
    pool = candidates(block, units or list(block["units"]))
    added = []
    shares = (("control", count // 2), ("data", count - count // 2))
    if kind_only:
        shares = ((kind_only, count),)
    for kind, share in shares:
        free = [item for item in pool[kind] if tuple(item.split("\t")[1:]) not in taken]
        for item in shuf(free, share, seed):
            unit, path, number = item.split("\t")
            with open(os.path.join(ROOT, path)) as handle:
                text = handle.read().split("\n")[int(number) - 1]
            operator, new = mutate(text)
            added.append({
                "id": str(max([int(r["id"]) for r in rows] + [0]) + len(added) + 1),
                "unit": unit,
                "file": path,
                "line": number,
                "kind": kind,
                "operator": operator,
                "old": text.strip(),
                "new": new.strip(),
                "test": block["file_tests"].get(path, block["units"][unit]),
                "note": "",
            })
    with open(table, "w", newline="") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults, each applied to a copy of the tree.\n")
        handle.write(f"# Rows are drawn by scripts/mutants.py draw; later draws only add rows.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows + added)
    print(f"added {len(added)} rows to {block['table']}")


def includers(folder, name):
    """List the Verilog files under folder that include the file name."""
    pattern = re.compile(r'^\s*`include\s+"' + re.escape(name) + '"', re.M)
    found = []
    for base, _, files in os.walk(folder):
        for file in sorted(files):
            if file.endswith(".v"):
                with open(os.path.join(base, file)) as handle:
                    if pattern.search(handle.read()):
                        found.append(os.path.join(base, file))
    return sorted(found)


# Make targets that run one testbench in the simulator
SIM_TEST = re.compile(r"^(unit|top|flunit|fltop|tmunit|tmtop)-\w+$")


def child_env():
    """Return the environment of a child make.

    The options and command-line variables of the make that called the
    runner would reach the child through MAKEFLAGS and change its test or
    proof (SEEDS=1, for example), so they are left out.
    """
    return {name: value for name, value in os.environ.items()
            if name not in ("MAKEFLAGS", "MFLAGS", "MAKEOVERRIDES", "MAKELEVEL")}


@lru_cache(maxsize=None)
def known_issues():
    """List the tests that the Makefile lists as known issues."""
    result = subprocess.run(["make", "-s", "--no-print-directory", "-C", ROOT, "known-fail"],
                            capture_output=True, text=True, env=child_env())
    if result.returncode != 0:
        raise RuntimeError("mutants: the known issues could not be read from the Makefile")
    return frozenset(result.stdout.split())


@lru_cache(maxsize=None)
def list_files(root, listing):
    """List the Verilog files that a file list names, following its -f lines."""
    files = []
    with open(os.path.join(root, listing)) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if not line or line.startswith("+"):
                continue
            if line.startswith("-f "):
                files.extend(list_files(root, line[3:].strip()))
            else:
                files.append(os.path.normpath(line))
    return tuple(files)


def in_block(block, path):
    """Whether a file is RTL of the block: in its file list, or an include file."""
    path = os.path.normpath(path)
    if path.endswith(".vh"):
        return any(path.startswith(folder + "/") for folder in block["include"] + [block["rtl"]])
    return path in list_files(ROOT, block["files"])


def check_row(block, row):
    """Return the verdict of a row that cannot be run, or None."""
    if "".join(row["new"].split()) == "".join(row["old"].split()):
        return "unchanged"
    if not in_block(block, row["file"]):
        return "not in the block"
    if not SIM_TEST.match(row["test"]):
        return "not a test"
    # A known issue fails on the RTL itself, so its failure kills nothing
    if row["test"] in known_issues():
        return "known issue"
    return None


def run_one(block, row):
    """Apply one mutant to a copy of the tree and run its test there."""
    refused = check_row(block, row)
    if refused:
        return row, refused
    work = os.path.join(ROOT, "build", "mutants", block["rtl"].replace("/", "-") + "-m" + row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", ".git"))
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Follow a line that edits above it have moved: take the nearest
        # line with the same text, unless two are equally near
        found = sorted((abs(i - index), i) for i, text in enumerate(lines)
                       if text.strip() == row["old"])
        if not found or (len(found) > 1 and found[0][0] == found[1][0]):
            return row, "line gone"
        index = found[0][1]
    lines[index] = lines[index].replace(row["old"], row["new"])
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    # Check the mutated file still parses, so a build error is never a kill.
    # An include file is parsed through every module of the block that
    # includes it.
    includes = [arg for folder in block["include"] for arg in ("-I", os.path.join(work, folder))]
    sources = [path]
    if path.endswith(".vh"):
        sources = includers(os.path.join(work, block["rtl"]), os.path.basename(path))
        if not sources:
            return row, "does not build"
    for source in sources:
        parse = subprocess.run(
            ["slang", "--ignore-unknown-modules", "-q"] + includes + [source],
            capture_output=True, text=True)
        if parse.returncode != 0:
            return row, "does not build"
    returncode, seen = run_test(work, row["test"])
    if returncode is None:
        return row, "timed out"
    if returncode == 0:
        if not row["note"].startswith("equivalent"):
            return row, "survived"
        return row, prove(block, row, work, path)
    # Only a failure at run time kills: a check, an assertion or the
    # testbench's own cycle watchdog
    if "build error" in seen:
        return row, "does not build"
    if "run failure" in seen:
        return row, "killed"
    return row, "no verdict"


LOG_HEAD = 20000
LOG_TAIL = 200
TEST_TIMEOUT = 900
LINES_AFTER_FAILURE = 100


def run_test(work, test):
    """Run a test in the mutated copy and keep the head and tail of its log.

    Every line is scanned for run-time failures and build errors, so a long
    log costs no memory. The test is stopped a few lines after its first
    failure, which already decides the verdict. A wall-clock time-out gives
    no return code and is reported on its own, never as a kill.
    """
    seen = set()
    tail = collections.deque(maxlen=LOG_TAIL)
    skipped = 0
    failing = False
    after_failure = None
    process = subprocess.Popen(["make", "-C", work, test], stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, errors="replace",
                               start_new_session=True, env=child_env())
    timer = threading.Timer(TEST_TIMEOUT, os.killpg, (process.pid, signal.SIGKILL))
    timer.start()
    with open(os.path.join(work, "mutant.log"), "w") as log:
        for count, line in enumerate(process.stdout):
            if failing and RUN_FAILURE_SCOPE.match(line) and after_failure is None:
                seen.add("run failure")
                after_failure = 0
            failing = bool(RUN_FAILURE.match(line))
            if not failing and BUILD_ERROR.match(line):
                seen.add("build error")
            if count < LOG_HEAD:
                log.write(line)
            else:
                if len(tail) == tail.maxlen:
                    skipped += 1
                tail.append(line)
            if after_failure is not None:
                after_failure += 1
                if after_failure == LINES_AFTER_FAILURE:
                    try:
                        os.killpg(process.pid, signal.SIGKILL)
                    except ProcessLookupError:
                        pass
                    note = "... test stopped after its first failure ...\n"
                    if count < LOG_HEAD:
                        log.write(note)
                    else:
                        tail.append(note)
        if skipped:
            log.write(f"... {skipped} lines left out ...\n")
        log.writelines(tail)
    returncode = process.wait()
    timed_out = not timer.is_alive()
    timer.cancel()
    return (None if timed_out else returncode), seen


PROOF_TOP = re.compile(r"^equivalent at (\w+):")


def prove(block, row, work, path):
    """Prove a surviving mutant equal to the RTL at its proof's top.

    The top is the module named by a note 'equivalent at <module>: ...',
    or else the module of the mutated file.
    """
    named = PROOF_TOP.match(row["note"])
    if named:
        top = named.group(1)
    else:
        with open(path) as handle:
            found = re.search(r"^\s*module\s+(\w+)", handle.read(), re.M)
        if not found:
            return "proof failed"
        top = found.group(1)
    out = os.path.join(work, "proof")
    proof_log = os.path.join(work, "proof.log")
    # A proof reads the top with its default parameters, so it says nothing
    # of an instance that sets them, nor of a module that the block never uses
    if top != block["top"]:
        sources = [os.path.join(ROOT, name) for name in list_files(ROOT, block["files"])]
        plain, with_parameters = instances(top, sources)
        refusal = None
        if with_parameters:
            refusal = f"{top} is instantiated with its parameters set; name a wider top"
        elif not plain:
            refusal = f"{top} is not instantiated in {block['files']}"
        if refusal:
            with open(proof_log, "w") as handle:
                handle.write(f"mutant proof: {refusal}\n")
            return "proof failed"
    result = subprocess.run(
        ["make", "-C", ROOT, "--no-print-directory", "mutant-proof", f"MUTANT_TOP={top}",
         f"MUTANT_LIST={block['files']}", f"MUTANT_COPY={work}", f"MUTANT_OUT={out}",
         f"MUTANT_BLOCK={block['name']}"],
        capture_output=True, text=True, env=child_env())
    log = result.stdout + result.stderr
    with open(proof_log, "w") as handle:
        handle.write(log)
    proved = result.returncode == 0 and f"mutant proof: {top} equivalent" in log
    return "proved" if proved else "proof failed"


def instances(module, sources):
    """Count the instances of module in the sources: those that keep its
    default parameters, and those that set them (a defparam counts here)."""
    plain = re.compile(r"^\s*" + re.escape(module) + r"\s+\w+\s*(\[[^\]]*\]\s*)?\(", re.M)
    with_parameters = re.compile(r"^\s*" + re.escape(module) + r"\s*#", re.M)
    counts = [0, 0]
    for source in sources:
        with open(source) as handle:
            text = re.sub(r"//.*", "", handle.read())
        counts[0] += len(plain.findall(text))
        counts[1] += len(with_parameters.findall(text)) + len(re.findall(r"\bdefparam\b", text))
    return counts


def verdict_line(row, verdict):
    """Return the report line of one mutant and its class in the count."""
    note = row.get("note") or ""
    waived = verdict == "survived" and note.startswith("waived")
    shown = "waived" if waived else verdict
    reason = ""
    if verdict == "proved" or waived:
        reason = f" ({note.split(':', 1)[-1].strip()})"
    line = (f"mutant {row['id']:>3} {row['unit']:<6} {row['file']}:{row['line']} "
            f"{row['operator']:<16} {shown}{reason}")
    return line, shown


def summarize(block, rows, verdicts):
    """Print one line a row and the counts; pass only if every row is
    killed, proved or waived, and the whole table waives at most MAX_WAIVED."""
    name = block["name"]
    counts = {}
    for row, verdict in zip(rows, verdicts):
        line, shown = verdict_line(row, verdict)
        print(line, flush=True)
        counts[shown] = counts.get(shown, 0) + 1
    killed = counts.pop("killed", 0)
    proved = counts.pop("proved", 0)
    waived = counts.pop("waived", 0)
    failed = sum(counts.values())
    others = "".join(f", {n} {verdict}" for verdict, n in sorted(counts.items()))
    print(f"mutants: {name}, {len(rows)} rows, {killed} killed, {proved} proved equivalent, "
          f"{waived} waived{others}")
    # Count the waivers of the whole table, so that a run of some units or
    # rows cannot pass a table that waives too many
    table_waived = sum(row["note"].startswith("waived") for row in table_rows(block))
    over = table_waived > MAX_WAIVED
    if over:
        print(f"mutants: {name}, the table waives {table_waived} rows, more than the "
              f"{MAX_WAIVED} allowed, so no waiver counts")
        failed += waived
    print(f"{len(rows) - failed} passed, {failed} failed")
    return 1 if failed or over else 0


MAX_WAIVED = 2

# Every verdict that run_one gives
VERDICTS = {"killed", "proved", "survived", "proof failed", "timed out", "does not build",
            "no verdict", "line gone", "unchanged", "not in the block", "not a test",
            "known issue"}


def table_rows(block, units=None, ids=None):
    return [row for row in read_table(os.path.join(ROOT, block["table"]))
            if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]


def run(block, units, jobs, ids=()):
    rows = table_rows(block, units, ids)
    if not rows:
        print("no mutant rows to run")
        return 1
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        verdicts = [verdict for _, verdict in pool.map(lambda row: run_one(block, row), rows)]
    return summarize(block, rows, verdicts)


def run_single(block, ident, result):
    """Run one row and write its verdict to the result file."""
    rows = [row for row in table_rows(block) if row["id"] == ident]
    if len(rows) != 1:
        print(f"mutant {ident}: not exactly one row in {block['table']}")
        return 1
    if os.path.exists(result):
        os.remove(result)
    row, verdict = run_one(block, rows[0])
    with open(result, "w") as handle:
        handle.write(verdict + "\n")
    print(verdict_line(row, verdict)[0], flush=True)
    return 0


def report(block, results, units=None):
    """Summarize the result files of every row; a missing one fails."""
    rows = table_rows(block, units)
    if not rows:
        print("no mutant rows to report")
        return 1
    verdicts = []
    for row in rows:
        path = os.path.join(results, f"{block['name']}-{row['id']}.result")
        try:
            with open(path) as handle:
                verdict = handle.read().strip() or "no verdict"
        except OSError:
            verdict = "no verdict"
        unproven = verdict == "proved" and not row["note"].startswith("equivalent")
        if verdict not in VERDICTS or unproven:
            print(f"mutant {row['id']}: {path} says '{verdict}', "
                  f"which the runner does not give this row")
            verdict = "unknown verdict"
        verdicts.append(verdict)
    return summarize(block, rows, verdicts)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", choices=sorted(BLOCKS), default="bridge")
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--units", nargs="*", default=[])
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--kind", choices=["control", "data"])
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", nargs="*", default=[])
    run_parser.add_argument("--ids", nargs="*", default=[])
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    one_parser = sub.add_parser("one")
    one_parser.add_argument("id")
    one_parser.add_argument("--result", required=True)
    report_parser = sub.add_parser("report")
    report_parser.add_argument("--results", required=True)
    report_parser.add_argument("--units", nargs="*", default=[])
    args = parser.parse_args()
    block = dict(BLOCKS[args.block], name=args.block)
    if args.command == "draw":
        draw(block, args.units, args.count, args.seed, args.kind)
        return 0
    if args.command == "one":
        return run_single(block, args.id, args.result)
    if args.command == "report":
        return report(block, args.results, args.units)
    return run(block, args.units, args.jobs, args.ids)


if __name__ == "__main__":
    sys.exit(main())
