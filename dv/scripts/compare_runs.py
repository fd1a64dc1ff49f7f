#!/usr/bin/env python3
"""Run a finished test again with extra plusargs and compare the per-clock port digests."""

import argparse
import pathlib
import shlex
import subprocess
import sys


def read_digest(path):
    if not path.exists():
        return None
    return path.read_text().splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("digest", help="digest file that the test wrote with +PORT_DIGEST")
    parser.add_argument("--folder", default="repeat", help="run folder of the second run")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("plusargs", nargs="+", help="options added to the second run")
    options = parser.parse_args()

    # The runners write the command of the first run as the first line of sim.log
    log = pathlib.Path("sim.log")
    command = shlex.split(log.read_text(errors="replace").splitlines()[0])
    if not any(word.startswith("+PORT_DIGEST=") for word in command):
        print("compare: the first run wrote no port digest")
        return 1
    first = read_digest(pathlib.Path(options.digest))
    if not first:
        print(f"compare: no digest in {options.digest}")
        return 1

    work = pathlib.Path(options.folder)
    work.mkdir(exist_ok=True)
    digest_name = pathlib.Path(options.digest).name
    command = [word for word in command if not word.startswith("+PORT_DIGEST=")]
    command += [f"+PORT_DIGEST={digest_name}", *options.plusargs]
    with open(work / "sim.log", "w") as handle:
        handle.write(" ".join(shlex.quote(word) for word in command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=options.timeout)
        except subprocess.TimeoutExpired:
            print(f"compare: the second run timed out after {options.timeout} s")
            return 1
    text = (work / "sim.log").read_text(errors="replace")
    if result.returncode != 0 or "\nPASS " not in text:
        print(f"compare: the second run failed (exit {result.returncode}), see {work / 'sim.log'}")
        return 1

    second = read_digest(work / digest_name)
    if not second:
        print("compare: the second run wrote no digest")
        return 1
    for number, (one, two) in enumerate(zip(first, second)):
        if one != two:
            print(f"compare: the runs part at digest line {number + 1}: {one!r} against {two!r}"
                  f" with {' '.join(options.plusargs)}")
            return 1
    if len(first) != len(second):
        print(f"compare: {len(first)} clocks against {len(second)} clocks")
        return 1
    print(f"compare: {len(first)} clocks alike with {' '.join(options.plusargs)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
