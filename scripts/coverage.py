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
COVER_SCOPE = "u_cover_chk."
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
def read_exclusions(path):
    exclusions = []
    with open(path) as table:
        for number, line in enumerate(table, 1):
            if line.startswith("#") or not line.strip():
                continue
            parts = line.split(None, 1)
            if len(parts) < 2 or len(parts[1].strip()) < 10:
                fail(f"{path}:{number}: exclusion without a reason")
            pattern, _, function = parts[0].partition(":")
            lines = None
            if function:
                lines = function_lines(pattern, function)
                if lines is None:
                    fail(f"{path}:{number}: function {function} not found in {pattern}")
            exclusions.append((parts[0], pattern, lines))
    return exclusions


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


def unit_of(path):
    name = os.path.basename(path)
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--list", default="dv/tests.list")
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
    exclusions = read_exclusions(args.exclusions)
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
    builds = {"top": (["--top-module", "tb", "-f", "rtl/tcr_sim.f", "-f", "dv/tb.f", archive, "-LDFLAGS", "-lm"],
                      "tb")}
    for unit_list in sorted(glob.glob("dv/unit/*/*.f")):
        name = os.path.basename(unit_list)[:-2]
        builds[name] = (["--top-module", f"tcr_{name}_tb", "-f", unit_list], f"tcr_{name}_tb")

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
    runs = []
    for line in open(args.list):
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if "known" in words[2:]:
            print(f"not run: {words[0]} seed {words[1]} (listed as a known failure)")
            continue
        runs.append(("top", words[0], words[1]))
    for name in builds:
        if name != "top":
            runs += [(name, name, seed) for seed in args.unit_seeds.split()]

    def run(item):
        build_name, test, seed = item
        binary = os.path.join(root, "obj", build_name, "V" + builds[build_name][1])
        stem = os.path.join(root, "runs", f"{test}.{seed}")
        command = [binary, f"+verilator+coverage+file+{stem}.dat", f"+verilator+seed+{seed}",
                   "+verilator+error+limit+20"]
        if build_name == "top":
            command += [f"+TEST={test}", f"+SEED={seed}"]
        begin = time.time()
        status = run_logged(command, stem + ".log", args.timeout)
        text = open(stem + ".log", errors="replace").read()
        if build_name == "top":
            passed = status == 0 and f"TEST {test} SEED {seed} PASSED" in text and \
                not re.search(r"^tcr_twin: ", text, re.M)
        else:
            passed = status == 0 and re.search(r": \d+ passed, 0 failed", text) is not None
        if passed and not os.path.exists(stem + ".dat"):
            return False, f"FAIL {test} seed {seed}: no coverage data"
        verdict = "PASS" if passed else "FAIL"
        return passed, f"{verdict} {test} seed {seed} ({time.time() - begin:.0f} s)" + \
            ("" if passed else f", see {stem}.log")

    failures = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for passed, message in pool.map(run, runs):
            print(message)
            failures += not passed
    if failures:
        fail(f"{failures} of {len(runs)} runs failed")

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
    if not kept:
        fail("no coverage point of the RTL in the data")
    groups = {unit: [p for p in kept if unit_of(p[1]["f"]) == unit] for unit in UNITS + ["top"]}
    groups["total"] = kept
    print(f"\n{'Unit':8} {'Lines':>16} {'':6} {'Branches':>16}")
    for unit, selected in groups.items():
        if not selected:
            continue
        dat = os.path.join(report, f"{unit}.dat")
        write_points(dat, selected)
        figures = summary(dat, os.path.join(report, f"{unit}.txt"))
        line_hit, line_total = figures["line"]
        branch_hit, branch_total = figures["branch"]
        print(f"{unit:8} {line_hit:7}/{line_total:<7} {percent(line_hit, line_total)} "
              f"{branch_hit:7}/{branch_total:<7} {percent(branch_hit, branch_total)}")
    annotate_log = os.path.join(report, "annotate.log")
    if run_logged(["verilator_coverage", "--annotate", os.path.join(report, "annotated"), "--annotate-min", "1",
                   os.path.join(report, "total.dat")], annotate_log) != 0:
        fail(f"annotation failed, see {annotate_log}")
    print(f"annotated sources in {os.path.join(report, 'annotated')}")

    # COVER POINTS
    cover = {}
    for _, fields, count in points:
        scope = fields.get("h", "")
        if fields.get("page", "").startswith("v_user") and COVER_SCOPE in scope:
            name = scope.split(COVER_SCOPE, 1)[1]
            cover[name] = cover.get(name, 0) + count
    if not cover:
        fail("no cover point of the cover checker in the data")
    hit_by = {}
    for path in data:
        test = os.path.basename(path)[:-4]
        for _, fields, count in read_points(path):
            scope = fields.get("h", "")
            if count and fields.get("page", "").startswith("v_user") and COVER_SCOPE in scope:
                hit_by.setdefault(scope.split(COVER_SCOPE, 1)[1], []).append(test)
    print(f"\n{'Cover point':40} {'Hits':>9}  Runs")
    for name in sorted(cover):
        tests = hit_by.get(name, [])
        shown = " ".join(tests[:4]) + (f" and {len(tests) - 4} more" if len(tests) > 4 else "")
        print(f"{name:40} {cover[name]:9}  {shown if cover[name] else 'MISSED'}")
    missed = sum(1 for count in cover.values() if count == 0)
    print(f"{len(cover) - missed} of {len(cover)} cover points hit, {missed} missed")
    print(f"coverage run took {time.time() - started:.0f} s with {args.jobs} jobs")


if __name__ == "__main__":
    main()
