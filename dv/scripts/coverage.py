#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL over every test list."""

import argparse
import collections
import concurrent.futures
import hashlib
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from run_tests import ROOT, judge_failure, load_known_issues, load_tests  # noqa: E402

VERILATOR = "verilator"
VERILATOR_COVERAGE = "verilator_coverage"
BUILD_FLAGS = ["--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
               "-Wno-fatal", "-O2"]
RANDOM_RESET = "+verilator+rand+reset+2"
# An assertion report; the "Verilog $stop" line that follows a $fatal or an error is not one
SIMULATOR_ERROR = r"^(\[\d+\] )?%Error(?!.*: Verilog \$stop$)"
TARGET = 90.0
PLAN = ROOT / "doc" / "verification.rst"
WAIVERS = ROOT / "dv" / "coverage_waivers.txt"


def measured_file(path):
    name = path.name
    return (path.parent == ROOT / "rtl" and name.startswith("fg_") and name.endswith(".sv")
            and not name.endswith("_if.sv") and not name.endswith("_pkg.sv"))


# Test lists

def split_arguments(test):
    plusargs, parameters, problems = [], [], []
    for word in test["args"]:
        word = word.replace("{seed}", test["seed"])
        if word.startswith("@random_init"):
            word = RANDOM_RESET
        if word.startswith("+"):
            if word not in plusargs:
                plusargs.append(word)
        elif word.startswith("-G"):
            parameters.append(word)
        else:
            problems.append(f"argument {word!r} has no coverage build equivalent")
    if not any(word.startswith("+TEST=") for word in plusargs):
        plusargs.insert(0, f"+TEST={test['name']}")
    return plusargs, sorted(parameters), problems


def build_key(test, parameters):
    folder = test["filelist"].parent.relative_to(ROOT)
    text = f"{test['filelist']}|{test['top']}|{' '.join(parameters)}"
    digest = hashlib.sha1(text.encode()).hexdigest()[:8]
    return f"{'_'.join(folder.parts[1:]) or 'dv'}.{test['top']}.{digest}"


# Build and run

