#!/usr/bin/env python3
import argparse
import math
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

TARGET_BER = 1e-3
LIMIT_DB = 0.2

POINT_LINE = re.compile(
    r"^ber_point (\d+) cdB: (\d+) data bits, (\d+) decision errors, BER \S+, (\d+) words compared with the twin, "
    r"(\d+) decisions differ$", re.M)
MARKS_LINE = re.compile(
    r"^marks found in (\d+) of (\d+) sectors, (\d+) fields with bits missed or decided twice$", re.M)
MODEL_LINE = re.compile(r"^SNR at BER 1e-03: fixed point (\S+) dB, floating point (\S+) dB", re.M)


def run_model(model, case):
    result = subprocess.run([model, case], capture_output=True, text=True)
    if result.returncode not in (0, 1):
        return None, f"model exited with status {result.returncode}: {result.stderr.strip()}"
    match = MODEL_LINE.search(result.stdout)
    if not match:
        return None, "model output has no line with the SNR at BER 1e-03"
    try:
        return (float(match.group(1)), float(match.group(2))), None
    except ValueError:
        return None, f"model SNR not a number: {match.group(0)}"


def run_point(build, seed, centi, sectors):
    plusargs = [f"+SNR_CENTI={centi}", f"+SECTORS={sectors}"]
    start = time.time()
    result = subprocess.run(["scripts/run_test.sh", "ber_point", str(seed)] + plusargs, capture_output=True,
                            text=True, env=dict(os.environ, BUILD=build))
    seconds = time.time() - start
    log = os.path.join(build, "sim", f"ber_point.{seed}.SNR_CENTI-{centi}.SECTORS-{sectors}.log")
    point = {"centi": centi, "seconds": seconds, "log": log, "verdict": result.stdout.strip()}
    if result.returncode != 0:
        point["error"] = f"test failed: {result.stdout.strip()} {result.stderr.strip()}"
        return point
    try:
        with open(log) as handle:
            text = handle.read()
    except OSError as error:
        point["error"] = f"no log: {error}"
        return point
    match = POINT_LINE.search(text)
    marks = MARKS_LINE.search(text)
    if not match or not marks or int(match.group(1)) != centi:
        point["error"] = f"result line missing in {log}"
        return point
    point.update(bits=int(match.group(2)), errors=int(match.group(3)), words=int(match.group(4)),
                 differ=int(match.group(5)), marks=int(marks.group(1)), slipped=int(marks.group(3)))
    if point["differ"] != 0:
        point["error"] = f"{point['differ']} decisions differ from the twin"
    elif point["bits"] == 0:
        point["error"] = "no data bits decided"
    return point


def crossing(snrs, bers):
    for i in range(len(snrs) - 1):
        if bers[i] >= TARGET_BER > bers[i + 1] > 0.0:
            a = math.log10(bers[i])
            b = math.log10(bers[i + 1])
            return snrs[i] + (snrs[i + 1] - snrs[i]) * (math.log10(TARGET_BER) - a) / (b - a)
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--model", required=True)
    parser.add_argument("--case", default="dv/tests/cases/zone_d20.hex")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--sectors", type=int, default=24)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("centi", type=int, nargs="+", help="SNR points in 0.01 dB")
    args = parser.parse_args()
    build = os.environ.get("BUILD", "build")
    centis = sorted(set(args.centi))
    start = time.time()

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        model_job = pool.submit(run_model, args.model, args.case)
        point_jobs = [pool.submit(run_point, build, args.seed, centi, args.sectors) for centi in centis]
        model, model_error = model_job.result()
        points = [job.result() for job in point_jobs]

    failures = []
    print(f"{'SNR dB':>7} {'data bits':>10} {'errors':>7} {'BER':>10} {'marks':>6} {'slipped':>8} {'twin words':>11} "
          f"{'run s':>6}")
    for point in points:
        if "error" in point:
            failures.append(f"{point['centi'] / 100:.2f} dB: {point['error']}")
            print(f"{point['centi'] / 100:7.2f} {'failed':>10}")
            continue
        point["ber"] = point["errors"] / point["bits"]
        print(f"{point['centi'] / 100:7.2f} {point['bits']:10d} {point['errors']:7d} {point['ber']:10.3e} "
              f"{point['marks']:3d}/{args.sectors:<2d} {point['slipped']:8d} {point['words']:11d} {point['seconds']:6.0f}")
    if model_error:
        failures.append(f"floating-point model: {model_error}")

    design = None
    if not failures:
        design = crossing([p["centi"] / 100 for p in points], [p["ber"] for p in points])
        if design is None:
            failures.append("no two points bracket BER 1e-3")

    print(f"seed {args.seed}, {args.sectors} sectors a point, zone {args.case}, {time.time() - start:.0f} s")
    if failures:
        for failure in failures:
            print(f"FAIL {failure}")
        return 1
    difference = design - model[1]
    verdict = "PASS" if abs(difference) <= LIMIT_DB else "FAIL"
    print(f"SNR at BER 1e-3: design {design:.2f} dB, floating-point model {model[1]:.2f} dB "
          f"(bit-exact model {model[0]:.2f} dB), difference {difference:+.2f} dB (limit {LIMIT_DB:.2f}): {verdict}")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
