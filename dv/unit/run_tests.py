#!/usr/bin/env python3
"""Run the unit tests listed in the unit suite and print the pass and fail counts."""

import argparse
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(1, os.path.join(HERE, ".."))

from known_issues import assertion_failure, judge, pass_note, read_known  # noqa: E402

SUITE = os.path.join(HERE, "..", "tests", "cases", "unit_suite.txt")


def read_table(name, fields=3, required=False):
    rows = []
    path = os.path.join(HERE, name)
    if not os.path.exists(path):
        if required:
            sys.exit(f"missing test list {path}")
        return rows
    with open(path) as f:
        for line in f:
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append(line.split(None, fields - 1))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--units", default="qtab cq prp regs")
    parser.add_argument("--only", default="", help="unit/test names, or unit/all")
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--stop-on-fail", action="store_true")
    args = parser.parse_args()

    units = args.units.split()
    only = set(args.only.split())
    known, errors = read_known(os.path.join(HERE, "known_issues.txt"))

    # An unreadable entry could excuse more seeds than it means to, so it
    # fails the suite and excuses nothing
    for error in errors:
        print(f"FAIL  {error}", flush=True)

    passed, failed, known_failed, known_passed = 0, len(errors), [], 0
    for unit, test, seed in (r[:3] for r in read_table(SUITE, required=True)):
        name = f"{unit}/{test}"
        if unit not in units:
            continue
        if only and name not in only and f"{unit}/all" not in only:
            continue
        binary = os.path.join(args.build, unit, f"Vtn_{unit}")
        label = f"{name} seed {seed}"
        if not os.path.exists(binary):
            status, detail = "FAIL", "not built"
        else:
            try:
                proc = subprocess.run([binary, f"+test={test}", f"+seed={seed}"],
                                      stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                      text=True, timeout=args.timeout)
                status = "PASS" if proc.returncode == 0 else "FAIL"
                lines = proc.stdout.strip().splitlines()
                detail = lines[-1] if lines else ""
                if status == "FAIL":
                    errors = [l for l in lines if l.startswith("ERROR") or "%Error" in l]
                    if errors:
                        detail = assertion_failure(errors[0]) or errors[0]
                    elif not any(l.startswith("FAIL ") for l in lines):
                        detail = f"exit code {proc.returncode}"
            except subprocess.TimeoutExpired:
                status, detail = "TIMEOUT", f"wall-clock timeout of {args.timeout} s"

        if status == "PASS":
            note = pass_note(known, name, int(seed))
            passed += 1
            known_passed += bool(note)
            print(f"PASS  {label}" + (f"  ({note})" if note else ""), flush=True)
            continue

        verdict, note = judge(known, name, int(seed), detail)
        print(f"{verdict:5s} {label}: {detail[:200]}" + (f"  [{note}]" if note else ""), flush=True)
        if verdict == "KNOWN":
            known_failed.append(name)
        else:
            failed += 1
            if args.stop_on_fail:
                break

    if known_failed:
        print(f"{len(known_failed)} known issues failed (not counted)")
    if known_passed:
        print(f"known issues that passed: {known_passed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
