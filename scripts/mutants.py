#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw one-line RTL mutants and run them
# =============================================================================

import argparse
import csv
import os
import random
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run_tests import printed_something, read_tests, run_command  # noqa: E402

TABLE = "dv/mutants/mutants.tsv"
TESTS = "dv/tests/tests.list"
PROOFS = Path("dv/mutants")
WORK = Path("build/mutants")
PROOF_TIMEOUT = 1800
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "kind", "status", "context"]
COPIED = ["rtl", "dv", "scripts", "sw"]
BUILD_FAILED = 3

# =============================================================================
# Operators
# =============================================================================

# Every entry is (pattern, replacement, kind). The kind follows the operator:
# decisions are control, arithmetic and bit operations are datapath.
OPERATORS = [
    (r"(?<![=!<>])==(?!=)", "!=", "control"),
    (r"!=(?!=)", "==", "control"),
    (r"&&", "||", "control"),
    (r"\|\|", "&&", "control"),
    (r"(?<![<])<(?![<=])", "<=", "control"),
    (r"(?<![-=>|])>(?![>=])", ">=", "control"),
    (r"(?<![>])>=", ">", "control"),
    (r"\b1'b1\b", "1'b0", "control"),
    (r"\b1'b0\b", "1'b1", "control"),
    (r"!(\w+)", r"\1", "control"),
    (r"(?<![+])\+(?![+:=])", "-", "datapath"),
    (r"(?<![-])-(?![-:>=])", "+", "datapath"),
    (r"(?<![|])\|(?![|=-])", "&", "datapath"),
    (r"(?<![&])&(?![&=])", "|", "datapath"),
    (r"~(\w+)", r"\1", "datapath"),
    (r"(?<![\w'$])\d+(?![\w'.])", "constant", "datapath"),
]

TERNARY = re.compile(r"\?\s*([^?:;()\[\]]+?)\s*:\s*([^?:;()\[\]]+?)(?=\s*[;)]|\s*$)")

SKIP_START = re.compile(
    r"^(input|output|inout|logic|wire|reg|bit|byte|int|integer|genvar|parameter|"
    r"localparam|typedef|automatic|module|package|import|function|task|interface|"
    r"modport|struct|enum|union|for|bind|default|`)\b"
)
GENERATE_BLOCK = re.compile(r"\bbegin\s*:\s*\w+\s*$")
ELABORATION_TASK = re.compile(r"^\s*\$(error|fatal|warning|info)\b")
SKIP_END = re.compile(r"^end\w*\b(?!\s+else\b)")
SKIP_ANYWHERE = re.compile(
    r"\b(assert|assume|cover|property|sequence|disable iff)\b|\$(error|fatal|warning|info|display)|\""
    r"|\bbegin\s*:"
)


def outside_brackets(line):
    """Flags per character: True where the character is not inside [...]."""
    depth, flags = 0, []
    for char in line:
        if char == "[":
            depth += 1
        flags.append(depth == 0)
        if char == "]":
            depth = max(0, depth - 1)
    return flags


def assignment_position(line):
    """Index of the first '<=' at parenthesis depth 0, taken as the assignment."""
    depth = 0
    for index, char in enumerate(line):
        depth += {"(": 1, ")": -1}.get(char, 0)
        if depth == 0 and line.startswith("<=", index):
            return index
    return -1


def mutations(line):
    """All (start, end, replacement, kind) faults of one code line."""
    free = outside_brackets(line)
    assignment = assignment_position(line)
    found = []
    for pattern, replacement, kind in OPERATORS:
        for match in re.finditer(pattern, line):
            if not free[match.start()]:
                continue
            if replacement == "constant":
                text = str(int(match.group()) + 1)
            else:
                text = match.expand(replacement)
            found.append((match.start(), match.end(), text, kind))
    for match in re.finditer(r"<=", line):
        if match.start() != assignment and free[match.start()]:
            found.append((match.start(), match.end(), "<", "control"))
    for match in TERNARY.finditer(line):
        swapped = f"? {match.group(2)} : {match.group(1)}"
        found.append((match.start(), match.end(), swapped, "control"))
    return found


