#!/usr/bin/env python3
"""Merge the counters of the suites' coverage run, report and check the targets."""

import argparse
import glob
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
RTL = os.path.join(ROOT, "rtl")
TARGET = 90.0

RESULT = re.compile(r"^(\d+) passed, (\d+) failed", re.M)


def suite_problems(path):
    """A suite passes only when its last result line counts no failure."""
    if not os.path.exists(path):
        return [f"{path} is missing, so the suite did not run"]
    text = open(path, errors="replace").read()
    found = RESULT.findall(text)
    if not found:
        return [f"{path} has no result line"]
    passed, failed = found[-1]
    print(f"{os.path.basename(path)}: {passed} passed, {failed} failed")
    if int(failed):
        return [f"{os.path.basename(path)}: some tests failed in the coverage build"]
    return []


def parse_point(key):
    fields = {}
    for part in key.split("\x01")[1:]:
        name, _, value = part.partition("\x02")
        fields[name] = value
    return fields


def read_exclusions(path):
    rules = []
    for n, line in enumerate(open(path), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        parts = line.split(None, 1)
        if len(parts) < 2:
            sys.exit(f"{path}:{n}: an exclusion needs a reason")
        m = re.match(r"([^:]+)(?::(\d+)(?:-(\d+))?)?$", parts[0])
        if not m:
            sys.exit(f"{path}:{n}: bad location {parts[0]}")
        first = int(m.group(2)) if m.group(2) else 0
        last = int(m.group(3)) if m.group(3) else (first if m.group(2) else 1 << 30)
        rules.append((m.group(1), first, last))
    return rules


def excluded(rules, rel, line):
    return any(rel == f and first <= line <= last for f, first, last in rules)


def known_issues(path):
    text = open(path).read() if os.path.exists(path) else ""
    m = re.search(r"^Known issues\n-+\n(.*?)(?=^\S[^\n]*\n[-=~^]+\n|\Z)", text, re.S | re.M)
    return m.group(1) if m else ""


def listed_with_reason(name, issues):
    """A missed cover point passes only on a known-issues line that names it and gives a reason."""
    for line in issues.splitlines():
        if name in line:
            reason = line.split(name, 1)[1].strip(" `:-.")
            if len(reason.split()) >= 3:
                return True
    return False


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", required=True, help="coverage folder, with the counters under dat/")
    ap.add_argument("--results", nargs="+", required=True, help="results files of the suites")
    args = ap.parse_args()
    build = os.path.abspath(args.build)
    dat = os.path.join(build, "dat")
    problems = []

    for path in args.results:
        problems += suite_problems(path)

    # Merge
    for suite in ("unit", "top"):
        if not glob.glob(os.path.join(dat, suite, "*.dat")):
            problems.append(f"the {suite} suite wrote no coverage counters")
    runs = glob.glob(os.path.join(dat, "*", "*.dat"))
    merged = os.path.join(build, "merged.dat")
    if not runs:
        for p in problems:
            print("coverage: " + p)
        print("coverage: no coverage data was written")
        return 1
    subprocess.run(["verilator_coverage", "--write", merged] + runs, check=True,
                   stdout=subprocess.DEVNULL)

    # Points of one source line, branch or cover are merged over instances
    rules = read_exclusions(os.path.join(HERE, "exclusions.txt"))
    points = {}
    covers = {}
    for line in open(merged):
        m = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
        if not m:
            continue
        p = parse_point(m.group(1))
        count = int(m.group(2))
        path = os.path.normpath(p.get("f", ""))
        if not path.startswith(RTL + os.sep):
            if p.get("t") == "user" or p.get("page", "").startswith("v_user"):
                name = p.get("o", "?")
                covers[name] = covers.get(name, 0) + count
            continue
        rel = os.path.relpath(path, ROOT)
        kind = p.get("t", "")
        if p.get("page", "").startswith("v_user") or kind == "user":
            name = os.path.basename(rel) + ":" + p.get("o", "?")
            covers[name] = covers.get(name, 0) + count
            continue
        if kind not in ("line", "branch"):
            continue
        if excluded(rules, rel, int(p.get("l", "0"))):
            continue
        key = (rel, kind, p.get("l"), p.get("n"), p.get("o"))
        points[key] = points.get(key, 0) + count

    files = sorted({k[0] for k in points})
    rows = []
    total = {"line": [0, 0], "branch": [0, 0]}
    for f in files:
        row = [f]
        for kind in ("line", "branch"):
            hits = [c for k, c in points.items() if k[0] == f and k[1] == kind]
            hit = sum(1 for c in hits if c)
            total[kind][0] += hit
            total[kind][1] += len(hits)
            row.append(f"{hit}/{len(hits)}")
            row.append(f"{100.0 * hit / len(hits):.1f}" if hits else "-")
        rows.append(row)
    pct = {k: (100.0 * v[0] / v[1] if v[1] else 0.0) for k, v in total.items()}
    rows.append(["rtl (all)", f"{total['line'][0]}/{total['line'][1]}", f"{pct['line']:.1f}",
                 f"{total['branch'][0]}/{total['branch'][1]}", f"{pct['branch']:.1f}"])

    header = ["File", "Lines", "%", "Branches", "%"]
    widths = [max(len(r[i]) for r in rows + [header]) for i in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    out = [rule, "  ".join(h.ljust(w) for h, w in zip(header, widths)), rule]
    out += ["  ".join(c.ljust(w) for c, w in zip(r, widths)) for r in rows[:-1]]
    out += [rule.replace("=", "-"), "  ".join(c.ljust(w) for c, w in zip(rows[-1], widths)), rule]
    out += ["", "Cover point" + " " * 40 + "Hits"]
    out += [f"{name:50s} {covers[name]}" for name in sorted(covers)]
    report = "\n".join(out)
    open(os.path.join(build, "coverage.rst"), "w").write(report + "\n")
    print(report)

    # A miss passes only when the README's known issues give its measured figure
    issues = known_issues(os.path.join(HERE, "README.rst"))
    for kind, label in (("line", "Line coverage"), ("branch", "Branch coverage")):
        if pct[kind] < TARGET:
            figure = f"{pct[kind]:.1f}%"
            if not (label in issues and figure in issues):
                problems.append(f"{label} of the RTL is {figure}, below {TARGET:.0f}%")
    for name, count in sorted(covers.items()):
        if count == 0 and not listed_with_reason(name, issues):
            problems.append(f"cover point {name} was never hit")

    print()
    for p in problems:
        print("coverage: " + p)
    print(f"coverage: lines {pct['line']:.1f}%, branches {pct['branch']:.1f}%, "
          f"{sum(1 for c in covers.values() if c)}/{len(covers)} cover points hit")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
