#!/usr/bin/env python3
# =============================================================================
# run_tests.py : parallel test runner with known-issue accounting
# =============================================================================

import argparse
import os
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

DEFAULT_TIMEOUT = 600


# =============================================================================
# Lists
# =============================================================================


def read_tests(path):
    """Return {name: (command, timeout)} in file order."""
    tests = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) not in (2, 3) or not fields[0] or not fields[1].strip():
            raise ValueError(f"{path}:{number}: expected name<TAB>command[<TAB>seconds]")
        name = fields[0].strip()
        if name in tests:
            raise ValueError(f"{path}:{number}: test {name} listed twice")
        timeout = int(fields[2]) if len(fields) == 3 else DEFAULT_TIMEOUT
        tests[name] = (fields[1].strip(), timeout)
    return tests


def read_known(path):
    """Return {name: reason}; a missing file means no known issues."""
    known = {}
    if not Path(path).exists():
        return known
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        name, _, reason = line.partition("\t")
        if not reason.strip():
            raise ValueError(f"{path}:{number}: expected name<TAB>reason")
        known[name.strip()] = reason.strip()
    return known


# =============================================================================
# Running one command
# =============================================================================


def run_command(command, timeout, log_path, cwd="."):
    """Run a shell command with its output in log_path; return (status, seconds).

    The status is the exit code, or None after a timeout. The command runs in
    its own process group so that a timeout also ends the simulators it started.
    """
    Path(log_path).parent.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(f"$ {command}\n")
        log.flush()
        process = subprocess.Popen(
            command,
            shell=True,
            cwd=cwd,
            stdin=subprocess.DEVNULL,
            stdout=log,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = None
        seconds = time.monotonic() - start
        log.write(f"\n# exit {status} after {seconds:.1f} s\n")
    return status, seconds


def printed_something(log_path):
    """True when the command wrote anything besides the runner's own lines."""
    lines = Path(log_path).read_text(errors="replace").splitlines()
    return any(line.strip() for line in lines[1:-1])


# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser(description="Run the listed tests.")
    parser.add_argument("names", nargs="*", help="tests to run (default: all)")
    parser.add_argument("--tests", default="dv/tests/tests.list")
    parser.add_argument("--known", default="dv/tests/known_issues.list")
    parser.add_argument("--logs", default="build/logs")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()

    try:
        tests = read_tests(args.tests)
        known = read_known(args.known)
    except (OSError, ValueError) as error:
        print(f"ERROR {error}")
        print("0 passed, 1 failed")
        return 1

    unknown = [name for name in args.names if name not in tests]
    if unknown:
        print(f"ERROR not in {args.tests}: {' '.join(unknown)}")
        print("0 passed, 1 failed")
        return 1

    selected = args.names or list(tests)
    passed = failed = known_failed = 0

    # A known issue must name a listed test, so the list cannot go stale.
    if not args.names:
        for name in known:
            if name not in tests:
                print(f"STALE-KNOWN {name} (not in {args.tests})")
                failed += 1

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        jobs = {}
        for name in selected:
            command, timeout = tests[name]
            log_path = Path(args.logs) / f"{name}.log"
            jobs[pool.submit(run_command, command, timeout, log_path)] = (name, log_path)

        for job in as_completed(jobs):
            name, log_path = jobs[job]
            status, seconds = job.result()
            ok = status == 0 and printed_something(log_path)
            note = " timeout" if status is None else ""
            if name in known:
                if ok:
                    verdict = "UNEXPECTED-PASS"
                    failed += 1
                else:
                    verdict = "KNOWN-FAIL"
                    known_failed += 1
            elif ok:
                verdict = "PASS"
                passed += 1
            else:
                verdict = "FAIL"
                failed += 1
            print(f"{verdict} {name} ({seconds:.1f}s){note}", flush=True)

    if known_failed:
        plural = "" if known_failed == 1 else "s"
        print(f"{known_failed} known failure{plural}, not counted")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
