#!/usr/bin/env python3
"""Prove a surviving planted fault equivalent to the design with eqy.

The fault is applied to a copy of its file exactly as run_mutants.py applies it, and
eqy/<id>.eqy compares the copy with the design.
"""

import argparse
import pathlib
import subprocess
import sys

from run_mutants import locate, read_table

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ident", help="row id, e.g. M31")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=2)
    options = parser.parse_args()

    rows = [row for row in read_table() if row[0] == options.ident]
    template = HERE / "eqy" / f"{options.ident}.eqy"
    if len(rows) != 1 or not template.exists():
        print(f"{options.ident}: no single row or no eqy/{template.name}")
        return 1
    ident, unit, file, anchor, klass, operator, old, new, test = rows[0]

    work = pathlib.Path(options.build) / f"eqy-{ident}"
    work.mkdir(parents=True, exist_ok=True)
    lines = (ROOT / file).read_text().splitlines(keepends=True)
    number, reason = locate(lines, old, anchor)
    if number is None:
        print(f"{ident}: {reason}")
        return 1
    lines[number] = lines[number].replace(old, new, 1)
    mutant = work / pathlib.Path(file).name
    mutant.write_text("".join(lines))
    print(f"{ident}: {file} line {number + 1} mutated")

    config = template.read_text()
    for key, value in (("@RTL@", ROOT / "rtl"), ("@EQY@", HERE / "eqy"), ("@MUTANT@", mutant)):
        config = config.replace(key, str(value))
    (work / f"{ident}.eqy").write_text(config)

    result = subprocess.run(["eqy", "-f", "-j", str(options.jobs), f"{ident}.eqy"], cwd=work,
                            capture_output=True, text=True)
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
    for text in result.stdout.splitlines():
        if "Failed to prove" in text or "Successfully proved designs" in text:
            print(text)
    print(f"{ident}: {'equivalent' if proved else 'not proved'} (log in {work / 'eqy.log'})")
    return 0 if proved else 1


if __name__ == "__main__":
    sys.exit(main())
