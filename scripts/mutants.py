#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

draw: picks lines with shuf from the units' RTL, half from control logic,
and appends rows to the table; existing rows are never redrawn.
run: applies each active row to a copy of the tree and runs its test there.
A row is killed only when its test fails after the mutant built.
"""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

UNITS = ["itr", "eq", "det", "sync", "moddec", "rsdec", "regs",
         "retry_capture", "retry_rank", "retry_sched", "retry_engine", "retry_suspect", "retry_out",
         "retry_regs", "servo_phase", "servo_corr", "servo_bits", "servo_cordic", "servo_seq",
         "servo_pes", "servo_regs"]
# Each block builds from its own top and file list.
BUILD_TOP = {"retry": ("tcr_retry_top", "rtl/tcr_retry_sim.f"),
             "servo": ("tcr_servo_top", "rtl/tcr_servo_sim.f")}
HEADER = "id\tunit\tkind\tfile\told\tnew\ttest"
WALL_LIMIT = 900  # seconds
WAIVED = "waived: "  # a test column starting so gives the reason of a waiver
MAX_WAIVED = 2
# A row proved equivalent to the original names its proof, which make formal
# runs; it is no waiver.
EQUIVALENT = "equivalent: "

# Fault operators, tried in this order on a drawn line.
OPERATORS = [
    ("negate condition", re.compile(r"\bif \((.*)\) begin"), lambda m: f"if (!({m.group(1)})) begin"),
    ("equal to unequal", re.compile(r" == "), lambda m: " != "),
    ("unequal to equal", re.compile(r" != "), lambda m: " == "),
    ("less to less-equal", re.compile(r" < "), lambda m: " <= "),
    ("greater-equal to greater", re.compile(r" >= "), lambda m: " > "),
    ("and to or", re.compile(r" && "), lambda m: " || "),
    ("or to and", re.compile(r" \|\| "), lambda m: " && "),
    ("plus to minus", re.compile(r" \+ "), lambda m: " - "),
    ("minus to plus", re.compile(r" - "), lambda m: " + "),
    ("xor to or", re.compile(r" \^ "), lambda m: " | "),
    ("bit and to or", re.compile(r" & "), lambda m: " | "),
    ("set to clear", re.compile(r"<= 1'b1;"), lambda m: "<= 1'b0;"),
    ("clear to set", re.compile(r"<= 1'b0;"), lambda m: "<= 1'b1;"),
    ("invert assignment", re.compile(r"(<=|=) ([a-z_][a-z0-9_.\[\]]*);$"), lambda m: f"{m.group(1)} ~{m.group(2)};"),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|start|end|done|busy|count|pending|gate|abort)\b")
SKIP = re.compile(r"^\s*(//|import|localparam|parameter|input|output|logic|module|endmodule|end\b|begin\b|\)|\(|assert|`)")


def unit_of(path):
    name = os.path.basename(path)
    for unit in UNITS:
        if name == f"tcr_{unit}.sv" or name.startswith(f"tcr_{unit}_"):
            return unit
    return None


def candidates(files):
    rows = []
    for path in files:
        unit = unit_of(path)
        if unit is None:
            continue
        with open(path) as handle:
            lines = handle.read().splitlines()
        counts = {}
        for text in lines:
            counts[text] = counts.get(text, 0) + 1
        for text in lines:
            if SKIP.match(text) or counts[text] != 1:
                continue
            for _name, pattern, _ in OPERATORS:
                if pattern.search(text):
                    kind = "control" if CONTROL.search(text) else "data"
                    rows.append((unit, kind, path, text))
                    break
    return rows


def mutate(text):
    for name, pattern, make in OPERATORS:
        match = pattern.search(text)
        if match:
            return text[: match.start()] + make(match) + text[match.end() :], name
    return None, None


def shuf(items, count, seed):
    if count <= 0 or not items:
        return []
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}", "-nosalt"],
                            input=b"\0" * 4096, capture_output=True, check=True).stdout
    path = "build/mutants/random-source"
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "wb") as handle:
        handle.write(source)
    text = "\n".join(str(index) for index in range(len(items))) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={path}"], input=text,
                         capture_output=True, text=True, check=True).stdout
    return [items[int(line)] for line in out.split()]


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        lines = handle.read().splitlines()
    return [dict(zip(HEADER.split("\t"), line.split("\t"))) for line in lines[1:] if line.strip()]


def write_table(path, rows):
    with open(path, "w") as handle:
        handle.write(HEADER + "\n")
        for row in rows:
            handle.write("\t".join(row[key] for key in HEADER.split("\t")) + "\n")


def draw(args):
    rows = read_table(args.table)
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [item for item in candidates(args.files) if (item[2], item[3]) not in taken]
    control = [item for item in pool if item[1] == "control"]
    data = [item for item in pool if item[1] == "data"]
    half = args.count // 2
    picked = shuf(control, half, args.seed) + shuf(data, args.count - half, args.seed + 1)
    # Rows that left the table keep their ids unused.
    last = max((int(row["id"][1:]) for row in rows), default=0)
    for unit, kind, path, text in picked:
        new, _ = mutate(text)
        last += 1
        rows.append({"id": f"M{last:02d}", "unit": unit, "kind": kind, "file": path,
                     "old": text, "new": new, "test": args.test_for.get(unit, "top")})
    write_table(args.table, rows)


def run_one(row):
    if row["test"].startswith(WAIVED):
        return row, "waived"
    if row["test"].startswith(EQUIVALENT):
        return row, "proved equivalent"
    work = os.path.abspath(os.path.join(os.environ.get("BUILD", "build"), "mutants", row["id"]))
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", ".git"))
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.read().split("\n")
    # Whole lines only, since a drawn line can also end a line indented deeper.
    hits = [number for number, line in enumerate(lines) if line == row["old"]]
    if len(hits) != 1:
        return row, "line gone"
    lines[hits[0]] = row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    # Only a compile error counts as no build; lint warnings do not.
    top, file_list = BUILD_TOP.get(row["unit"].split("_")[0], ("tcr_top", "rtl/tcr_sim.f"))
    build = subprocess.run(["slang", "-q", "--top", top, "-f", file_list], cwd=work,
                           capture_output=True)
    if build.returncode != 0:
        return row, "does not build"
    # A wall-clock time-out is no kill; the testbench's cycle watchdog is one.
    try:
        result = subprocess.run(["bash", "-c", row["test"]], cwd=work, capture_output=True,
                                env=dict(os.environ, BUILD="build", JOBS="1"), timeout=WALL_LIMIT)
    except subprocess.TimeoutExpired:
        return row, "wall-clock time-out"
    return row, "killed" if result.returncode != 0 else "SURVIVED"


def run(args):
    # Every test command reaches the simulator through SIM and SIM_OPTS from the Makefile.
    # Without them a test fails before it simulates, which would pass for a kill.
    simulator = os.environ.get("SIM", "").split()
    if not simulator or "SIM_OPTS" not in os.environ:
        sys.exit("SIM and SIM_OPTS are not set: run the mutants through make")
    if shutil.which(simulator[0]) is None:
        sys.exit(f"simulator {simulator[0]} not found")
    rows = read_table(args.table)
    active = set(args.units.split(",")) if args.units else None
    chosen = [row for row in rows if active is None or row["unit"] in active]
    waived = sum(row["test"].startswith(WAIVED) for row in rows)
    if waived > MAX_WAIVED:
        sys.exit(f"{waived} waived rows, at most {MAX_WAIVED} are allowed")
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict in pool.map(run_one, chosen):
            print(f"{row['id']} {row['unit']} {row['kind']} {row['file']}: {verdict}", flush=True)
            failed += verdict not in ("killed", "waived", "proved equivalent")
    print(f"{len(chosen) - failed} of {len(chosen)} mutants killed, proved equivalent or waived")
    sys.exit(1 if failed else 0)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--table", required=True)
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--test", action="append", default=[], help="unit=command")
    draw_parser.add_argument("files", nargs="+")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--table", required=True)
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()
    if args.command == "draw":
        args.test_for = dict(item.split("=", 1) for item in args.test)
        draw(args)
    else:
        run(args)


if __name__ == "__main__":
    main()