def masked_lines(path):
    """Yield (number, raw, code), where code blanks out comments in raw."""
    in_comment = False
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        code = []
        index = 0
        while index < len(raw):
            if in_comment:
                if raw.startswith("*/", index):
                    in_comment = False
                    code.append("  ")
                    index += 2
                    continue
                code.append(" ")
            elif raw.startswith("/*", index):
                in_comment = True
                code.append("  ")
                index += 2
                continue
            elif raw.startswith("//", index):
                code.append(" " * (len(raw) - index))
                break
            else:
                code.append(raw[index])
            index += 1
        yield number, raw, "".join(code)


def elaboration_checks(lines):
    """Numbers of the lines that form the condition of an elaboration check."""
    checked = set()
    for index, (_, _, code) in enumerate(lines[:-1]):
        if not GENERATE_BLOCK.search(code) or not ELABORATION_TASK.search(lines[index + 1][2]):
            continue
        for back in range(index, max(-1, index - 10), -1):
            checked.add(lines[back][0])
            if re.match(r"\s*(end\s+)?(else\s+)?if\b", lines[back][2]):
                break
    return checked


def candidate_lines(path, kind=None):
    """Yield (number, raw, code) of the lines that may be mutated."""
    lines = list(masked_lines(path))
    # A fault in the condition of a parameter check only trips the check and
    # stops elaboration, so such lines would only add rows that never build.
    checked = elaboration_checks(lines)
    for number, raw, code in lines:
        if number in checked:
            continue
        stripped = code.strip()
        if not stripped or SKIP_ANYWHERE.search(stripped):
            continue
        if SKIP_START.match(stripped) or SKIP_END.match(stripped):
            continue
        if [fault for fault in mutations(code) if kind in (None, fault[3])]:
            yield number, raw, code


def unique_span(line, start, end):
    """Widen [start, end) by whole words until its first occurrence is here."""
    while True:
        left = start + len(line[start:end]) - len(line[start:end].lstrip())
        right = end - (len(line[start:end]) - len(line[start:end].rstrip()))
        if line.find(line[left:right]) == left:
            return left, right
        while start > 0 and line[start - 1] == " ":
            start -= 1
        while start > 0 and line[start - 1] != " ":
            start -= 1
        while end < len(line) and line[end] == " ":
            end += 1
        while end < len(line) and line[end] != " ":
            end += 1


def code_text(code):
    """A masked code line with its white space collapsed, as kept in the table."""
    return " ".join(code.split())


def loose_pattern(text):
    """Regular expression for text that allows any white space between words."""
    return r"\s+".join(re.escape(part) for part in text.split())


# =============================================================================
# Table
# =============================================================================


def read_table(path):
    with open(path, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
        reader = csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE)
        if reader.fieldnames != COLUMNS:
            raise ValueError(f"{path}: header must be {' '.join(COLUMNS)}")
        rows = list(reader)
    for row in rows:
        if None in row or None in row.values():
            raise ValueError(f"{path}: row {row['id']} does not have {len(COLUMNS)} fields")
    return rows


def append_rows(path, rows):
    new_file = not Path(path).exists()
    Path(path).parent.mkdir(parents=True, exist_ok=True)
    with open(path, "a", newline="") as handle:
        writer = csv.DictWriter(
            handle, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE, lineterminator="\n"
        )
        if new_file:
            writer.writeheader()
        writer.writerows(rows)


# =============================================================================
# Draw
# =============================================================================


