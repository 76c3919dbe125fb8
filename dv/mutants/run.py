#!/usr/bin/env python3
"""Apply each row of mutants.tsv to a scratch copy of rtl/ and run the test named for it."""

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, HERE)
from draw import read_table  # noqa: E402

MAX_WAIVERS = 2


def read_pairs(path):
    pairs = {}
    if os.path.exists(path):
        with open(path) as f:
            for line in f:
                line = line.rstrip("\n")
                if not line.strip() or line.startswith("#"):
                    continue
                key, _, rest = line.partition("\t")
                pairs[key.strip()] = rest.strip()
    return pairs


def apply(row, rtl):
    """Changes the row's line in the copy. Returns 'applied', 'moved' or 'line gone'."""
    path = os.path.join(rtl, row["file"])
    if not os.path.exists(path):
        return "line gone"
    with open(path) as f:
        lines = f.read().split("\n")
    old = row["old"].strip()
    index = int(row["line"]) - 1
    state = "applied"
    if not (0 <= index < len(lines) and lines[index].split("//", 1)[0].strip() == old):
        hits = [i for i, l in enumerate(lines) if l.split("//", 1)[0].strip() == old]
        if len(hits) != 1:
            return "line gone"
        index, state = hits[0], "moved"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as f:
        f.write("\n".join(lines))
    return state


def sh(cmd, log, timeout):
    """Runs cmd, appending to log. Returns (exit code or None on time-out, output)."""
    try:
        proc = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                              timeout=timeout, cwd=ROOT)
        out, rc = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as e:
        out = (e.stdout or b"").decode(errors="replace") if isinstance(e.stdout, bytes) else (e.stdout or "")
        rc = None
    with open(log, "a") as f:
        f.write("$ " + " ".join(cmd) + "\n" + out + "\n")
    return rc, out


def run_test(test, rtl, work, args):
    """Builds and runs one test on an rtl copy: 'pass', 'fail', 'build error' or 'time-out'."""
    log = os.path.join(work, "run.log")
    parts = test.split("/")
    if parts[0] == "unit":
        unit, name = parts[1], parts[2]
        build = os.path.join(work, "unit")
        rc, _ = sh(["make", "-C", os.path.join(ROOT, "dv", "unit"), f"build-{unit}", f"RTL={rtl}",
                    f"BUILD={build}"], log, args.build_timeout)
        if rc is None:
            return "time-out"
        if rc != 0:
            return "build error"
        only = f"{unit}/all" if name == "all" else f"{unit}/{name}"
        rc, out = sh([sys.executable, os.path.join(ROOT, "dv", "unit", "run_tests.py"), "--build", build,
                      "--units", unit, "--only", only, "--stop-on-fail", "--timeout", str(args.test_timeout)],
                     log, args.test_timeout * 40)
        lines = out.splitlines()
        if any(l.startswith("FAIL ") for l in lines):
            return "fail"
        if rc is None or any(l.startswith("TIMEOUT") for l in lines):
            return "time-out"
        return "pass" if rc == 0 else "fail"

    if parts[0] == "top":
        name, seed = parts[1], parts[2] if len(parts) > 2 else "1"
        build = os.path.join(work, "top")
        rc, _ = sh(["make", "-C", os.path.join(ROOT, "dv"), "build", f"BUILD={build}",
                    f"RTL_F={os.path.join(rtl, 'tn_top.f')}"], log, args.build_timeout)
        if rc is None:
            return "time-out"
        if rc != 0:
            return "build error"
        rc, out = sh([os.path.join(build, "obj", "Vtn_top"), "--test", name, "--seed", seed], log,
                     args.test_timeout)
        if rc is None:
            return "time-out"
        return "pass" if rc == 0 and "PASS" in out else "fail"

    with open(log, "a") as f:
        f.write(f"unknown test {test}\n")
    return "build error"


def fresh_copy(work, source):
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    rtl = os.path.join(work, "rtl")
    shutil.copytree(source, rtl)
    return rtl


def baseline(test, args):
    work = os.path.join(args.build, "baseline", test.replace("/", "_"))
    rtl = fresh_copy(work, args.rtl)
    return test, run_test(test, rtl, work, args)


def mutant(row, args):
    start = time.time()
    work = os.path.join(args.build, row["id"])
    rtl = fresh_copy(work, args.rtl)
    state = apply(row, rtl)
    if state == "line gone":
        return row, "line gone", state, time.time() - start
    result = run_test(row["test"], rtl, work, args)
    verdict = {"fail": "killed", "pass": "survived"}.get(result, result)
    return row, verdict, state, time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--waivers", default=os.path.join(HERE, "waivers.tsv"))
    parser.add_argument("--units", default="", help="only rows of these units (comma or space separated)")
    parser.add_argument("--ids", default="", help="only these rows")
    parser.add_argument("--ci", action="store_true", help="only the units listed in ci_units.txt")
    parser.add_argument("--rtl", default=os.path.join(ROOT, "rtl"), help="tree that is copied")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("-j", "--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 4))
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--test-timeout", type=int, default=900)
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    args.rtl = os.path.abspath(args.rtl)

    rows = read_table(args.table)
    if not rows:
        print(f"no mutants in {args.table}: draw them first with draw.py")
        return 2
    waivers = read_pairs(args.waivers)
    if len(waivers) > MAX_WAIVERS:
        print(f"{len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
        return 2
    units = set(args.units.replace(",", " ").split())
    if args.ci:
        units |= set(read_pairs(os.path.join(HERE, "ci_units.txt")).keys())
        if not units:
            print("no unit is enabled in ci_units.txt")
            return 2
    ids = set(args.ids.replace(",", " ").split())
    rows = [r for r in rows if (not units or r["unit"] in units) and (not ids or r["id"] in ids)]
    if not rows:
        print("no rows selected")
        return 2

    # Each test must pass on the unchanged RTL, or a failure says nothing about the mutant
    tests = sorted({r["test"] for r in rows})
    broken = set()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, result in pool.map(lambda t: baseline(t, args), tests):
            print(f"baseline  {test:28s} {result}", flush=True)
            if result != "pass":
                broken.add(test)

    results = []
    todo = [r for r in rows if r["test"] not in broken]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict, state, secs in pool.map(lambda r: mutant(r, args), todo):
            if verdict == "survived" and row["id"] in waivers:
                verdict = "waived"
            note = " (line moved)" if state == "moved" else ""
            print(f"{row['id']:5s} {row['unit']:5s} {row['kind']:8s} {verdict:12s} {secs:6.0f} s  "
                  f"{row['file']}:{row['line']}{note}  {row['test']}", flush=True)
            results.append((row, verdict))
    for row in rows:
        if row["test"] in broken:
            print(f"{row['id']:5s} {row['unit']:5s} {row['kind']:8s} {'not run':12s}          "
                  f"{row['file']}:{row['line']}  {row['test']} fails without the mutant")
            results.append((row, "not run"))

    counts = {}
    for _, verdict in results:
        counts[verdict] = counts.get(verdict, 0) + 1
    print(", ".join(f"{n} {v}" for v, n in sorted(counts.items())))
    with open(os.path.join(args.build, "results.tsv"), "w") as f:
        for row, verdict in results:
            f.write(f"{row['id']}\t{row['unit']}\t{verdict}\n")
    bad = [v for _, v in results if v not in ("killed", "waived")]
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
