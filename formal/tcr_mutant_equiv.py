#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys

HEADER = ["id", "unit", "kind", "file", "old", "new", "test"]

SCRIPT = """\
read_slang --unroll-limit=1000000 -f {gold_list} --top {top}
prep -top {top}
memory_map
rename {top} gold
design -stash gold
read_slang --unroll-limit=1000000 -f {gate_list} --top {top}
prep -top {top}
memory_map
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
"""


def read_rows(path):
    with open(path) as handle:
        lines = handle.read().splitlines()
    return {row["id"]: row for row in (dict(zip(HEADER, line.split("\t"))) for line in lines[1:] if line)}


def prove(row, build, file_list):
    work = os.path.join(build, row["id"])
    os.makedirs(work, exist_ok=True)

    # mutated copy
    with open(row["file"]) as handle:
        text = handle.read()
    lines = text.split("\n")
    hits = [number for number, line in enumerate(lines) if line == row["old"]]
    if len(hits) != 1:
        print(f"{row['id']}: line not found once in {row['file']}")
        return False
    lines[hits[0]] = row["new"]
    copy = os.path.join(work, os.path.basename(row["file"]))
    with open(copy, "w") as handle:
        handle.write("\n".join(lines))

    # file lists
    with open(file_list) as handle:
        sources = [line.strip() for line in handle if line.strip()]
    gold_list = os.path.join(work, "gold.f")
    gate_list = os.path.join(work, "gate.f")
    with open(gold_list, "w") as handle:
        handle.write("\n".join(os.path.abspath(src) for src in sources) + "\n")
    with open(gate_list, "w") as handle:
        handle.write("\n".join(os.path.abspath(copy) if src == row["file"] else os.path.abspath(src)
                               for src in sources) + "\n")

    top = os.path.splitext(os.path.basename(row["file"]))[0]
    script = os.path.join(work, "equiv.ys")
    with open(script, "w") as handle:
        handle.write(SCRIPT.format(gold_list=gold_list, gate_list=gate_list, top=top))
    log = os.path.join(work, "equiv.log")
    result = subprocess.run(["yosys", "-q", "-l", log, script], capture_output=True, text=True)
    proved = result.returncode == 0
    print(f"{row['id']} {top}: {'proved equivalent' if proved else 'not proved'}, see {log}")
    return proved


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--files", default="rtl/tcr.f")
    parser.add_argument("--build", default="build/formal/mutants")
    parser.add_argument("ids", nargs="+")
    args = parser.parse_args()
    rows = read_rows(args.table)
    missing = [name for name in args.ids if name not in rows]
    if missing:
        sys.exit(f"no such rows: {' '.join(missing)}")
    # Each block's mutants build from its own file list.
    results = [prove(rows[name], args.build,
                     "rtl/tcr_retry.f" if rows[name]["unit"].startswith("retry_") else args.files)
               for name in args.ids]
    sys.exit(0 if all(results) else 1)


if __name__ == "__main__":
    main()
