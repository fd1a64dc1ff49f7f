#!/usr/bin/env python3
"""Apply each planted fault of mutants.tsv to a copy of the tree and run its tests.

These are deliberate test bugs, applied to copies only. A fault is killed when
a test of its selection fails (a cycle watchdog counts); a build error or a
wall-clock time-out is not a kill.
"""

import argparse
import concurrent.futures
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("mutants.tsv")
WAIVED = pathlib.Path(__file__).with_name("waived.txt")
COLUMNS = ["id", "unit", "file", "anchor", "class", "operator", "old", "new", "test"]


def tracked_files():
    listing = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT,
                             capture_output=True, text=True, check=True).stdout.split()
    return [name for name in listing if not name.startswith("build/")]


def locate(lines, old, anchor):
    """Index of the row's line, or a reason why it has none.

    Without an anchor the old text must stand on exactly one line of the file. With one,
    the anchor must appear on exactly one line, and the row's line is the first line from
    there on whose text is the old text.
    """
    if not anchor:
        matches = [index for index, text in enumerate(lines) if text.strip() == old]
        if not matches:
            return None, "line gone"
        if len(matches) > 1:
            return None, f"old text on {len(matches)} lines"
        return matches[0], ""
    anchors = [index for index, text in enumerate(lines) if anchor in text]
    if len(anchors) != 1:
        return None, f"anchor on {len(anchors)} lines"
    for index in range(anchors[0], len(lines)):
        if lines[index].strip() == old:
            return index, ""
    return None, "line gone"


def read_table():
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()
            if line.strip() and not line.startswith(("#", "id\t"))]
    for row in rows:
        if len(row) != len(COLUMNS):
            sys.exit(f"{TABLE.name}: row {row[0]} has {len(row)} fields, not {len(COLUMNS)}")
    return rows


def run(row, build, timeout):
    ident, unit, file, anchor, klass, operator, old, new, test = row
    copy = build / ident
    if copy.exists():
        shutil.rmtree(copy)
    for name in tracked_files():
        target = copy / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, target)
    path = copy / file
    lines = path.read_text().splitlines(keepends=True)
    number, reason = locate(lines, old, anchor)
    if number is None:
        return ident, reason, ""
    lines[number] = lines[number].replace(old, new, 1)
    path.write_text("".join(lines))

    rtl = [str(copy / "rtl" / name) for name in (copy / "rtl" / "fg_top.f").read_text().split()]
    # Both linters of make lint must accept the copy, as they accept the product
    for command in (["verilator", "--lint-only", "-Wno-fatal", "--top-module", "fg_top"],
                    ["slang", "--top", "fg_top", "--quiet"]):
        lint = subprocess.run(command + rtl, capture_output=True, text=True)
        if lint.returncode != 0:
            return ident, "does not build", (lint.stderr + lint.stdout)[-400:]
    try:
        result = subprocess.run(["python3", "dv/scripts/run_tests.py", "--build", str(copy / "build" / "test"),
                                 "--jobs", "2", test], cwd=copy, capture_output=True, text=True,
                                timeout=timeout)
    except subprocess.TimeoutExpired:
        return ident, "time-out", ""
    killers = [l.split()[1] for l in result.stdout.splitlines() if l.startswith(("FAIL", "known"))]
    if killers:
        return ident, "killed", " ".join(killers)
    if " 0 failed" in result.stdout and " passed" in result.stdout:
        return ident, "survived", ""
    return ident, "no result", result.stdout[-400:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("units", nargs="*", help="units or row ids whose faults run; all when empty")
    options = parser.parse_args()

    rows = read_table()
    if options.units:
        rows = [row for row in rows if row[0] in options.units or row[1] in options.units]
    if not rows:
        print("no planted fault selected")
        print("0 passed, 1 failed")
        return 1
    waived = set()
    if WAIVED.exists():
        waived = {line.split()[0] for line in WAIVED.read_text().splitlines() if line.strip() and not line.startswith("#")}

    build = pathlib.Path(options.build)
    build.mkdir(parents=True, exist_ok=True)
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        for ident, status, detail in pool.map(lambda row: run(row, build, options.timeout), rows):
            good = status == "killed" or (status == "survived" and ident in waived)
            passed += good
            failed += not good
            print(f"{ident}  {status:15s} {detail}", flush=True)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
