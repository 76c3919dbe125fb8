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


def sh(cmd, log, timeout, cwd=ROOT):
    """Runs cmd, appending to log. Returns (exit code or None on time-out, output)."""
    try:
        proc = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                              timeout=timeout, cwd=cwd)
        out, rc = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as e:
        out = (e.stdout or b"").decode(errors="replace") if isinstance(e.stdout, bytes) else (e.stdout or "")
        rc = None
    with open(log, "a") as f:
        f.write("$ " + " ".join(cmd) + "\n" + out + "\n")
    return rc, out


# The same Verilator options as dv/Makefile, but with the C++ optimization left to
# OPT_FAST and friends, so a mutant build can run at a lower level.
TOP_VFLAGS = ["--cc", "--exe", "--top-module", "tn_top", "--assert", "--x-assign", "unique",
              "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style"]


def build_top(rtl, obj, log, args, jobs, base=None):
    """Verilates rtl/tn_top.f into obj and compiles it. Returns the make exit code or None on time-out.

    With base (the obj of an unchanged build), every object whose source came out byte for byte
    the same is copied from there first, so make compiles only the files the mutant changed.
    """
    tb = args.top_tb
    sources = sorted(f for f in os.listdir(tb) if f.endswith(".cpp"))
    os.makedirs(obj, exist_ok=True)

    # verilated.h includes vl_print.h, so a failed assertion is named in the FAIL line
    cflags = f'-std=c++20 -I{tb} -DVL_VERILATED_INCLUDE=\\"vl_print.h\\"'

    # Verilator writes each source path into the model (assertion and $stop messages), so it
    # runs from the folder above the copy and reads it as rtl/. Otherwise every mutant would
    # change the model files that name a source, and none of their objects could be reused.
    rc, _ = sh(["verilator"] + TOP_VFLAGS + ["-CFLAGS", cflags, "-Mdir", obj, "-F",
                                            os.path.join(os.path.basename(rtl), "tn_top.f")]
               + [os.path.join(tb, f) for f in sources] + ["-o", "Vtn_top"], log, args.build_timeout,
               cwd=os.path.dirname(rtl))
    if rc != 0:
        return rc
    make = ["make", "-C", obj, "-f", "Vtn_top.mk", f"-j{jobs}"]
    objects = [f[:-4] + ".o" for f in sources]
    if base:
        reuse(base, obj)
    else:
        # The testbench is compiled once per run, so it gets full optimization
        rc, _ = sh(make + ["OPT_FAST=-O2"] + objects, log, args.build_timeout)
        if rc != 0:
            return rc
    opt = args.top_opt
    return sh(make + [f"OPT_FAST={opt}", f"OPT_SLOW={opt}", f"OPT_GLOBAL={opt}"], log, args.build_timeout)[0]


def same_file(a, b):
    if not (os.path.exists(a) and os.path.exists(b)):
        return False
    with open(a, "rb") as fa, open(b, "rb") as fb:
        return fa.read() == fb.read()


def reuse(base, obj):
    """Copies the objects of base that a mutant leaves unchanged into obj.

    Testbench and runtime objects see only the port list in Vtn_top.h. A model object is
    copied when its source is unchanged and so is every generated header, because a header
    change (a new member, say) can alter an object whose own source did not change.
    """
    if not same_file(os.path.join(base, "Vtn_top.h"), os.path.join(obj, "Vtn_top.h")):
        return
    headers = [f for f in os.listdir(obj) if f.endswith(".h")]
    model = all(same_file(os.path.join(base, f), os.path.join(obj, f)) for f in headers)

    # The copies must be newer than the sources Verilator has just written
    for suffix in (".gch", ".o"):
        for f in sorted(os.listdir(base)):
            if not f.endswith(suffix):
                continue
            stem = f[:-len(suffix)]
            source = os.path.join(obj, stem + ".cpp")
            if suffix == ".gch":
                keep = model
            elif os.path.exists(source):
                keep = model and same_file(os.path.join(base, stem + ".cpp"), source)
            else:
                keep = True
            if keep:
                shutil.copy(os.path.join(base, f), os.path.join(obj, f))