def draw(args):
    rows = read_table(args.table) if Path(args.table).exists() else []
    taken = {(row["file"], row["line"]) for row in rows}

    # A row's line may have moved since its draw, so it is taken where it is now.
    for row in rows:
        if row["context"] and row["line"].isdigit() and copied_path(row["file"]):
            number, _ = locate(row)
            if number is not None:
                taken.add((row["file"], str(number)))
    candidates = {}
    units = {}
    for entry in args.files:
        unit, _, path = entry.rpartition(":")
        unit = unit or args.unit
        if not unit:
            print(f"ERROR {entry} names no unit, give --unit or unit:path")
            return 1
        relative = os.path.relpath(path)
        if relative.startswith("..") or relative.split(os.sep)[0] not in COPIED:
            print(f"ERROR {path} is not under {', '.join(COPIED)}")
            return 1
        units[relative] = unit
        for number, raw, code in candidate_lines(relative, args.kind):
            if (relative, str(number)) not in taken:
                candidates[f"{relative}:{number}"] = (raw, code)

    # shuf fed with the repeated seed gives the same draw on every machine.
    drawn = subprocess.run(
        ["bash", "-c", 'shuf -n "$1" --random-source=<(yes "$2")', "shuf", str(args.count),
         str(args.seed)],
        input="".join(f"{entry}\n" for entry in candidates),
        capture_output=True,
        text=True,
        check=True,
    ).stdout.split()

    # Rows are numbered per unit in the order of the draw.
    counters = {}
    for row in rows:
        unit, _, number = row["id"].rpartition("_")
        if number.isdigit():
            counters[unit] = max(counters.get(unit, 0), int(number))
    added = []
    for entry in drawn:
        path, number = entry.rsplit(":", 1)
        raw, code = candidates[entry]
        chooser = random.Random(f"{args.seed}:{entry}")
        faults = [fault for fault in mutations(code) if args.kind in (None, fault[3])]
        start, end, replacement, kind = chooser.choice(faults)
        span_start, span_end = unique_span(raw, start, end)
        old = raw[span_start:span_end]
        new = raw[span_start:start] + replacement + raw[end:span_end]
        unit = units[path]
        counters[unit] = counters.get(unit, 0) + 1
        added.append({"id": f"{unit}_{counters[unit]:02d}", "unit": unit, "file": path,
                      "line": number, "old": old, "new": new, "test": "", "kind": kind,
                      "status": "active", "context": code_text(code)})

    append_rows(args.table, added)
    for row in added:
        print(f"{row['id']}\t{row['file']}:{row['line']}\t{row['old']}  ->  {row['new']}")
    print(f"{len(added)} rows added to {args.table} from {len(candidates)} candidate lines")
    return 0


# =============================================================================
# Run
# =============================================================================


def copied_path(path):
    parts = Path(path).parts
    return bool(parts) and not Path(path).is_absolute() and ".." not in parts \
        and parts[0] in COPIED


def make_copy(destination):
    shutil.rmtree(destination, ignore_errors=True)
    for folder in COPIED:
        shutil.copytree(folder, destination / folder,
                        ignore=shutil.ignore_patterns("__pycache__", "build"))


def run_test(copy, test, log_path):
    """Return 'pass', 'fail', 'timeout' or 'nobuild' for one test in a copy."""
    tests = read_tests(copy / TESTS)
    command, timeout = tests[test]
    status, _ = run_command(command, timeout, log_path, cwd=copy)
    if status == BUILD_FAILED:
        return "nobuild"
    if status is None:
        return "timeout"
    return "pass" if status == 0 and printed_something(log_path) else "fail"


def run_baseline(test, work):
    copy = work / f"baseline_{test}"
    make_copy(copy)
    result = run_test(copy, test, work / f"baseline_{test}.log")
    shutil.rmtree(copy, ignore_errors=True)
    return result


def run_row(row, work):
    started = time.monotonic()
    verdict, note = mutate_and_test(row, work)
    return verdict, note, time.monotonic() - started


def locate(row, root=Path(".")):
    """Return (line number, None) of the row's line, or (None, reason)."""
    path = root / row["file"]
    if not path.is_file():
        return None, f"{row['file']} is gone"
    lines = list(masked_lines(path))
    wanted = row["context"]
    matches = [number for number, _, code in lines if code_text(code) == wanted]
    recorded = int(row["line"])

    # A line that moved is followed only where its text is unique in the file.
    if recorded in matches:
        number = recorded
    elif len(matches) == 1:
        number = matches[0]
    elif matches:
        where = ", ".join(str(number) for number in matches)
        return None, f"line {recorded} moved and its text is on lines {where}"
    else:
        return None, f"no line of {row['file']} reads '{wanted}'"

    if not re.search(loose_pattern(row["old"]), lines[number - 1][1]):
        return None, f"line {number} does not hold '{row['old']}'"
    return number, None


def plant(row, copy, number):
    """Apply the row's fault to its line in the copy."""
    target = copy / row["file"]
    lines = target.read_text().split("\n")
    lines[number - 1] = re.sub(loose_pattern(row["old"]), lambda _: row["new"],
                               lines[number - 1], count=1)
    target.write_text("\n".join(lines))


