#!/usr/bin/env python3
"""Run every test listed in dv/**/tests*.txt and print one summary line."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]


KNOWN_ENTRY = re.compile(r"^(\S+)\s+/(.+?)/\s+(\S.*)$")
TEST_ERROR = re.compile(r"^(?:\[\d+\] )?ERROR [^:]*: (.*)$")
TEST_FAIL = re.compile(r"^FAIL [^:]*: (.*)$")


def load_known_issues():
    # key -> (pattern, reason); a malformed entry stops the run rather than waive anything
    known = {}
    path = ROOT / "dv" / "known_issues.txt"
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = KNOWN_ENTRY.match(line)
        if not match:
            sys.exit(f"{path}:{number}: expected '<key> /<pattern>/ <reason>'")
        key, pattern, reason = match.groups()
        if key in known:
            sys.exit(f"{path}:{number}: {key} is listed twice")
        try:
            known[key] = (re.compile(pattern), reason)
        except re.error as error:
            sys.exit(f"{path}:{number}: bad pattern: {error}")
    return known


def run_errors(text, simulator_error):
    """The errors of a run: the test's ERROR lines, its FAIL line and the simulator's own errors."""
    errors, verdict = [], False
    for line in text.splitlines():
        for pattern in (TEST_ERROR, TEST_FAIL):
            match = pattern.match(line)
            if match:
                errors.append(match.group(1).strip())
                verdict |= pattern is TEST_FAIL
                break
        else:
            if simulator_error and re.search(simulator_error, line):
                errors.append(line.strip())
    return errors, verdict


def judge_failure(entry, why, log, simulator_error):
    """Whether a failed run is exactly its listed issue; returns (known, detail).

    A time-out, a run without its FAIL line and any error that the entry's pattern does not
    match in full make it a plain failure."""
    if entry is None:
        return False, why
    if "time-out" in why:
        return False, why
    text = log.read_text(errors="replace") if log.exists() else ""
    errors, verdict = run_errors(text, simulator_error)
    if why.startswith("post-check exit"):
        errors.append(why)
    elif not verdict:
        return False, f"{why}, no FAIL line"
    pattern = entry[0]
    stray = [error for error in errors if not pattern.fullmatch(error)]
    if stray:
        return False, f"{why}, not the listed failure: {stray[0][:160]}"
    return True, why


def load_tests(selection):
    tests = []
    for listing in sorted((ROOT / "dv").rglob("tests*.txt")):
        folder = listing.parent
        group = folder.name if folder.parent.name == "unit" else "top"
        for number, line in enumerate(listing.read_text().splitlines(), 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            command, _, post = line.partition("::")
            words = shlex.split(command)
            if len(words) < 3:
                sys.exit(f"{listing}:{number}: expected '<name> <top> <seed> [args]'")
            name, top, seed, *args = words
            key = f"{group}.{name}"
            if selection and not any(re.search(pattern, key) for pattern in selection):
                continue
            tests.append(dict(key=key, name=name, top=top, seed=seed, args=args,
                              post=post.strip(), filelist=folder / "files.f"))
    return tests


def expand(args):
    # Tool-specific spellings come from the make include through the environment
    result = []
    for word in args:
        if word.startswith("@random_init"):
            module = word.partition("=")[2] or "fg_top"
            spelling = os.environ.get("SIM_RANDOM_INIT")
            if not spelling:
                sys.exit("SIM_RANDOM_INIT is not set; run the tests through make")
            result += [part.replace("{module}", module) for part in shlex.split(spelling)]
        else:
            result.append(word)
    return result


def run_one(test, build, timeout):
    work = build / test["key"]
    work.mkdir(parents=True, exist_ok=True)
    log = work / "sim.log"
    command = shlex.split(os.environ["SIM_RUN"]) + [
        "-F", str(test["filelist"]),
        os.environ.get("SIM_TOP_FLAG", "--top"), test["top"],
        os.environ.get("SIM_SEED_FLAG", "--seed"), test["seed"],
    ]
    if not any(word.startswith("+TEST=") for word in test["args"]):
        command.append(f"+TEST={test['name']}")
    command += [word.replace("{seed}", test["seed"]) for word in expand(test["args"])]
    command = [w.replace("{seed}", test["seed"]) for w in command]
    start = time.time()
    try:
        with open(log, "w") as handle:
            handle.write(" ".join(shlex.quote(w) for w in command) + "\n")
            handle.flush()
            result = subprocess.run(command, cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        code = result.returncode
    except subprocess.TimeoutExpired:
        return test, False, f"wall-clock time-out after {timeout} s", time.time() - start
    text = log.read_text(errors="replace")
    if code != 0:
        return test, False, f"simulator exit {code}", time.time() - start
    names = {test["name"]} | {word[6:] for word in test["args"] if word.startswith("+TEST=")}
    pattern = "|".join(re.escape(name) for name in names)
    if re.search(rf"^FAIL ", text, re.M):
        return test, False, "FAIL line", time.time() - start
    if not re.search(rf"^PASS ({pattern})\b", text, re.M):
        return test, False, "no PASS line", time.time() - start
    if test["post"]:
        post = subprocess.run(test["post"], shell=True, cwd=work, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True,
                              env=dict(os.environ, ROOT=str(ROOT)))
        with open(log, "a") as handle:
            handle.write(post.stdout)
        if post.returncode != 0:
            return test, False, f"post-check exit {post.returncode}", time.time() - start
    return test, True, "", time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "test"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("select", nargs="*", help="regular expressions on group.name")
    options = parser.parse_args()

    known = load_known_issues()
    if known and "SIM_ERROR_LINE" not in os.environ:
        sys.exit("SIM_ERROR_LINE is not set; run the tests through make")
    tests = load_tests(options.select)
    if not tests:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1
    build = pathlib.Path(options.build)
    passed, failed, known_failed = 0, 0, 0
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        futures = [pool.submit(run_one, test, build, options.timeout) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            test, ok, why, seconds = future.result()
            entry = known.get(test["key"])
            log = build / test["key"] / "sim.log"
            if ok:
                passed += 1
                print(f"pass  {test['key']:40s} {seconds:6.1f} s", flush=True)
                if entry:
                    print(f"listed known issue passed: {test['key']}", flush=True)
                continue
            matched, detail = judge_failure(entry, why, log, os.environ["SIM_ERROR_LINE"])
            if matched:
                known_failed += 1
                print(f"known {test['key']:40s} {seconds:6.1f} s  {why} ({entry[1]})", flush=True)
            else:
                failed += 1
                print(f"FAIL  {test['key']:40s} {seconds:6.1f} s  {detail}  see {log}", flush=True)
    if known_failed:
        print(f"{known_failed} failing tests are listed known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
