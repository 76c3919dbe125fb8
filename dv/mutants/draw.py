#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant run and add them to mutants.tsv."""

import argparse
import hashlib
import os
import random
import re
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
TABLE = os.path.join(HERE, "mutants.tsv")
NOT_UNITS = {"lib", "pkg", "include", "lint"}
SEED = "trefoil-nvme mutants"

HEADER = [
    "# Deliberate one-line test bugs. run.py applies each to a scratch copy of rtl/,",
    "# never to the product. draw.py adds every row except those of kind hand, which",
    "# recheck a mended fault. A row leaves only when it does not build or its line is gone.",
]
COLUMNS = ["id", "unit", "file", "line", "old", "new", "kind", "test"]

# The test that should catch a fault, per unit. Units with a unit testbench run
# that unit's whole suite, the others a top-level test.
UNIT_TESTS = {
    "qtab": "unit/qtab/all",
    "cq": "unit/cq/all",
    "prp": "unit/prp/all",
    "regs": "top/admin_bringup",
    "arb": "top/random_mix",
    "sqf": "top/sq_multi_doorbell",
    "cmd": "top/cmd_check_errors",
    "dma": "top/data_sizes",
    "hif": "top/random_mix",
    "irq": "top/msix_mask",
    "ctl": "top/rst_mid_traffic",
    "pwr": "top/qchan_race",
}
DEFAULT_TEST = "top/random_mix"

CONTROL_WORDS = re.compile(
    r"\b(if|case|unique|priority)\b|\?|==|!=|valid|ready|state|_st\b|busy|idle|count|cnt|credit"
    r"|ptr|full|empty|pending|grant|waiting|parked|drain|_en\b|en_|done|last|clr|rst")


# ----------------------------------------------------------------------
# Fault operators, tried in this order; each returns the new line or None
# ----------------------------------------------------------------------
def op_eq_ne(code):
    m = re.search(r"==|!=", code)
    if not m:
        return None
    return code[:m.start()] + ("!=" if m.group(0) == "==" else "==") + code[m.end():]


def op_and_or(code):
    m = re.search(r"&&|\|\|", code)
    if not m:
        return None
    return code[:m.start()] + ("||" if m.group(0) == "&&" else "&&") + code[m.end():]


def op_invert_if(code):
    m = re.match(r"(\s*(?:end\s+else\s+|else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$", code)
    if not m:
        return None
    return f"{m.group(1)}(!({m.group(2)})){m.group(3) or ''}"


def op_drop_not(code):
    m = re.search(r"!(?!=)\s*", code)
    condition = re.match(r"\s*(end\s+else\s+|else\s+)?if\b", code) is not None
    if not m or not (condition or "=" in code):
        return None
    return code[:m.start()] + code[m.end():]


def op_const(code):
    if re.match(r"\s*(typedef|logic|localparam\s+\w+\s*\[)", code):
        return None
    rhs_start = code.find("=") + 1 if "=" in code else 0
    for m in re.finditer(r"(\d+)'([dhb])([0-9a-fA-F_]+)|(?<![\w'\[:])(\d+)(?![\w'\]:])", code[rhs_start:]):
        start, end = m.start() + rhs_start, m.end() + rhs_start
        if m.group(4) is not None:
            value = int(m.group(4))
            return code[:start] + str(value + 1) + code[end:]
        width, base, digits = m.group(1), m.group(2), m.group(3).replace("_", "")
        radix = {"d": 10, "h": 16, "b": 2}[base]
        value = int(digits, radix)
        new = value - 1 if value > 0 else value + 1
        if new >= (1 << int(width)):
            continue
        text = {"d": str(new), "h": format(new, "x"), "b": format(new, "b")}[base]
        return code[:start] + f"{width}'{base}{text}" + code[end:]
    return None


def op_relational(code):
    if re.match(r"\s*[\w.\[\]]+\s*<=", code):
        return None
    m = re.search(r"(?<![<>=!])(>=|>|<)(?![<>=])", code)
    if not m:
        return None
    new = {">=": ">", ">": ">=", "<": "<="}[m.group(1)]
    return code[:m.start()] + new + code[m.end():]


def op_plus_minus(code):
    m = re.search(r" ([+-]) ", code)
    if not m:
        return None
    return code[:m.start()] + (" - " if m.group(1) == "+" else " + ") + code[m.end():]


