#!/usr/bin/env python3
"""Run the unit tests listed in the unit suite and print the pass and fail counts."""

import argparse
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))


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
    known = {row[0]: (row[1] if len(row) > 1 else "") for row in read_table("known_issues.txt", 2)}

    passed, failed, known_failed = 0, 0, []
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
                    detail = (errors[0] if errors else detail)[:200]
            except subprocess.TimeoutExpired:
                status, detail = "TIMEOUT", f"over {args.timeout} s"

        if status == "PASS":
            passed += 1
            note = "  (listed as a known issue, can be removed)" if name in known else ""
            print(f"PASS  {label}{note}", flush=True)
        elif name in known:
            known_failed.append(name)
            print(f"KNOWN {label}: {detail}  [{known[name]}]", flush=True)
        else:
            failed += 1
            print(f"FAIL  {label}: {detail}", flush=True)
            if args.stop_on_fail:
                break

    if known_failed:
        print(f"{len(known_failed)} known issues failed (not counted)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
