#!/usr/bin/env python3
"""Prints the parameters of one instance as slang elaborates it, for VERILOG_TOP_PARAMS."""

import json
import re
import subprocess
import sys
import tempfile


def main():
    if len(sys.argv) < 5:
        sys.exit("usage: part_params.py TOP INSTANCE_SCOPE PARAMETER... -- SLANG_ARGS...")
    top, scope = sys.argv[1], sys.argv[2]
    split = sys.argv.index("--")
    names, slang_args = sys.argv[3:split], sys.argv[split + 1:]

    with tempfile.NamedTemporaryFile(suffix=".json") as ast:
        subprocess.run(["slang", "-q", *slang_args, "--top", top, "--ast-json", ast.name,
                        "--ast-json-scope", f"{top}.{scope}"], check=True)
        instance = json.load(open(ast.name))

    # Only the instance's own parameters, not those of its submodules
    values = {}
    for member in instance.get("body", {}).get("members", []):
        if member.get("kind") == "Parameter" and member.get("name") in names:
            match = re.fullmatch(r"\d*'s?d(\d+)|(\d+)", str(member.get("value", "")))
            if not match:
                sys.exit(f"part_params: {member['name']} has value {member.get('value')!r}")
            values[member["name"]] = match.group(1) or match.group(2)

    missing = [name for name in names if name not in values]
    if missing:
        sys.exit(f"part_params: {top}.{scope} has no parameter {' '.join(missing)}")
    print(" ".join(f"{name} {values[name]}" for name in names))


if __name__ == "__main__":
    main()