def op_stuck(code):
    m = re.match(r"(\s*(?:assign\s+)?[\w.\[\]]*(?:valid|ready)\w*(?:\[[^\]]*\])?\s*(?:=|<=)\s*)(.+);\s*$", code)
    if not m or m.group(2).strip() in ("1'b0", "1'b1", "'0", "'1"):
        return None
    return f"{m.group(1)}1'b{1 if 'ready' in m.group(1) else 0};"


def op_drop_term(code):
    m = re.search(r"\s*(&&|\|\||&|\|)\s*(!?\(?[\w.\[\]:']+\)?)(?=\s*[);,&|?]|\s*$)", code)
    reduction = m is not None and m.group(1) in ("&", "|") and not re.search(r"[\w)\]]\s*$", code[:m.start()])
    if not m or reduction:
        return None
    return code[:m.start()] + code[m.end():]


OPERATORS = [
    ("eq_ne", op_eq_ne),
    ("and_or", op_and_or),
    ("invert_if", op_invert_if),
    ("drop_not", op_drop_not),
    ("const", op_const),
    ("relational", op_relational),
    ("plus_minus", op_plus_minus),
    ("stuck", op_stuck),
    ("drop_term", op_drop_term),
]


# ----------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------
SKIP = re.compile(
    r"^\s*($|//|/\*|\*|`|module\b|endmodule|import\b|package\b|endpackage|input\b|output\b|inout\b"
    r"|typedef\b|always_ff|always_comb|always_latch|initial\b|function\b|endfunction|task\b|endtask"
    r"|begin\b|end\b(?!\s+else\s+if)|endcase|default\s*:\s*;|generate|endgenerate|genvar\b|\)|\.\w+\s*\()")


def unit_files(rtl):
    files = []
    for unit in sorted(os.listdir(rtl)):
        path = os.path.join(rtl, unit)
        if unit in NOT_UNITS or not os.path.isdir(path):
            continue
        for name in sorted(os.listdir(path)):
            if name.endswith(".sv"):
                files.append((unit, os.path.join(unit, name)))
    return files


def candidates(rtl):
    found = []
    for unit, rel in unit_files(rtl):
        with open(os.path.join(rtl, rel)) as f:
            lines = f.read().split("\n")
        in_block, in_macro = False, 0
        for number, text in enumerate(lines, 1):
            code = text.split("//", 1)[0].rstrip()
            if in_block:
                if "*/" in code:
                    in_block = False
                continue
            if code.lstrip().startswith("/*"):
                in_block = "*/" not in code
                continue
            if in_macro or code.lstrip().startswith("`"):
                in_macro = max(0, in_macro + code.count("(") - code.count(")"))
                continue
            if SKIP.match(code) or re.match(r"^\s*(logic|wire|reg|int|bit)\b[^=]*;\s*$", code):
                continue
            ops = [name for name, fn in OPERATORS if fn(code) is not None]
            if ops:
                found.append((unit, rel, number, code))
    return found


def added_lines(rtl, since):
    """Line numbers of each unit file that are new or changed since the git revision."""
    out = subprocess.run(["git", "-C", rtl, "diff", "-U0", since, "--", "."], check=True,
                         stdout=subprocess.PIPE, text=True).stdout
    prefix = subprocess.run(["git", "-C", rtl, "rev-parse", "--show-prefix"], check=True,
                            stdout=subprocess.PIPE, text=True).stdout.strip()
    added, current = {}, None
    for line in out.split("\n"):
        if line.startswith("+++ "):
            name = line[4:]
            current = name[2 + len(prefix):] if name.startswith("b/") else None
        elif line.startswith("@@") and current:
            m = re.search(r"\+(\d+)(?:,(\d+))?", line)
            start, count = int(m.group(1)), int(m.group(2) or 1)
            added.setdefault(current, set()).update(range(start, start + count))
    return added


def random_bytes(path, size=1 << 16):
    with open(path, "wb") as f:
        block, counter = b"", 0
        while len(block) < size:
            block += hashlib.sha256(f"{SEED} {counter}".encode()).digest()
            counter += 1
        f.write(block[:size])