def mutate_and_test(row, work):
    """Return (verdict, note) of one row, run in its own copy of the tree."""
    copy = work / row["id"]
    make_copy(copy)
    number, reason = locate(row, copy)
    if number is None:
        shutil.rmtree(copy, ignore_errors=True)
        return "GONE", reason
    note = f"now line {number}" if number != int(row["line"]) else ""
    plant(row, copy, number)

    # A wall-clock time-out says nothing about the fault, so it is no kill. The
    # bench's own cycle watchdog ends with a failure and does count.
    result = run_test(copy, row["test"], work / f"{row['id']}.log")
    if result == "fail":
        shutil.rmtree(copy, ignore_errors=True)
        return "KILLED", note
    return {"pass": "SURVIVED", "timeout": "TIMEOUT"}.get(result, "NOBUILD"), note


def proof_script(row):
    return PROOFS / f"{row['id']}.eqy"


def prove_row(row, work):
    """Return (verdict, note, seconds) of a waived row with an eqy script.

    The copy holds the unmodified file under gold/ and the faulty one in its
    place, and the script compares the two. Only a pass of eqy proves the row.
    A counterexample, a crash, a time-out or a missing eqy leaves it UNPROVED.
    """
    started = time.monotonic()
    if shutil.which("eqy") is None:
        return "UNPROVED", "eqy is not on PATH", time.monotonic() - started
    copy = work / row["id"]
    make_copy(copy)
    number, reason = locate(row, copy)
    if number is None:
        shutil.rmtree(copy, ignore_errors=True)
        return "GONE", reason, time.monotonic() - started
    gold = copy / "gold" / row["file"]
    gold.parent.mkdir(parents=True, exist_ok=True)
    shutil.copy2(copy / row["file"], gold)
    plant(row, copy, number)
    log_path = work / f"{row['id']}.log"
    status, _ = run_command(f"eqy -f {proof_script(row)} -d eqy", PROOF_TIMEOUT, log_path,
                            cwd=copy)
    if status == 0 and (copy / "eqy" / "PASS").is_file():
        shutil.rmtree(copy, ignore_errors=True)
        return "PROVED", "", time.monotonic() - started
    note = "time-out" if status is None else f"see {log_path}"
    return "UNPROVED", note, time.monotonic() - started


def where(args):
    """List where every active row's line stands now, without running it."""
    rows = read_table(args.table)
    lost = 0
    for row in rows:
        if row["status"].strip() != "active":
            continue
        number, reason = locate(row)
        if number is None:
            print(f"GONE {row['id']} ({reason})")
            lost += 1
        elif number != int(row["line"]):
            print(f"MOVED {row['id']} ({row['file']} line {row['line']} now {number})")
        else:
            print(f"AT {row['id']} ({row['file']} line {number})")
    return 1 if lost else 0


def newest_source():
    """Latest change time of any file that a copy holds."""
    newest = 0.0
    for folder in COPIED:
        for path in Path(folder).rglob("*"):
            if path.is_file() and not {"build", "__pycache__"} & set(path.parts):
                newest = max(newest, path.stat().st_mtime)
    return newest


def runner_log(path, command):
    """Start time, length and result of a test runner log of this command."""
    try:
        lines = Path(path).read_text(errors="replace").splitlines()
        changed = Path(path).stat().st_mtime
    except OSError:
        return None
    closing = re.fullmatch(r"# exit (\S+) after ([0-9.]+) s", lines[-1]) if lines else None
    if not closing or lines[0] != f"$ {command}":
        return None
    seconds = float(closing.group(2))
    return {"started": changed - seconds, "seconds": seconds,
            "passed": closing.group(1) == "0" and printed_something(path)}


