#!/usr/bin/env python3
"""Draw one-line RTL faults with shuf and append them to mutants.tsv.

These are deliberate test bugs. Each row is applied to a copy of the tree by
run_mutants.py, never to the product. Rows are only ever added; a later draw
takes new lines and keeps the old rows.
"""

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("mutants.tsv")
HEADER = "id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n"

# Fault operators: name, pattern, replacement, class
OPERATORS = [
    ("eq-to-ne", r"==", "!=", "control"),
    ("ne-to-eq", r"!=", "==", "control"),
    ("and-to-or", r"&&", "||", "control"),
    ("or-to-and", r"\|\|", "&&", "control"),
    ("drop-not", r"!\s*(?=[A-Za-z_(])", "", "control"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<=", "control"),
    ("ge-to-gt", r">=", ">", "control"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-", "data"),
    ("minus-to-plus", r"(?<![-\[])-(?![->:])", "+", "data"),
    ("shift-dir", r"<<(?!<)", ">>", "data"),
    ("ashr-to-lshr", r">>>", ">>", "data"),
    ("one-to-zero", r"(?<![\w'])1'b1\b", "1'b0", "data"),
    ("bit-and-to-or", r"(?<![&])&(?![&])", "|", "data"),
]

UNITS = ["regs", "sense", "satdet", "vloop", "phase", "dpwm", "seq"]
CONTROL_WORDS = re.compile(r"\b(if|case|state|next_state|valid|enable|start|kill|run)\b|==|!=|&&|\|\|")


def candidate_lines(unit):
    rows = []
    for path in sorted((ROOT / "rtl").glob(f"fg_{unit}*.sv")):
        if path.name.endswith("_if.sv"):
            continue
        in_block_comment = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//", 1)[0]
            if "/*" in code:
                in_block_comment = True
            if in_block_comment:
                if "*/" in code:
                    in_block_comment = False
                continue
            stripped = code.strip()
            if not stripped or stripped.startswith(("localparam", "parameter", "import", "module",
                                                    "input", "output", "logic", "typedef", "`",
                                                    "assert", "cover", "assume", "property")):
                continue
            for name, pattern, replacement, kind in OPERATORS:
                if re.search(pattern, code):
                    klass = "control" if (kind == "control" or CONTROL_WORDS.search(code)) else "data"
                    rows.append((path.relative_to(ROOT).as_posix(), number, klass, name))
    return rows


def shuf(items, count, seed):
    text = "\n".join(items) + "\n"
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True).stdout
    seed_file = ROOT / "build" / "mutant-seed.bin"
    seed_file.parent.mkdir(exist_ok=True)
    seed_file.write_bytes(source)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                            input=text, capture_output=True, text=True, check=True)
    return result.stdout.split("\n")[:count]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", default=UNITS)
    parser.add_argument("--per-unit", type=int, default=0, help="0 spreads 30 over the units")
    parser.add_argument("--seed", default="fg")
    options = parser.parse_args()

    existing = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    taken = {(row.split("\t")[2], row.split("\t")[3]) for row in existing}
    next_id = len(existing) + 1
    total = 30 if not existing else 0
    per_unit = options.per_unit or max(1, round(30 / len(UNITS)))

    rows = []
    for unit in options.units:
        lines = [line for line in candidate_lines(unit) if (line[0], str(line[1])) not in taken]
        control = sorted({f"{f}:{n}:{o}" for f, n, k, o in lines if k == "control"})
        data = sorted({f"{f}:{n}:{o}" for f, n, k, o in lines if k == "data"})
        half = per_unit // 2
        picks = shuf(control, per_unit - half, f"{options.seed}-{unit}-c") + shuf(data, half, f"{options.seed}-{unit}-d")
        for pick in picks:
            if not pick:
                continue
            file, number, operator = pick.split(":")
            if (file, number) in taken:
                continue
            taken.add((file, number))
            text = (ROOT / file).read_text().splitlines()[int(number) - 1]
            name, pattern, replacement, _ = next(op for op in OPERATORS if op[0] == operator)
            new = re.sub(pattern, replacement, text, count=1)
            klass = "control" if any(f"{file}:{number}:{operator}" == c for c in control) else "data"
            rows.append([f"M{next_id:02d}", unit, file, number, klass, operator, text.strip(), new.strip(),
                         f"{unit}."])
            next_id += 1
    if not TABLE.exists():
        TABLE.write_text(HEADER)
    with TABLE.open("a") as handle:
        for row in rows:
            handle.write("\t".join(row) + "\n")
    print(f"{len(rows)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