def shuffled(items):
    with tempfile.TemporaryDirectory() as tmp:
        source = os.path.join(tmp, "random")
        random_bytes(source)
        listing = os.path.join(tmp, "lines")
        with open(listing, "w") as f:
            for i in range(len(items)):
                f.write(f"{i}\n")
        out = subprocess.run(["shuf", f"--random-source={source}", listing], check=True,
                             stdout=subprocess.PIPE, text=True).stdout
    return [items[int(x)] for x in out.split()]


# ----------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------
DROPPED = "#dropped"


def read_table(path, dropped=None):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as f:
        for line in f:
            line = line.rstrip("\n")
            if line.startswith(DROPPED + "\t") and dropped is not None:
                dropped.append(dict(zip(COLUMNS, line.split("\t")[1:])))
                continue
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(path, rows, dropped):
    with open(path, "w") as f:
        for line in HEADER:
            f.write(line + "\n")
        f.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            f.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")
        # Dropped rows stay listed so that their lines are never drawn again
        for row in dropped:
            f.write(DROPPED + "\t" + "\t".join(str(row[c]) for c in COLUMNS) + "\n")


def line_present(rtl, row):
    path = os.path.join(rtl, row["file"])
    if not os.path.exists(path):
        return False
    with open(path) as f:
        return any(l.split("//", 1)[0].strip() == row["old"].strip() for l in f)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", default=os.path.join(ROOT, "rtl"))
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--count", type=int, default=30, help="rows the table should hold")
    parser.add_argument("--prune", action="store_true", help="drop rows whose line is gone")
    parser.add_argument("--drop", default="", help="ids of rows that do not build")
    parser.add_argument("--since", default="",
                        help="draw only from lines added since this git revision")
    parser.add_argument("--add", type=int, default=0,
                        help="with --since, rows to add on top of the table")
    parser.add_argument("--dry-run", action="store_true")
    args = parser.parse_args()

    dropped = []
    rows = read_table(args.table, dropped)
    drop = set(args.drop.split(",")) - {""}
    kept = []
    for row in rows:
        if row["id"] in drop:
            print(f"drop {row['id']}: does not build")
            dropped.append(row)
        elif args.prune and not line_present(args.rtl, row):
            print(f"drop {row['id']}: line gone from {row['file']}")
            dropped.append(row)
        else:
            kept.append(row)
    rows = kept

    have = {"control": 0, "data": 0}
    for row in rows:
        have[row["kind"]] = have.get(row["kind"], 0) + 1
    if args.since:
        want = {"control": have["control"] + args.add // 2,
                "data": have["data"] + args.add - args.add // 2}
    else:
        want = {"control": args.count // 2, "data": args.count - args.count // 2}
    taken = {(row["file"], row["old"].strip()) for row in rows + dropped}
    next_id = max([int(r["id"][1:]) for r in rows + dropped] + [0]) + 1

    pool = candidates(args.rtl)
    if args.since:
        # A later draw on new lines only, so the rows already drawn keep their odds
        added_by_file = added_lines(args.rtl, args.since)
        pool = [c for c in pool if c[2] in added_by_file.get(c[1], set())]
    if not pool:
        print("no unit RTL lines to draw from", file=sys.stderr)
        return 1
    added = 0
    for unit, rel, number, code in shuffled(pool):
        kind = "control" if CONTROL_WORDS.search(code) else "data"
        if have[kind] >= want[kind] or (rel, code.strip()) in taken:
            continue
        applicable = [(name, fn) for name, fn in OPERATORS if fn(code) is not None]
        pick = random.Random(f"{SEED} {rel} {code.strip()}").choice(applicable)
        new = pick[1](code)
        rows.append({
            "id": f"m{next_id:02d}", "unit": unit, "file": rel, "line": number,
            "old": code.strip(), "new": new.strip(), "kind": kind,
            "test": UNIT_TESTS.get(unit, DEFAULT_TEST),
        })
        taken.add((rel, code.strip()))
        have[kind] += 1
        next_id += 1
        added += 1
        if have["control"] >= want["control"] and have["data"] >= want["data"]:
            break

    print(f"{added} rows added, {len(rows)} in the table "
          f"({have['control']} control, {have['data']} data)")
    if args.dry_run:
        for row in rows[-added:] if added else []:
            print("\t".join(str(row[c]) for c in COLUMNS))
        return 0
    write_table(args.table, rows, dropped)
    return 0


if __name__ == "__main__":
    sys.exit(main())
