#!/usr/bin/env python3
# =============================================================================
# gls_constants.py : RTL package constants as a package Icarus can read
# =============================================================================

# Icarus cannot compile the constant functions of rbl_gf_pkg, so slang
# elaborates the packages and their numeric constants are written out again.

import argparse
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path

NUMBER = re.compile(r"^-?\d+$")
SIZED  = re.compile(r"^(\d+)'(s?)([bodh])([0-9a-fA-F_]+)$")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="package file to write")
    parser.add_argument("--name", required=True, help="name of the written package")
    parser.add_argument("--package", action="append", required=True, help="package to copy")
    parser.add_argument("sources", nargs="+", help="SystemVerilog sources of the packages")
    args = parser.parse_args()

    with tempfile.TemporaryDirectory() as folder:
        top = Path(folder) / "top.sv"
        top.write_text("module rbl_gls_constants_top;\nendmodule\n")
        tree = Path(folder) / "ast.json"
        result = subprocess.run(["slang", "-q", *args.sources, str(top), "--top",
                                 "rbl_gls_constants_top", "--ast-json", str(tree)],
                                capture_output=True, text=True)
        if result.returncode != 0:
            sys.exit(f"gls_constants: slang failed\n{result.stdout}{result.stderr}")
        design = json.loads(tree.read_text())["design"]

    # Packages sit in the compilation units of the design
    packages = [package for unit in design.get("members", []) for package in unit.get("members", [])
                if package.get("kind") == "Package" and package.get("name") in args.package]
    values = {}
    found = set()
    for package in packages:
        found.add(package["name"])
        for member in package.get("members", []):
            if member.get("kind") != "Parameter":
                continue
            name, value = member["name"], str(member.get("value", ""))
            sized = SIZED.match(value)
            if NUMBER.match(value):
                line = f"localparam int {name} = {value};"
            elif sized:
                signed = " signed" if sized.group(2) else ""
                line = f"localparam logic{signed} [{int(sized.group(1)) - 1}:0] {name} = {value};"
            else:
                continue
            if values.get(name, line) != line:
                sys.exit(f"gls_constants: {name} differs between the packages")
            values[name] = line

    missing = set(args.package) - found
    if missing:
        sys.exit(f"gls_constants: package {', '.join(sorted(missing))} not found")
    body = "".join(f"  {line}\n" for line in values.values())
    Path(args.out).write_text(f"package {args.name};\n{body}endpackage\n")


if __name__ == "__main__":
    main()
