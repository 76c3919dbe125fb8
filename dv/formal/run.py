#!/usr/bin/env python3
"""Run the SymbiYosys tasks listed in tasks.txt and print the results table."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
TASKS = os.path.join(HERE, "tasks")


def read_tasks(path):
    rows = []
    with open(path) as f:
        for line in f:
            line = line.split("#", 1)[0].strip()
            if line:
                name, unit, prop = line.split(None, 2)
                rows.append((name, unit, prop))
    return rows


def sby_options(name):
    opts = {}
    section = None
    with open(os.path.join(TASKS, name + ".sby")) as f:
        for line in f:
            line = line.strip()
            m = re.match(r"\[(\w+)\]", line)
            if m:
                section = m.group(1)
            elif section == "options" and line:
                key, _, value = line.partition(" ")
                opts[key] = value.strip()
    return opts


def run_task(name, build):
    opts = sby_options(name)
    workdir = os.path.join(build, name)
    start = time.time()
    log = os.path.join(build, name + ".log")
    # A status file left by an earlier run must not count for this one
    shutil.rmtree(workdir, ignore_errors=True)
    # wait4 gives the CPU time of sby and of every solver it waited for
    with open(log, "w") as out:
        proc = subprocess.Popen(["sby", "-f", name + ".sby", "-d", workdir], cwd=TASKS,
                                stdout=out, stderr=subprocess.STDOUT)
        _, code, usage = os.wait4(proc.pid, 0)
        proc.returncode = os.waitstatus_to_exitcode(code)
    cpu = usage.ru_utime + usage.ru_stime
    status = "ERROR"
    status_file = os.path.join(workdir, "status")
    if os.path.exists(status_file):
        words = open(status_file).read().split()
        if words:
            status = words[0]
    failed = ""
    text = open(log, errors="replace").read()
    m = re.search(r"(failed assertion \S+ .* step \d+)", text)
    if m:
        failed = m.group(1)
    design_log = os.path.join(workdir, "model", "design.log")
    if status == "ERROR" and os.path.exists(design_log):
        errors = [l.strip() for l in open(design_log, errors="replace") if "error" in l.lower()]
        failed = errors[0] if errors else ""
    if status == "FAIL" and not failed:
        m = re.search(r"unreached cover statements:\n.*?summary:\s+(\S+)", text)
        failed = "unreached cover " + m.group(1) if m else ""

    return name, status, time.time() - start, cpu, failed, opts


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", required=True)
    ap.add_argument("--only", default="", help="regular expression on task names")
    ap.add_argument("-j", type=int, default=os.cpu_count() or 2)
    args = ap.parse_args()

    args.build = os.path.abspath(args.build)
    os.makedirs(args.build, exist_ok=True)
    tasks = [t for t in read_tasks(os.path.join(HERE, "tasks.txt"))
             if re.search(args.only, t[0])]

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.j) as pool:
        jobs = [pool.submit(run_task, t[0], args.build) for t in tasks]
        for job in concurrent.futures.as_completed(jobs):
            name, status, secs, cpu, failed, opts = job.result()
            results[name] = (status, secs, failed, opts)
            print(f"{name:24s} {status:8s} {secs:7.1f} s {cpu:7.1f} s CPU {failed}", flush=True)

    # Only PASS counts. FAIL, ERROR, TIMEOUT and UNKNOWN all fail the target.
    header = ("Property", "Unit", "Mode", "Depth", "Result", "Time")
    rows = []
    for name, unit, prop in tasks:
        status, secs, _, opts = results[name]
        rows.append((prop, unit, opts.get("mode", "?"), opts.get("depth", "-"), status,
                     f"{secs:.0f} s"))
    widths = [max(len(r[i]) for r in rows + [header]) for i in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    lines = [rule, "  ".join(h.ljust(w) for h, w in zip(header, widths)), rule]
    lines += ["  ".join(c.ljust(w) for c, w in zip(r, widths)) for r in rows]
    lines.append(rule)
    table = "\n".join(lines)
    with open(os.path.join(args.build, "results.rst"), "w") as f:
        f.write(table + "\n")
    print()
    print(table)

    bad = [n for n, r in results.items() if r[0] != "PASS"]
    print(f"\n{len(results) - len(bad)} passed, {len(bad)} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
