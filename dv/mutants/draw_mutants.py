#!/usr/bin/env python3
"""Draw one-line RTL faults with shuf and append them to mutants.tsv.

Every row is a deliberate test bug. run_mutants.py applies each to a copy of
the tree, never to the product. Rows are only ever added: a later draw skips
lines that already have a row.
"""

import argparse
import hashlib
import pathlib
import re
import subprocess
import sys

from run_mutants import locate

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("mutants.tsv")
HEADER = ("# Deliberate test bugs, applied one at a time to a copy of the tree by run_mutants.py\n"
          "id\tunit\tfile\tanchor\tclass\toperator\told\tnew\ttest\n")

# Fault operators: name, pattern, replacement
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("drop-not", r"!(?!=)\s*(?=[A-Za-z_(])", ""),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-\[])-(?![->:=])(?!\s*1\s*[:\]])", "+"),
    ("shift-dir", r"(?<!<)<<(?!<)", ">>"),
    ("ashl-to-ashr", r"<<<", ">>>"),
    ("ashr-to-lshr", r">>>", ">>"),
    ("one-to-zero", r"1'b1\b", "1'b0"),
    ("bit-and-to-or", r"(?<![&])&(?![&])", "|"),
]

# Control lines decide what happens next: conditions, state, enables
CONTROL = re.compile(r"\b(if|else|case|unique|state\w*|next\w*)\b|==|!=|&&|\|\||\?")
SKIP_START = ("localparam", "parameter", "import", "module", "input", "output", "logic", "typedef",
              "`", "assert", "cover", "assume", "property", "function", "return", "int ", "genvar",
              "for (", "end", "begin", "default", ".")


def candidates(unit, block=None):
    """Fault sites of a unit, or of one block of lines (file, first, last) in it."""
    rows = []
    for path in sorted((ROOT / "rtl").glob(f"fg_{unit}*.sv")):
        if path.name.endswith(("_if.sv", "_pkg.sv")):
            continue
        if block and path.relative_to(ROOT).as_posix() != block[0]:
            continue
        comment = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//", 1)[0]
            if comment or "/*" in code:
                comment = "*/" not in code
                continue
            stripped = code.strip()
            # Reset branches are left out: every test kills them at once
            if not stripped or stripped.startswith(SKIP_START) or "rst_n" in code:
                continue
            if block and not block[1] <= number <= block[2]:
                continue
            kind = "control" if CONTROL.search(code) else "data"
            for name, pattern, _ in OPERATORS:
                if re.search(pattern, code):
                    rows.append(f"{path.relative_to(ROOT).as_posix()}:{number}:{name}:{kind}")
    return rows


def anchor_for(lines, index):
    """Locating text for the line at index: none where its text is unique in the file, else
    the nearest line above it that is unique, provided no copy of the text lies between."""
    old = lines[index].strip()
    if sum(text.strip() == old for text in lines) == 1:
        return ""
    for above in range(index - 1, -1, -1):
        text = lines[above].strip()
        if text and sum(text in other for other in lines) == 1:
            return text if locate(lines, old, text)[0] == index else None
    return None


def shuf(items, count, seed):
    if count <= 0 or not items:
        return []
    seed_file = ROOT / "build" / "mutant-seed.bin"
    seed_file.parent.mkdir(exist_ok=True)
    # shuf reads only the first bytes of its random source for a short list, so every byte is
    # drawn from a hash of the whole seed to keep seeds with a common prefix apart
    stream = b"".join(hashlib.sha256(f"{seed}/{block}".encode()).digest() for block in range(2048))
    seed_file.write_bytes(stream)
    result = subprocess.run(["shuf", f"--random-source={seed_file}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("plan", nargs="+",
                        help="unit:control:data, e.g. satdet:3:2, or unit:control:data:file:first-last "
                             "to draw from one block of lines of that file")
    parser.add_argument("--seed", default="forging")
    options = parser.parse_args()

    if not TABLE.exists():
        TABLE.write_text(HEADER)
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()
            if line and not line.startswith(("#", "id\t"))]
    taken = {(row[2], row[3], row[6]) for row in rows}
    next_id = max((int(row[0][1:]) for row in rows), default=0) + 1

    added = []
    for item in options.plan:
        unit, control, data, *where = item.split(":")
        block = None
        if where:
            first, last = where[1].split("-")
            block = (where[0], int(first), int(last))
        pool = candidates(unit, block)
        salt = f"{unit}-{where[0]}-{where[1]}" if block else unit
        for kind, wanted in (("control", int(control)), ("data", int(data))):
            picked = 0
            for pick in shuf([c for c in pool if c.endswith(":" + kind)], 10**6, f"{options.seed}-{salt}-{kind}"):
                if picked == wanted:
                    break
                file, number, operator, _ = pick.split(":")
                lines = (ROOT / file).read_text().splitlines()
                text = lines[int(number) - 1]
                anchor = anchor_for(lines, int(number) - 1)
                if anchor is None or (file, anchor, text.strip()) in taken:
                    continue
                _, pattern, replacement = next(op for op in OPERATORS if op[0] == operator)
                new = re.sub(pattern, replacement, text, count=1)
                if new == text:
                    continue
                taken.add((file, anchor, text.strip()))
                added.append([f"M{next_id:02d}", unit, file, anchor, kind, operator, text.strip(),
                              new.strip(), f"{unit}."])
                next_id += 1
                picked += 1
    with TABLE.open("a") as handle:
        for row in added:
            handle.write("\t".join(row) + "\n")
    print(f"{len(added)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
