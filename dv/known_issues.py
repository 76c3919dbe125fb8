"""Reads a known-issue list, whose entries excuse chosen seeds of a test."""

import os

EVERY_SEED = "all"


def read_known(path):
    """Returns the entries as {(test, seed): reason}, seed None for every seed,
    and one message for each line that could not be read."""
    known, errors = {}, []
    if not os.path.exists(path):
        return known, errors
    name = os.path.basename(path)
    with open(path) as lines:
        for number, line in enumerate(lines, 1):
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            test, rest = words[0], words[1:]

            # Seeds run up to the first word that is not a number or 'all'
            seeds = []
            while rest and (rest[0].isdigit() or rest[0] == EVERY_SEED):
                seeds.append(rest.pop(0))
            reason = " ".join(rest)

            where = f"{name} line {number}"
            if not seeds:
                errors.append(f"{where}: '{test}' names no seed (give the seeds, or '{EVERY_SEED}')")
                continue
            if EVERY_SEED in seeds and len(seeds) > 1:
                errors.append(f"{where}: '{test}' gives '{EVERY_SEED}' together with seeds")
                continue
            if not reason or not reason[0].isalpha():
                errors.append(f"{where}: '{test}' gives no reason, or its reason does not begin with a letter")
                continue
            for seed in seeds:
                key = (test, None if seed == EVERY_SEED else int(seed))
                if key in known:
                    errors.append(f"{where}: '{test}' seed {seed} is listed twice")
                else:
                    known[key] = reason
    return known, errors


def excuse(known, test, seed):
    """The reason a failure of this run is allowed, or None."""
    return known.get((test, seed), known.get((test, None)))


def pass_note(known, test, seed):
    """How a passing run that the list excuses is marked, or ''."""
    if (test, seed) in known:
        return "listed as a known issue for this seed, can be removed"
    if (test, None) in known:
        return "listed as a known issue for every seed"
    return ""
