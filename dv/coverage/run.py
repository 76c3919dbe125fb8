#!/usr/bin/env python3
"""Build the unit and top-level suites with coverage, run them and report."""

import argparse
import glob
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
RTL = os.path.join(ROOT, "rtl")
DV = os.path.join(ROOT, "dv")
TARGET = 90.0

# The top-level suite's own build flags, with coverage added
COMMON = ["--cc", "--exe", "--build", "--assert", "--x-assign", "unique", "--x-initial", "unique",
          "-Wno-fatal", "-Wno-lint", "-Wno-style", "--coverage-line", "--coverage-user"]
HOOK = os.path.join(HERE, "tn_cov_dump.cpp")
BIND = os.path.join(DV, "formal", "bind")


def sh(cmd, log, env=None, cwd=None):
    with open(log, "w") as out:
        return subprocess.run(cmd, stdout=out, stderr=subprocess.STDOUT, env=env, cwd=cwd).returncode


def build_unit(unit, build, jobs):
    # The unit Makefile knows each bench's top, file lists and parameters
    obj = os.path.join(build, "unit", unit)
    os.makedirs(obj, exist_ok=True)
    cmd = ["make", "-C", os.path.join(DV, "unit"), "build-" + unit, "BUILD=" + os.path.join(build, "unit"),
           "JOBS=" + str(jobs), "EXTRA_VFLAGS=--coverage-line --coverage-user " + HOOK]
    return sh(cmd, os.path.join(obj, "make.log")) == 0


def build_top(build, jobs):
    obj = os.path.join(build, "top", "obj")
    os.makedirs(obj, exist_ok=True)
    tb = os.path.join(DV, "tb")
    cmd = ["verilator"] + COMMON + ["-j", str(jobs), "--top-module", "tn_top", "-Mdir", obj,
                                    "-F", os.path.join(RTL, "tn_top.f"),
                                    "-F", os.path.join(BIND, "top.f"),
                                    os.path.join(HERE, "tn_cov_final.sv"),
                                    "-CFLAGS", "-std=c++20 -O2 -I" + tb,
                                    "-MAKEFLAGS", "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2"]
    cmd += sorted(glob.glob(os.path.join(tb, "*.cpp"))) + [HOOK, "-o", "Vtn_top"]
    return sh(cmd, os.path.join(build, "top", "build.log")) == 0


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
    ap.add_argument("--build", required=True)
    ap.add_argument("-j", type=int, default=os.cpu_count() or 2)
    args = ap.parse_args()
    build = os.path.abspath(args.build)
    dat = os.path.join(build, "dat")
    problems = []

    # Unit suite
    units = subprocess.run(["make", "-s", "--no-print-directory", "-C", os.path.join(DV, "unit"), "list"],
                           check=True, stdout=subprocess.PIPE, text=True).stdout.split()
    built = []
    for unit in units:
        if build_unit(unit, build, args.j):
            built.append(unit)
        else:
            problems.append(f"unit {unit}: coverage build failed, see {build}/unit/{unit}/build.log")
    os.makedirs(os.path.join(dat, "unit"), exist_ok=True)
    env = dict(os.environ, TN_COVERAGE_DIR=os.path.join(dat, "unit"))
    if built:
        rc = sh([sys.executable, os.path.join(DV, "unit", "run_tests.py"), "--build",
                 os.path.join(build, "unit"), "--units", " ".join(built)],
                os.path.join(build, "unit", "results.txt"), env=env)
        print(open(os.path.join(build, "unit", "results.txt")).read().splitlines()[-1])
        if rc:
            problems.append("unit suite: some tests failed in the coverage build")

    # Top-level suite
    os.makedirs(os.path.join(dat, "top"), exist_ok=True)
    if build_top(build, args.j):
        env = dict(os.environ, TN_COVERAGE_DIR=os.path.join(dat, "top"))
        rc = sh([sys.executable, os.path.join(DV, "run_tests.py"),
                 "--sim", os.path.join(build, "top", "obj", "Vtn_top"),
                 "--suite", os.path.join(DV, "tests", "cases", "suite.txt"),
                 "--known", os.path.join(DV, "known_issues.txt"),
                 "--logs", os.path.join(build, "top", "logs"), "-j", str(args.j)],
                os.path.join(build, "top", "results.txt"), env=env)
        print(open(os.path.join(build, "top", "results.txt")).read().splitlines()[-1])
        if rc:
            problems.append("top-level suite: some tests failed in the coverage build")
    else:
        problems.append(f"top-level suite: coverage build failed, see {build}/top/build.log")

    # Merge
    runs = glob.glob(os.path.join(dat, "*", "*.dat"))
    merged = os.path.join(build, "merged.dat")
    if not runs:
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