def build(key, test, parameters, folder, jobs, timeout):
    # The object folder is kept, so an unchanged bench is not compiled again
    work = folder / "build" / key
    work.mkdir(parents=True, exist_ok=True)
    log = work / "build.log"
    command = [VERILATOR, *BUILD_FLAGS, "--build-jobs", str(jobs), "-Mdir", "obj",
               "--top-module", test["top"], *parameters, "-F", str(test["filelist"])]
    start = time.time()
    if not test["filelist"].exists():
        return None, f"missing file list {test['filelist']}", 0.0
    try:
        with open(log, "w") as handle:
            handle.write(" ".join(shlex.quote(word) for word in command) + "\n")
            handle.flush()
            result = subprocess.run(command, cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
    except subprocess.TimeoutExpired:
        return None, f"build time-out after {timeout} s", time.time() - start
    binary = work / "obj" / f"V{test['top']}"
    if result.returncode != 0 or not binary.exists():
        return None, f"build failed, see {log}", time.time() - start
    return binary, "", time.time() - start


def compiled_sources(folder, keys):
    sources = set()
    for key in keys:
        for listing in (folder / "build" / key / "obj").glob("*__verFiles.dat"):
            for line in listing.read_text(errors="replace").splitlines():
                match = re.match(r'^S\s.*"([^"]+)"\s*$', line)
                if match:
                    sources.add(os.path.normpath(match.group(1)))
    return sources


def run(test, binary, plusargs, folder, timeout):
    # Same depth below the build folder as the runner's, because benches look for data files
    # relative to their run folder
    work = folder / test["key"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    log = work / "sim.log"
    command = [str(binary), f"+verilator+seed+{test['seed']}", *plusargs]
    start = time.time()
    try:
        with open(log, "w") as handle:
            handle.write(" ".join(shlex.quote(word) for word in command) + "\n")
            handle.flush()
            result = subprocess.run(command, cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, f"wall-clock time-out after {timeout} s", time.time() - start
    seconds = time.time() - start
    text = log.read_text(errors="replace")
    names = {test["name"]} | {word[6:] for word in plusargs if word.startswith("+TEST=")}
    pattern = "|".join(re.escape(name) for name in names)
    if result.returncode != 0:
        reason = re.search(r"^(FAIL .*|%Error.*|%Fatal.*)$", text, re.M)
        detail = f": {reason.group(1)[:120]}" if reason else ""
        return False, f"exit {result.returncode}{detail}", seconds
    if re.search(r"^FAIL ", text, re.M):
        return False, "FAIL line", seconds
    if not re.search(rf"^PASS ({pattern})\b", text, re.M):
        return False, "no PASS line", seconds
    if not (work / "coverage.dat").exists():
        return False, "no coverage data written", seconds
    if test["post"]:
        post = subprocess.run(test["post"], shell=True, cwd=work, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True,
                              env=dict(os.environ, ROOT=str(ROOT)))
        with open(log, "a") as handle:
            handle.write(post.stdout)
        if post.returncode != 0:
            return False, f"post-check exit {post.returncode}", seconds
    return True, "", seconds


# Coverage data

INSERT = re.compile(r'__vlCoverInsert\([^,]+,\s*first,\s*true,\s*"([^"]*)",\s*(\d+),\s*(\d+),'
                    r'\s*"([^"]*)",\s*"(v_\w+)/([^"]*)",\s*"([^"]*)",\s*"([^"]*)"')


def declared_points(folder, keys):
    # Every point a build declares, at zero, so a failing test or build never shrinks the totals
    points = []
    for key in keys:
        for source in (folder / "build" / key / "obj").glob("*.cpp"):
            text = source.read_text(errors="replace")
            if "__vlCoverInsert" not in text:
                continue
            for match in INSERT.finditer(text):
                path, line, column, hierarchy, page, module, comment, lines = match.groups()
                points.append(dict(f=path, l=line, n=column, h=hierarchy, t=page[2:],
                                   page=f"{page}/{module}", o=comment, S=lines, count=0))
    return points


def parse_points(path):
    points = []
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            name, _, value = item.partition("\x02")
            fields[name] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def spans(text):
    lines = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def load_waivers(problems):
    waivers = collections.defaultdict(list)
    if not WAIVERS.exists():
        problems.append(f"no waiver file {WAIVERS.relative_to(ROOT)}")
        return waivers
    for number, line in enumerate(WAIVERS.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        words = line.split(None, 2)
        where = f"{WAIVERS.relative_to(ROOT)}:{number}"
        if len(words) < 3 or not words[2].strip():
            problems.append(f"{where}: waiver without a reason")
            continue
        name, lines, reason = words
        match = re.fullmatch(r"(\d+)(?:-(\d+))?(?::(\w+))?", lines)
        if not match:
            problems.append(f"{where}: {lines!r} is not a line or a range")
            continue
        if not (ROOT / name).exists():
            problems.append(f"{where}: no file {name}")
            continue
        low, high = int(match.group(1)), int(match.group(2) or match.group(1))
        waivers[name].append(dict(low=low, high=high, kind=match.group(3), reason=reason,
                                  where=where))
    return waivers


def waiver_of(waivers, name, line, kind):
    # A waiver with a branch kind takes only that arm, one without every point on its lines
    for entry in waivers.get(name, []):
        if entry["low"] <= line <= entry["high"] and entry["kind"] in (None, kind):
            return entry
    return None


def summarize(points, waivers, problems):
    line_hits = collections.defaultdict(lambda: collections.defaultdict(int))
    branch_hits = collections.defaultdict(lambda: collections.defaultdict(int))
    waived_points = collections.defaultdict(set)
    covers = collections.defaultdict(int)
    used = collections.defaultdict(int)
    waived_runs = collections.defaultdict(int)
    for point in points:
        kind = point.get("t")
        if kind in ("user", "covergroup"):
            if kind == "user":
                # Parameterized copies of a checker (fg_sense_checker__N1) count as one
                module = re.sub(r"__\w+$", "", point.get("page", "").partition("/")[2])
                name = f"{module}.{point.get('o', '')}"
            else:
                name = point.get("h", "")
            covers[name] += point["count"]
            continue
        if kind not in ("line", "branch"):
            continue
        path = pathlib.Path(os.path.normpath(point.get("f", "")))
        if not path.is_absolute():
            problems.append(f"coverage point with a relative file name {path}")
            continue
        if not measured_file(path):
            continue
        name = str(path.relative_to(ROOT))
        line, arm = int(point["l"]), point.get("o", "")
        key = (line, int(point.get("n", 0)), arm)

        # Waived points drop out of both figures and must never have run
        entry = waiver_of(waivers, name, line, arm if kind == "branch" else None)
        if entry:
            used[entry["where"]] += 1
            waived_points[name].add((kind, key))
            waived_runs[(entry["where"], name, line, arm)] += point["count"]
            continue
        for covered in spans(point.get("S", "")) or {line}:
            line_hits[name][covered] += point["count"]
        if kind == "branch":
            branch_hits[name][key] += point["count"]

    for (where, name, line, arm), count in sorted(waived_runs.items()):
        if count:
            problems.append(f"{where}: waived {name}:{line} {arm} ran {count} times")
    for entries in waivers.values():
        for entry in entries:
            if not used[entry["where"]]:
                problems.append(f"{entry['where']}: waiver matches no coverage point")

    table = {}
    for name in sorted(set(line_hits) | set(branch_hits)):
        lines = line_hits[name]
        branches = branch_hits[name]
        table[name] = dict(
            lines=(sum(1 for count in lines.values() if count), len(lines)),
            branches=(sum(1 for count in branches.values() if count), len(branches)),
            missed_lines=sorted(line for line, count in lines.items() if not count),
            missed_branches=sorted(key for key, count in branches.items() if not count),
            waived=len(waived_points[name]))
    return table, covers


def planned_covers(problems):
    # The cover-point table of the test plan is the list we check against
    if not PLAN.exists():
        problems.append(f"no test plan {PLAN.relative_to(ROOT)}")
        return []
    names, inside = [], False
    for line in PLAN.read_text().splitlines():
        if re.match(r"^\s*cover point\s{2,}", line):
            inside = True
            continue
        if inside:
            if not line.strip():
                break
            match = re.match(r"^\s*``([^`]+)``", line)
            if match:
                names.append(match.group(1))
    if not names:
        problems.append("the test plan lists no cover point")
    return names


def percent(pair):
    hit, total = pair
    return 100.0 * hit / total if total else 100.0


def group_lines(lines):
    ranges, start = [], None
    for index, line in enumerate(lines):
        if start is None:
            start = line
        if index + 1 == len(lines) or lines[index + 1] != line + 1:
            ranges.append(str(start) if start == line else f"{start}-{line}")
            start = None
    return ", ".join(ranges)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--jobs", type=int, default=min(8, os.cpu_count() or 2))
    parser.add_argument("--timeout", type=int, default=480, help="seconds per test")
    parser.add_argument("--build-timeout", type=int, default=1800, help="seconds per build")
    parser.add_argument("select", nargs="*", help="regular expressions on group.name")
    options = parser.parse_args()

    folder = pathlib.Path(options.build).resolve()
    folder.mkdir(parents=True, exist_ok=True)
    passed, failed = 0, 0
    # A listed known issue that fails as listed is reported, not counted, as the test runner does
    known = load_known_issues()
    tests = load_tests(options.select)
    if not tests:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1

    # One build per file list, top and parameter set
    jobs = {}
    builds = {}
    names = collections.Counter(test["key"] for test in tests)
    for test in tests:
        # A name listed more than once (another seed or build) is told apart by its seed
        if names[test["key"]] > 1:
            key = f"{test['key']}.s{test['seed']}"
            copy = 1
            while key in jobs:
                copy += 1
                key = f"{test['key']}.s{test['seed']}.{copy}"
            test = dict(test, key=key)
        plusargs, parameters, problems = split_arguments(test)
        key = build_key(test, parameters)
        jobs[test["key"]] = (test, key, plusargs, problems)
        builds.setdefault(key, (test, parameters))
    # Builds run a few at a time with two compile jobs each, so that 20 or more builds
    # of the top testbench do not share the memory at once
    parallel_builds = max(1, min(len(builds), options.jobs // 2))
    threads = 2

    start = time.time()
    results = {}
    with concurrent.futures.ThreadPoolExecutor(parallel_builds) as build_pool, \
            concurrent.futures.ThreadPoolExecutor(options.jobs) as test_pool:
        built = {key: build_pool.submit(build, key, test, parameters, folder, threads,
                                        options.build_timeout)
                 for key, (test, parameters) in builds.items()}

        def one(name, binary, why):
            test, key, plusargs, problems = jobs[name]
            if problems:
                return False, "; ".join(problems), 0.0
            if binary is None:
                return False, why, 0.0
            try:
                return run(test, binary, plusargs, folder, options.timeout)
            except OSError as error:
                return False, f"could not run: {error}", 0.0

        # Tests of a build start as soon as it is ready
        futures = {}
        for done in concurrent.futures.as_completed(built.values()):
            key = next(name for name, future in built.items() if future is done)
            binary, why, seconds = done.result()
            print(f"build {key:40s} {seconds:6.1f} s  {why or 'ok'}", flush=True)
            for name, job in jobs.items():
                if job[1] == key:
                    futures[test_pool.submit(one, name, binary, why)] = name

        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            ok, why, seconds = future.result()
            results[name] = ok
            entry = known.get(name)
            log = folder / name / "sim.log"
            if ok:
                passed += 1
                print(f"pass  {name:40s} {seconds:6.1f} s", flush=True)
                if entry:
                    print(f"listed known issue passed: {name}", flush=True)
                continue
            matched, detail = judge_failure(entry, why, log, SIMULATOR_ERROR)
            if matched:
                print(f"known {name:40s} {seconds:6.1f} s  {why} ({entry[1]})", flush=True)
            else:
                failed += 1
                print(f"FAIL  {name:40s} {seconds:6.1f} s  {detail}  see {log}", flush=True)
    print(f"tests done in {time.time() - start:.0f} s")

    # Merge the data of the passing tests
    data = [folder / name / "coverage.dat" for name, ok in sorted(results.items()) if ok]
    merged = folder / "merged.dat"
    problems = []
    if merged.exists():
        merged.unlink()
    if data:
        result = subprocess.run([VERILATOR_COVERAGE, "--write", str(merged),
                                 "--write-info", str(folder / "merged.info"), *map(str, data)],
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if result.returncode != 0 or not merged.exists():
            problems.append(f"merge failed: {result.stdout.strip()[-300:]}")
    else:
        problems.append("no coverage data to merge")
    points = parse_points(merged) if merged.exists() else []
    if merged.exists() and not points:
        problems.append(f"no coverage point parsed from {merged}")
    declared = declared_points(folder, builds)
    if not declared:
        problems.append("no coverage point found in the generated models")
    points += declared

    notes = []
    waivers = load_waivers(problems)
    table, covers = summarize(points, waivers, problems)

    # A file without statements (only instances and assignments) has no coverage point
    compiled = compiled_sources(folder, builds)
    for path in sorted((ROOT / "rtl").glob("fg_*.sv")):
        name = str(path.relative_to(ROOT))
        if not measured_file(path) or name in table:
            continue
        if str(path) in compiled:
            table[name] = dict(lines=(0, 0), branches=(0, 0), missed_lines=[], missed_branches=[],
                               waived=0)
            notes.append(f"{name} has no line or branch point")
        elif not options.select:
            problems.append(f"{name} is in no test build")
    table = dict(sorted(table.items()))

    # Per-file figures
    def figure(pair):
        if not pair[1]:
            return f"{'-':>13s} {'-':>6s}"
        return f"{pair[0]:6d}/{pair[1]:<6d} {percent(pair):6.1f}"

    print()
    print(f"{'file':28s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s} {'waived':>7s}")
    total_lines, total_branches = [0, 0], [0, 0]
    for name, row in table.items():
        for total, pair in ((total_lines, row["lines"]), (total_branches, row["branches"])):
            total[0] += pair[0]
            total[1] += pair[1]
        print(f"{name:28s} {figure(row['lines'])} {figure(row['branches'])} {row['waived']:7d}")
    print(f"{'total':28s} {figure(total_lines)} {figure(total_branches)}")
    for name, row in table.items():
        if row["missed_lines"]:
            print(f"missed lines    {name}: {group_lines(row['missed_lines'])}")
        if row["missed_branches"]:
            listed = ", ".join(f"{line}:{column}:{kind}" for line, column, kind
                               in row["missed_branches"])
            print(f"missed branches {name}: {listed}")

    for note in notes:
        print(f"note  {note}")

    # Cover points
    plan = planned_covers(problems)
    print()
    for name in sorted(set(covers) | set(plan)):
        state = "hit " if covers.get(name) else "MISS"
        note = "" if name in plan else "  (not in the test plan)"
        if name not in covers:
            note = "  (not found in the coverage data)"
        print(f"cover {state} {covers.get(name, 0):9d}  {name}{note}")

    # Checks
    print()
    checks = [("total line coverage", percent(total_lines) >= TARGET and total_lines[1] > 0,
               f"{percent(total_lines):.1f} % against {TARGET:.0f} %"),
              ("total branch coverage", percent(total_branches) >= TARGET and total_branches[1] > 0,
               f"{percent(total_branches):.1f} % against {TARGET:.0f} %")]
    checks += [(f"cover point {name}", covers.get(name, 0) > 0, "hit" if covers.get(name) else
                "missed" if name in covers else "not found") for name in plan]
    checks += [("coverage data", False, problem) for problem in problems]
    for label, ok, detail in checks:
        print(f"{'pass' if ok else 'FAIL':4s}  {label}: {detail}")
        passed += ok
        failed += not ok
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
