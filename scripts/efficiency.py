#!/usr/bin/env python3
"""Measure the decoder cycles per iteration at every lifting size of both base graphs.

The dlp_sched unit bench decodes one noise-only code block per base graph and Z for a fixed
number of iterations and reports the longest interval between the first reads of consecutive
iterations. The target is 1.15 cycles per non-zero circulant.
"""

import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "unit" / "dlp_sched"))

import gen_vectors  # noqa: E402
from dlp_model import tables  # noqa: E402

TARGET = 1.15
ROW = re.compile(r"^\s+BG(\d)\s+(\d+)\s+(\d+)\s+(\d+)\s+(\d+)\s+([\d.]+)\s+(met|missed)\s*$")


def write_case(folder, bg, z):
    name = f"measure_bg{bg}_z{z}"
    rng = np.random.default_rng(1000 * bg + z)
    case = gen_vectors.Case(name, bg, z, gen_vectors.MEASURE_ITERATIONS,
                            gen_vectors.MEASURE_ITERATIONS, 2, 0, None, None, rng)
    case.write(folder)
    return name


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bench", required=True, help="dlp_sched unit bench binary")
    parser.add_argument("--out", required=True, help="folder for the vectors and the log")
    parser.add_argument("--jobs", type=int, default=4, help="processes writing the vectors")
    args = parser.parse_args()
    folder = pathlib.Path(args.out)
    folder.mkdir(parents=True, exist_ok=True)

    # one measured decode per base graph and lifting size
    shapes = [(bg, z) for bg in (1, 2) for z in tables.all_z()]
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        names = list(pool.map(write_case, [folder] * len(shapes), *zip(*shapes)))
    (folder / "runs.txt").write_text("".join(f"measure 0 {name}\n" for name in names))

    log = folder / "bench.log"
    with open(log, "w") as handle:
        result = subprocess.run([args.bench, "+verilator+rand+reset+2", "+verilator+seed+1",
                                 f"+vectors={folder}", "+efficiency"], cwd=ROOT, stdout=handle,
                                stderr=subprocess.STDOUT)
    text = log.read_text(errors="replace")

    rows = {}
    for line in text.splitlines():
        match = ROW.match(line)
        if match:
            bg, z, measured, package, nnz = (int(match.group(i)) for i in range(1, 6))
            rows[(bg, z)] = (measured, package, nnz)

    failures = []
    if result.returncode != 0 or "PASS efficiency" not in text:
        failures.append(f"the bench did not pass (exit {result.returncode}, log {log})")
    missing = [shape for shape in shapes if shape not in rows]
    if missing:
        failures.append(f"{len(missing)} lifting sizes without a measurement, first BG{missing[0][0]}"
                        f" Z = {missing[0][1]}")

    print("cycles per iteration at every lifting size, target 1.15 cycles per circulant")
    print("  bg    z  measured  package  nnz  per circulant")
    for (bg, z), (measured, package, nnz) in sorted(rows.items()):
        print(f"  BG{bg}  {z:3d}  {measured:8d}  {package:7d}  {nnz:3d}  {measured / nnz:13.3f}")

    print("worst per base graph")
    for bg in (1, 2):
        measured = [rows[shape] for shape in shapes if shape[0] == bg and shape in rows]
        if not measured:
            failures.append(f"BG{bg}: no measurement")
            continue
        nnz = measured[0][2]
        limit = int(TARGET * nnz)
        worst = max(cycles for cycles, _, _ in measured)
        worst_z = [z for (graph, z) in shapes if graph == bg and rows.get((graph, z), (0,))[0] == worst]
        verdict = "met" if worst <= limit else "missed"
        print(f"  BG{bg}: worst {worst} cycles per iteration, {worst / nnz:.3f} per circulant, "
              f"first at Z = {worst_z[0]} and at {len(worst_z)} of {len(measured)} sizes, "
              f"target {limit} cycles ({TARGET} x {nnz}), {verdict}")
        if worst > limit:
            failures.append(f"BG{bg}: {worst} cycles per iteration, above {limit}")

    for failure in failures:
        print(f"FAIL efficiency: {failure}")
    if failures:
        sys.exit(1)
    print(f"PASS efficiency: {len(rows)} lifting sizes measured")


if __name__ == "__main__":
    main()