def run(args):
    try:
        rows = read_table(args.table)
        tests = read_tests(TESTS)
    except (OSError, ValueError) as error:
        print(f"ERROR {error}")
        print("0 passed, 1 failed")
        return 1

    args.work.mkdir(parents=True, exist_ok=True)
    passed = failed = 0
    active = []
    proved = []
    for row in rows:
        if args.ids and row["id"] not in args.ids:
            continue
        status = (row["status"] or "").strip()
        if status.startswith("waived:") and proof_script(row).is_file():
            proved.append(row)
        elif status.startswith("waived:"):
            print(f"WAIVED {row['id']} ({status[len('waived:'):].strip()})")
        elif status.startswith("left:"):
            print(f"LEFT {row['id']} ({status[len('left:'):].strip()})")
        elif status != "active" or not row["line"].isdigit() or not copied_path(row["file"]) \
                or not row["context"] or not row["old"].strip():
            print(f"BADROW {row['id']}")
            failed += 1
        elif row["test"] not in tests:
            print(f"NOTEST {row['id']} (test '{row['test']}' is not listed)")
            failed += 1
        elif locate(row)[0] is None:
            print(f"GONE {row['id']} ({locate(row)[1]})")
            failed += 1
        else:
            active.append(row)

    # A mutant only counts as killed by a test that passes without it. A pass of
    # the test runner on the same sources stands in for the unmutated run.
    baseline = {}
    newest = newest_source()
    for test in sorted({row["test"] for row in active}):
        record = runner_log(args.logs / f"{test}.log", tests[test][0])
        if args.no_baseline:
            baseline[test] = "pass"
        elif record and record["started"] > newest and record["passed"]:
            print(f"BASELINE {test} (passed in {args.logs}/{test}.log)")
            baseline[test] = "pass"

    # Longest first, from the runner's last time of each test, so that the
    # last job to start is a short one.
    def expected(test):
        record = runner_log(args.logs / f"{test}.log", tests[test][0])
        return record["seconds"] if record else tests[test][1]

    needed = sorted({row["test"] for row in active} - set(baseline))
    work = [(expected(test), 1, test, None) for test in needed]
    work += [(expected(row["test"]), 0, row["test"], row) for row in active]
    work.sort(key=lambda item: (-item[0], -item[1]))

    held = {test: [] for test in tests}
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        # An equivalence proof stands in for the test of a waived row.
        proofs = {pool.submit(prove_row, row, args.work): row for row in proved}

        jobs = {}
        for _, _, test, row in work:
            if row is None:
                jobs[pool.submit(run_baseline, test, args.work)] = (test, None)
            else:
                jobs[pool.submit(run_row, row, args.work)] = (test, row)

        for job in as_completed(jobs):
            test, row = jobs[job]
            if row is None:
                baseline[test] = job.result()
                if baseline[test] != "pass":
                    print(f"BASELINE-FAIL {test} (see {args.work}/baseline_{test}.log)")
                finished, held[test] = held[test], []
            elif test in baseline:
                finished = [(row, job.result())]
            else:
                held[test].append((row, job.result()))
                finished = []

            for done_row, (verdict, note, seconds) in finished:
                if baseline[test] != "pass":
                    verdict, note = "UNTESTED", f"{test} fails unmutated"
                details = [done_row["unit"], done_row["kind"], test, f"{seconds:.0f} s"]
                print(f"{verdict} {done_row['id']} "
                      f"({', '.join(details + ([note] if note else []))})", flush=True)
                if verdict == "KILLED":
                    passed += 1
                else:
                    failed += 1

        # A proof that does not pass, or does not run, fails its row.
        for job in as_completed(proofs):
            row = proofs[job]
            verdict, note, seconds = job.result()
            details = [row["unit"], row["kind"], "eqy", f"{seconds:.0f} s"]
            print(f"{verdict} {row['id']} ({', '.join(details + ([note] if note else []))})",
                  flush=True)
            if verdict == "PROVED":
                passed += 1
            else:
                failed += 1

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser(description="Draw and run one-line RTL mutants.")
    parser.add_argument("--table", default=TABLE)
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="append drawn rows to the table")
    draw_parser.add_argument("--unit", help="unit of the files given without one")
    draw_parser.add_argument("--files", nargs="+", required=True,
                             help="files to draw from, each as path or unit:path")
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", required=True)
    draw_parser.add_argument("--kind", choices=["control", "datapath"],
                             help="draw only lines and faults of this kind")

    run_parser = commands.add_parser("run", help="run every active row")
    run_parser.add_argument("ids", nargs="*", help="rows to run (default: all)")
    run_parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    run_parser.add_argument("--work", type=Path, default=WORK,
                            help="folder for the copies and logs")
    run_parser.add_argument("--no-baseline", action="store_true",
                            help="skip the unmutated run of each test")
    run_parser.add_argument("--logs", type=Path, default=Path("build/logs"),
                            help="test runner logs that can stand in for the unmutated runs")

    commands.add_parser("locate", help="show where every active row's line is now")

    args = parser.parse_args()
    return {"draw": draw, "run": run, "locate": where}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
