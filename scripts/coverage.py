#!/usr/bin/env python3
import argparse
import concurrent.futures
import fnmatch
import glob
import os
import re
import shutil
import subprocess
import sys
import time

UNITS = ["itr", "eq", "det", "sync", "moddec", "rsdec", "regs"]
BLOCKS = ["channel", "retry", "servo"]
COVER_CHECKERS = {"channel": "u_cover_chk", "retry": "u_retry_cover_chk", "servo": "u_servo_cover_chk"}
TARGET = 90.0
# Small C++ files keep every core of the build busy; the RS decoder testbench
# otherwise spends minutes in one file.
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "--coverage-line", "--coverage-user",
             "--output-groups", "0", "--output-split-cfuncs", "1000"]


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


def run_logged(command, log, timeout=None):
    with open(log, "w") as out:
        try:
            return subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            out.write(f"\ntimed out after {timeout} s\n")
            return -1


# POINT FILES
# A point line is C '<key>' <count>, the key being fields that each start with
# \x01 and a name, and \x02 before the value.
def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for line in data:
            if line.startswith("#") or not line.strip():
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", line)
            if not match:
                fail(f"{path}: unparsed line {line[:80]!r}")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            points.append((match.group(1), fields, int(match.group(2))))
    return points


def write_points(path, points):
    with open(path, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        for key, _, count in points:
            out.write(f"C '{key}' {count}\n")


# Instances of one module are merged into one set of points, so a line counts
# as covered when any instance or testbench reaches it.
def module_key(key):
    return "\x01".join(item for item in key.split("\x01") if not item.startswith("h\x02"))


# An entry is a file glob, or FILE:FUNCTION for the lines of one function,
# found in the source so that edits elsewhere in the file do not move it.
# An entry cover:BLOCK.POINT lists a cover point that no run can reach.
def read_exclusions(path):
    exclusions = []
    listed = {}
    with open(path) as table:
        for number, line in enumerate(table, 1):
            if line.startswith("#") or not line.strip():
                continue
            parts = line.split(None, 1)
            if len(parts) < 2 or len(parts[1].strip()) < 10:
                fail(f"{path}:{number}: exclusion without a reason")
            if parts[0].startswith("cover:"):
                block, _, name = parts[0][len("cover:"):].partition(".")
                if block not in BLOCKS or not name:
                    fail(f"{path}:{number}: cover entry is not cover:BLOCK.POINT")
                listed[(block, name)] = parts[1].strip()
                continue
            pattern, _, function = parts[0].partition(":")
            lines = None
            if function:
                lines = function_lines(pattern, function)
                if lines is None:
                    fail(f"{path}:{number}: function {function} not found in {pattern}")
            exclusions.append((parts[0], pattern, lines))
    return exclusions, listed


def function_lines(source, function):
    if not os.path.exists(source):
        return None
    text = open(source).read().split("\n")
    for first, line in enumerate(text, 1):
        if re.search(rf"\bfunction\b.*\b{re.escape(function)}\s*\(", line):
            for last in range(first, len(text) + 1):
                if re.match(r"\s*endfunction\b", text[last - 1]):
                    return range(first, last + 1)
    return None


def excluded(entry, fields):
    _, pattern, lines = entry
    if not fnmatch.fnmatch(fields["f"], pattern):
        return False
    return lines is None or int(fields.get("l", 0)) in lines


def block_of(path):
    name = os.path.basename(path)
    if name.startswith("tcr_servo_"):
        return "servo"
    return "retry" if name.startswith("tcr_retry_") or name == "tcr_tap.sv" else "channel"


def unit_of(path):
    name = os.path.basename(path)
    if block_of(path) in ("retry", "servo"):
        return name[len("tcr_"):-len(".sv")]
    for unit in UNITS:
        if name == f"tcr_{unit}.sv" or name.startswith(f"tcr_{unit}_"):
            return unit
    return "top"


def summary(dat, log):
    if run_logged(["verilator_coverage", dat], log) != 0:
        fail(f"verilator_coverage failed on {dat}, see {log}")
    text = open(log).read()
    figures = {}
    for kind in ("line", "branch"):
        match = re.search(rf"^\s*{kind}\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)", text, re.M)
        if not match:
            fail(f"no {kind} figure in {log}")
        figures[kind] = (int(match.group(2)), int(match.group(3)))
    return figures


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def cover_name(scope, block):
    parts = scope.split(".")
    checker = COVER_CHECKERS[block]
    if checker in parts[:-1]:
        return ".".join(parts[parts.index(checker) + 1:])
    return None


# A line that starts from a random state may repeat the test and seed of
# another line, so it is named apart.
def run_name(bench, test, seed, random_start):
    return f"{bench}.{test}.{seed}" + (".random" if random_start else "")


def read_list(path, bench):
    runs = []
    for number, line in enumerate(open(path), 1):
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if len(words) < 2 or not words[1].isdigit():
            fail(f"{path}:{number}: no seed")
        marks = words[2:]
        for mark in marks:
            if mark not in ("known", "random-start"):
                fail(f"{path}:{number}: unknown mark {mark}")
        if "known" in marks:
            print(f"not run: {bench} {words[0]} seed {words[1]} (listed as a known failure)")
            continue
        runs.append((bench, words[0], words[1], "random-start" in marks))
    if not runs:
        fail(f"{path} holds no test")
    return runs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--unit-seeds", default="1 2 3")
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    os.chdir(os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
    for tool in ("verilator", "verilator_coverage", os.environ.get("CC", "gcc"), "ar"):
        if shutil.which(tool) is None:
            fail(f"{tool} not found")
    root = os.path.abspath(os.path.join(args.build, "coverage"))
    for folder in ("runs", "report"):
        shutil.rmtree(os.path.join(root, folder), ignore_errors=True)
        os.makedirs(os.path.join(root, folder))
    exclusions, listed = read_exclusions(args.exclusions)
    started = time.time()

    # MODEL ARCHIVE
    model_dir = os.path.join(root, "model")
    os.makedirs(model_dir, exist_ok=True)
    objects = []
    for source in sorted(glob.glob("dv/model/*.c")):
        if source.endswith(("_selftest.c", "_check.c")):
            continue
        target = os.path.join(model_dir, os.path.basename(source)[:-2] + ".o")
        if subprocess.run([os.environ.get("CC", "gcc"), "-O2", "-c", source, "-o", target]).returncode:
            fail(f"model source {source} does not compile")
        objects.append(target)
    archive = os.path.join(model_dir, "libtcr_model.a")
    if os.path.exists(archive):
        os.remove(archive)
    if subprocess.run(["ar", "rcs", archive] + objects).returncode:
        fail("model archive not written")

    # BUILDS
    # The channel, retry, system and servo benches run their own test lists.
    # The system bench holds the channel and the retry decoder with both of
    # their cover checkers. The servo tests become one coroutine of some
    # 85,000 lines of C++, which takes the compiler minutes at -Os, so the
    # servo bench is compiled at -O0. Its runs take a few seconds each.
    model = [archive, "-LDFLAGS", "-lm"]
    builds = {
        "channel": (["--top-module", "tb", "-f", "rtl/tcr_sim.f", "-f", "dv/tb.f"] + model, "tb"),
        "retry": (["--top-module", "tb_retry", "-f", "rtl/tcr_retry_sim.f", "-f", "dv/retry.f"] + model,
                  "tb_retry"),
        "sys": (["--top-module", "tb", "-f", "rtl/tcr_sim.f", "-f", "dv/sys.f"] + model, "tb"),
        "servo": (["--top-module", "tb_servo", "-f", "rtl/tcr_servo_sim.f", "-f", "dv/servo.f",
                   "-MAKEFLAGS", "OPT_FAST=-O0"] + model, "tb_servo"),
    }
    lists = {"channel": "dv/tests.list", "retry": "dv/retry_tests.list", "sys": "dv/sys_tests.list",
             "servo": "dv/servo_tests.list"}
    unit_lists = sorted(glob.glob("dv/unit/*/*.f"))
    if not unit_lists:
        fail("no unit testbench under dv/unit")
    for unit_list in unit_lists:
        name = os.path.basename(unit_list)[:-2]
        builds["unit_" + name] = (["--top-module", f"tcr_{name}_tb", "-f", unit_list], f"tcr_{name}_tb")

    def build(name):
        options, top = builds[name]
        folder = os.path.join(root, "obj", name)
        log = os.path.join(root, f"build_{name}.log")
        os.makedirs(folder, exist_ok=True)
        command = VERILATOR + options + ["-Mdir", folder, "-j", str(args.jobs)]
        if run_logged(command, log) != 0:
            return f"Verilator build of {name} failed, see {log}"
        return None

    with concurrent.futures.ThreadPoolExecutor(len(builds)) as pool:
        for error in pool.map(build, builds):
            if error:
                fail(error)
    print(f"builds done in {time.time() - started:.0f} s")

    # RUNS
    # Long runs go first so that they do not end the regression alone.
    runs = []
    for bench, path in lists.items():
        runs += read_list(path, bench)
    for name in builds:
        if name.startswith("unit_"):
            runs += [(name, name[len("unit_"):], seed, False) for seed in args.unit_seeds.split()]
    stems = [run_name(*item) for item in runs]
    if len(set(stems)) != len(stems):
        fail("a test and seed is listed twice")
    durations = {}
    timing = os.path.join(root, "durations.txt")
    if os.path.exists(timing):
        for line in open(timing):
            words = line.split()
            if len(words) == 2:
                durations[words[0]] = float(words[1])
    runs.sort(key=lambda item: -durations.get(run_name(*item), 1e9))

    def run(item):
        bench, test, seed, random_start = item
        binary = os.path.join(root, "obj", bench, "V" + builds[bench][1])
        stem = os.path.join(root, "runs", run_name(*item))
        command = [binary, f"+verilator+coverage+file+{stem}.dat", f"+verilator+seed+{seed}",
                   "+verilator+error+limit+20"]
        if bench in lists:
            command += [f"+TEST={test}", f"+SEED={seed}"]
        if random_start:
            command += ["+verilator+rand+reset+2"]
        begin = time.time()
        status = run_logged(command, stem + ".log", args.timeout)
        took = time.time() - begin
        text = open(stem + ".log", errors="replace").read()
        if bench in lists:
            # Verilator exits 0 after an assertion's $error below its error limit.
            passed = status == 0 and re.search(rf"^TEST {re.escape(test)} SEED {seed} PASSED", text, re.M) and \
                not re.search(r"^(tcr_twin|tcr_sv_chan): ", text, re.M) and "%Error" not in text
        else:
            # A unit testbench ends with "N passed, 0 failed" or "0 errors".
            passed = status == 0 and re.search(r": \d+ passed, 0 failed|: 0 errors$", text, re.M) is not None \
                and "%Error" not in text
        if passed and not os.path.exists(stem + ".dat"):
            return False, took, f"FAIL {bench} {test} seed {seed}: no coverage data"
        verdict = "PASS" if passed else "FAIL"
        return bool(passed), took, f"{verdict} {bench} {test} seed {seed} ({took:.0f} s)" + \
            ("" if passed else f", see {stem}.log")

    failures = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(run, runs))
    for item, (passed, took, message) in zip(runs, results):
        print(message)
        failures += not passed
        durations[run_name(*item)] = took
    with open(timing, "w") as out:
        for stem, took in sorted(durations.items()):
            out.write(f"{stem} {took:.0f}\n")
    if failures:
        fail(f"{failures} of {len(runs)} runs failed")
    print(f"runs done in {time.time() - started:.0f} s")

    # MERGE
    report = os.path.join(root, "report")
    merged = os.path.join(report, "merged.dat")
    data = sorted(glob.glob(os.path.join(root, "runs", "*.dat")))
    if len(data) != len(runs):
        fail(f"{len(data)} coverage files for {len(runs)} runs")
    if run_logged(["verilator_coverage", "--write", merged] + data, os.path.join(report, "merge.log")) != 0:
        fail("verilator_coverage could not merge the runs")
    points = read_points(merged)

    # LINES AND BRANCHES OF THE RTL
    design = [(module_key(key), fields, count) for key, fields, count in points
              if fields.get("f", "").startswith("rtl/") and fields.get("page", "").startswith(("v_line", "v_branch"))]
    used = set()
    kept = []
    for key, fields, count in design:
        matched = [entry[0] for entry in exclusions if excluded(entry, fields)]
        used.update(matched)
        if not matched:
            kept.append((key, fields, count))
    for entry in exclusions:
        if entry[0] not in used:
            fail(f"exclusion {entry[0]} matches no coverage point")
    short = []
    for block in BLOCKS:
        selected_block = [p for p in kept if block_of(p[1]["f"]) == block]
        if not selected_block:
            fail(f"no coverage point of the {block} RTL in the data")
        units = sorted({unit_of(p[1]["f"]) for p in selected_block},
                       key=lambda unit: ((UNITS + [unit]).index(unit), unit))
        groups = {unit: [p for p in selected_block if unit_of(p[1]["f"]) == unit] for unit in units}
        groups["total"] = selected_block
        print(f"\n{block.capitalize() + ' unit':16} {'Lines':>16} {'':6} {'Branches':>16}")
        for unit, selected in groups.items():
            dat = os.path.join(report, f"{block}_{unit}.dat")
            write_points(dat, selected)
            figures = summary(dat, os.path.join(report, f"{block}_{unit}.txt"))
            line_hit, line_total = figures["line"]
            branch_hit, branch_total = figures["branch"]
            print(f"{unit:16} {line_hit:7}/{line_total:<7} {percent(line_hit, line_total)} "
                  f"{branch_hit:7}/{branch_total:<7} {percent(branch_hit, branch_total)}")
        for kind in ("line", "branch"):
            hit, total = figures[kind]
            if not total or 100.0 * hit < TARGET * total:
                short.append(f"{block} {kind} coverage {percent(hit, total).strip()} is below {TARGET:.0f}%")
        annotated = os.path.join(report, "annotated", block)
        os.makedirs(annotated)
        annotate_log = os.path.join(report, f"annotate_{block}.log")
        if run_logged(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1",
                       os.path.join(report, f"{block}_total.dat")], annotate_log) != 0:
            fail(f"annotation failed, see {annotate_log}")
        print(f"annotated sources in {annotated}")

    # COVER POINTS
    cover = {block: {} for block in BLOCKS}
    for _, fields, count in points:
        if not fields.get("page", "").startswith("v_user"):
            continue
        for block in BLOCKS:
            name = cover_name(fields.get("h", ""), block)
            if name:
                cover[block][name] = cover[block].get(name, 0) + count
    hit_by = {}
    for path in data:
        test = os.path.basename(path)[:-4]
        for _, fields, count in read_points(path):
            if not count or not fields.get("page", "").startswith("v_user"):
                continue
            for block in BLOCKS:
                name = cover_name(fields.get("h", ""), block)
                if name:
                    hit_by.setdefault((block, name), []).append(test)
    # A listed point is shown with its reason and fails the target once a run
    # hits it, so that the list cannot go stale.
    for block, name in listed:
        if name not in cover[block]:
            fail(f"listed cover point {block}.{name} is not in the data")
    for block in BLOCKS:
        if not cover[block]:
            fail(f"no cover point of {COVER_CHECKERS[block]} in the data")
        print(f"\n{block.capitalize() + ' cover point':40} {'Hits':>9}  Runs")
        for name in sorted(cover[block]):
            tests = hit_by.get((block, name), [])
            shown = " ".join(tests[:4]) + (f" and {len(tests) - 4} more" if len(tests) > 4 else "")
            if not cover[block][name]:
                shown = "LISTED, " + listed[(block, name)] if (block, name) in listed else "MISSED"
            print(f"{name:40} {cover[block][name]:9}  {shown}")
        missed = [name for name, count in cover[block].items() if count == 0 and (block, name) not in listed]
        unreached = [name for name, count in cover[block].items() if count == 0 and (block, name) in listed]
        stale = [name for name, count in cover[block].items() if count and (block, name) in listed]
        print(f"{len(cover[block]) - len(missed) - len(unreached)} of {len(cover[block])} {block} cover points "
              f"hit, {len(missed)} missed, {len(unreached)} listed as unreachable")
        if missed:
            short.append(f"{block} cover points missed: {' '.join(sorted(missed))}")
        if stale:
            short.append(f"{block} cover points listed as unreachable but hit: {' '.join(sorted(stale))}")
    print(f"\ncoverage run took {time.time() - started:.0f} s with {args.jobs} jobs")
    if short:
        fail("targets not met:\n  " + "\n  ".join(short))


if __name__ == "__main__":
    main()