def run_test(test, rtl, work, args):
    """Builds and runs one test on an rtl copy: 'pass', 'fail', 'build error' or 'time-out'."""
    log = os.path.join(work, "run.log")
    parts = test.split("/")
    if parts[0] == "unit":
        unit, name = parts[1], parts[2]
        build = os.path.join(work, "unit")
        # Read as rtl/, like the top-level copies, so ccache serves the unchanged model files
        rc, _ = sh(["make", "-f", os.path.join(ROOT, "dv", "unit", "Makefile"), f"build-{unit}",
                    f"RTL={os.path.basename(rtl)}", f"BUILD={build}", f"JOBS={args.make_jobs}"], log,
                   args.build_timeout, cwd=os.path.dirname(rtl))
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
        obj = os.path.join(work, "top")
        if not os.path.exists(os.path.join(obj, "Vtn_top")):
            rc = build_top(rtl, obj, log, args, args.make_jobs, args.top_base)
            if rc is None:
                return "time-out"
            if rc != 0:
                return "build error"
        rc, out = sh([os.path.join(obj, "Vtn_top"), "--test", name, "--seed", seed], log,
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
    if test.startswith("top/"):
        return test, run_test(test, os.path.join(args.build, "top_base", "rtl"),
                              os.path.join(args.build, "top_base"), args)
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


def prove(row, args):
    """Runs the equivalence proof equiv/<id>.eqy, .ys or .sby on an unchanged and a mutated copy."""
    work = os.path.join(args.build, "prove", row["id"])
    gold = fresh_copy(work, args.rtl)
    os.rename(gold, os.path.join(work, "gold"))
    gate = os.path.join(work, "gate")
    shutil.copytree(args.rtl, gate)
    if apply(row, gate) == "line gone":
        return "line gone"
    shutil.copytree(os.path.join(HERE, "equiv"), os.path.join(work, "equiv"))
    script = os.path.join(work, "equiv", row["id"])
    where = work
    if os.path.exists(script + ".eqy"):
        cmd = ["eqy", "-f", script + ".eqy", "-d", os.path.join(work, "eqy"), "-j", str(args.jobs)]
    elif os.path.exists(script + ".ys"):
        cmd = ["yosys", "-q", "-l", os.path.join(work, "yosys.log"), "-s", script + ".ys"]
    elif os.path.exists(script + ".sby"):
        # sby reads the paths in [files] from the folder it runs in
        cmd = ["sby", "-f", "-d", os.path.join(work, "sby"), script + ".sby"]
        where = os.path.join(work, "equiv")
    else:
        return "no proof"
    try:
        rc = subprocess.run(cmd, cwd=where, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT,
                            timeout=args.build_timeout * 2).returncode
    except subprocess.TimeoutExpired:
        return "time-out"
    return "proved" if rc == 0 else "not proved"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--waivers", default=os.path.join(HERE, "waivers.tsv"))
    parser.add_argument("--proved", default=os.path.join(HERE, "proved.tsv"))
    parser.add_argument("--units", default="", help="only rows of these units (comma or space separated)")
    parser.add_argument("--ids", default="", help="only these rows")
    parser.add_argument("--ci", action="store_true", help="only the units listed in ci_units.txt")
    parser.add_argument("--rtl", default=os.path.join(ROOT, "rtl"), help="tree that is copied")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--test-timeout", type=int, default=900)
    parser.add_argument("--prove", action="store_true",
                        help="run the equivalence proofs in equiv/ for the selected rows instead of tests")
    parser.add_argument("--top-opt", default="-O0", help="C++ optimization of the top-level model")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    args.rtl = os.path.abspath(args.rtl)
    args.top_base = None
    args.top_tb = os.path.join(args.build, "top_base", "tb")

    rows = read_table(args.table)
    if not rows:
        print(f"no mutants in {args.table}: draw them first with draw.py")
        return 2
    waivers = read_pairs(args.waivers)
    if len(waivers) > MAX_WAIVERS:
        print(f"{len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
        return 2
    proved = read_pairs(args.proved)
    both = sorted(set(waivers) & set(proved))
    if both:
        print(f"{', '.join(both)} listed both as proved and as waived")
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

    # A row proved equivalent runs its proof in place of its test, because the test
    # cannot fail on it
    if args.prove:
        bad = 0
        for row in rows:
            start = time.time()
            verdict = prove(row, args)
            bad += verdict != "proved"
            print(f"{row['id']:5s} {row['unit']:5s} {verdict:12s} {time.time() - start:6.0f} s", flush=True)
        return 1 if bad else 0

    # Every copy compiles nearly the same C++, so ccache serves the unchanged files.
    # Without ccache the builds are only slower.
    if shutil.which("ccache"):
        os.environ.setdefault("OBJCACHE", "ccache")
        os.environ.setdefault("CCACHE_DIR", os.path.join(args.build, "ccache"))

    def timed_proof(row):
        start = time.time()
        return row, prove(row, args), time.time() - start

    # One unchanged top-level build serves every top-level baseline, and its objects seed the
    # mutant builds
    def build_base():
        start = time.time()
        work = os.path.join(args.build, "top_base")
        rtl = fresh_copy(work, args.rtl)
        # Every top-level build of this run compiles the same copy of the testbench
        shutil.copytree(os.path.join(ROOT, "dv", "tb"), args.top_tb)
        rc = build_top(rtl, os.path.join(work, "top"), os.path.join(work, "run.log"), args, args.jobs)
        print(f"top-level build of the unchanged RTL: {'ok' if rc == 0 else 'failed'}, "
              f"{time.time() - start:.0f} s", flush=True)
        if rc == 0:
            args.top_base = os.path.join(work, "top")

    def report(row, verdict, secs, what):
        print(f"{row['id']:5s} {row['unit']:5s} {row['kind']:8s} {verdict:12s} {secs:6.0f} s  "
              f"{row['file']}:{row['line']}{what}", flush=True)

    pool = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
    args.make_jobs = max(1, args.jobs // len(rows))

    # The top-level build, unit baselines and proofs need nothing else, so they are queued at
    # once. The build goes first because the top-level rows wait for it.
    proof_rows = [r for r in rows if r["id"] in proved]
    rows = [r for r in rows if r["id"] not in proved]
    tests = sorted({r["test"] for r in rows})
    top_tests = [t for t in tests if t.startswith("top/")]
    pending = {pool.submit(build_base): None} if top_tests else {}
    pending.update({pool.submit(baseline, t, args): t for t in tests if t not in top_tests})
    proof_runs = [pool.submit(timed_proof, r) for r in proof_rows]

    # Each test must pass on the unchanged RTL, or a failure says nothing about the mutant.
    # A row starts as soon as its own baseline has passed.
    broken = set()
    runs = []
    while pending:
        done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
        for job in done:
            if pending.pop(job) is None:
                job.result()
                pending.update({pool.submit(baseline, t, args): t for t in top_tests})
                continue
            test, result = job.result()
            print(f"baseline  {test:28s} {result}", flush=True)
            if result != "pass":
                broken.add(test)
                continue
            runs += [pool.submit(mutant, r, args) for r in rows if r["test"] == test]

    results = []
    for job in concurrent.futures.as_completed(runs):
        row, verdict, state, secs = job.result()
        if verdict == "survived" and row["id"] in waivers:
            verdict = "waived"
        note = " (line moved)" if state == "moved" else ""
        report(row, verdict, secs, f"{note}  {row['test']}")
        results.append((row, verdict))
    for job in proof_runs:
        row, verdict, secs = job.result()
        report(row, verdict, secs, "  equivalence proof")
        results.append((row, verdict))
    pool.shutdown()
    for row in rows:
        if row["test"] in broken:
            print(f"{row['id']:5s} {row['unit']:5s} {row['kind']:8s} {'not run':12s}          "
                  f"{row['file']}:{row['line']}  {row['test']} fails without the mutant")
            results.append((row, "not run"))

    results.sort(key=lambda r: r[0]["id"])
    counts = {}
    for _, verdict in results:
        counts[verdict] = counts.get(verdict, 0) + 1
    print(", ".join(f"{n} {v}" for v, n in sorted(counts.items())))
    with open(os.path.join(args.build, "results.tsv"), "w") as f:
        for row, verdict in results:
            f.write(f"{row['id']}\t{row['unit']}\t{verdict}\n")
    bad = [v for _, v in results if v not in ("killed", "waived", "proved")]
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
