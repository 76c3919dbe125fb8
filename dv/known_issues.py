"""Reads a known-issue list, whose entries excuse one failure of chosen seeds of a test."""

import collections
import os
import re

EVERY_SEED = "all"

Entry = collections.namedtuple("Entry", "failure reason")

# Test, then seeds, then the rest of the line as written
LINE = re.compile(r"(\S+)((?:\s+(?:\d+|%s)(?=\s|$))*)\s*(.*)" % EVERY_SEED)
FAILURE = re.compile(r'"([^"]*)"\s*(.*)')

# Verilator's message for a failed assertion names its instance path, which
# ends in the assertion's label
VERILATOR_ASSERTION = re.compile(r"Assertion failed in (?:TOP\.)?([^\s:]+)")
NAMED_ASSERTION = re.compile(r"design assertions? (?!failed\b)\w")


def read_known(path):
    """Returns the entries as {(test, seed): Entry}, seed None for every seed,
    and one message for each line that could not be read."""
    known, errors = {}, []
    if not os.path.exists(path):
        return known, errors
    name = os.path.basename(path)
    with open(path) as lines:
        for number, line in enumerate(lines, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            test, seeds, rest = LINE.fullmatch(line).groups()
            seeds = seeds.split()
            quoted = FAILURE.fullmatch(rest)

            where = f"{name} line {number}"
            if not seeds:
                errors.append(f"{where}: '{test}' names no seed (give the seeds, or '{EVERY_SEED}')")
                continue
            if EVERY_SEED in seeds and len(seeds) > 1:
                errors.append(f"{where}: '{test}' gives '{EVERY_SEED}' together with seeds")
                continue
            if not quoted or not quoted.group(1).strip():
                errors.append(f"{where}: '{test}' names no failure in double quotes after its seeds")
                continue
            failure, reason = quoted.groups()
            if not reason or not reason[0].isalpha():
                errors.append(f"{where}: '{test}' gives no reason, or its reason does not begin with a letter")
                continue
            # Text shared by every assertion failure would excuse any of them
            if "assertion" in failure.lower() and not NAMED_ASSERTION.search(failure):
                errors.append(f"{where}: '{test}' quotes an assertion failure without naming the assertion")
                continue
            for seed in seeds:
                key = (test, None if seed == EVERY_SEED else int(seed))
                if key in known:
                    errors.append(f"{where}: '{test}' seed {seed} is listed twice")
                else:
                    known[key] = Entry(failure, reason)
    return known, errors


def assertion_failure(line):
    """Verilator's message for a failed assertion in the form of the top-level
    FAIL line, "design assertion NAME failed (PATH)", or None for any other line."""
    found = VERILATOR_ASSERTION.search(line)
    if not found:
        return None
    path = found.group(1)
    return f"design assertion {path.rsplit('.', 1)[-1]} failed ({path})"


def judge(known, test, seed, failure_line):
    """Returns ('KNOWN', reason) when the list excuses this failure, else
    ('FAIL', note), the note telling what a listed run was excused for."""
    entry = known.get((test, seed), known.get((test, None)))
    if entry is None:
        return "FAIL", ""
    if entry.failure in failure_line:
        return "KNOWN", entry.reason
    return "FAIL", f'listed only for "{entry.failure}": {entry.reason}'


def pass_note(known, test, seed):
    """How a passing run that the list excuses is marked, or ''."""
    if (test, seed) in known:
        return "listed as a known issue for this seed, can be removed"
    if (test, None) in known:
        return "listed as a known issue for every seed"
    return ""
