#!/usr/bin/env python3
"""Search the layered decoding schedule of both base graphs and write the schedule packages."""

import argparse
import heapq
import pathlib
import random
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv" / "model"))

from dlp_model import bg_tables  # noqa: E402

SV_OUT = ROOT / "rtl" / "pkg" / "dlp_sched_pkg.sv"
PY_OUT = ROOT / "dv" / "model" / "dlp_model" / "sched_tables.py"

# pipeline of the layered core, in cycles after the read issue
WRITE_AFTER_LAST_READ = 5
V2C_STAGE = 3
V2C_ENTRIES = 64
ET_DELAY = 1
SIM_ITERATIONS = 10

CPI_TARGET = {"BG1": 363, "BG2": 226}
SEED = 20240601

ENTRY_W = 9
ROW_W = 6
COL_W = 7
DEG_W = 5


class Graph:
    def __init__(self, name):
        self.name = name
        self.rows = getattr(bg_tables, f"{name}_ROWS")
        self.cols = getattr(bg_tables, f"{name}_COLS")
        self.nnz = getattr(bg_tables, f"{name}_NNZ")
        self.entry_row = getattr(bg_tables, f"{name}_ROW")
        self.entry_col = getattr(bg_tables, f"{name}_COL")
        start = getattr(bg_tables, f"{name}_ROW_START")
        self.row_entries = [list(range(start[r], start[r + 1])) for r in range(self.rows)]


def simulate(graph, layers, iterations=SIM_ITERATIONS, et_delay=None):
    """Cycle model of the layered core.

    layers: list of (row, read order, write order), entries by index.
    Returns per iteration the first read cycle and per entry the read and
    stage-5 write cycle of the last iteration.
    """
    col = graph.entry_col
    ready = {}
    held = []
    last_read = -1
    last_write = -1
    first_reads = []
    read_cycle = {}
    write_cycle = {}
    for iteration in range(iterations):
        for layer, (_, reads, writes) in enumerate(layers):
            for index, entry in enumerate(reads):
                cycle = max(last_read + 1, ready.get(col[entry], 0))

                # an entry is held from stage 3 of its read up to stage 5 of its write,
                # and every earlier read of this layer still holds its own
                while held and held[0] < cycle + V2C_STAGE:
                    heapq.heappop(held)
                while len(held) + index >= V2C_ENTRIES:
                    cycle = max(cycle, heapq.heappop(held) + 1 - V2C_STAGE)
                    while held and held[0] < cycle + V2C_STAGE:
                        heapq.heappop(held)

                if layer == 0 and index == 0:
                    first_reads.append(cycle)
                read_cycle[entry] = cycle
                last_read = cycle
            first_write = max(last_read + WRITE_AFTER_LAST_READ, last_write + 1)
            if layer == 0 and iteration > 0:
                first_write = max(first_write,
                                  last_write + (ET_DELAY if et_delay is None else et_delay))
            for position, entry in enumerate(writes):
                cycle = first_write + position
                write_cycle[entry] = cycle
                ready[col[entry]] = cycle
                heapq.heappush(held, cycle)
            last_write = first_write + len(writes) - 1
    return first_reads, read_cycle, write_cycle


def cpi(graph, layers, iterations=SIM_ITERATIONS):
    first_reads, _, _ = simulate(graph, layers, iterations)
    return max(b - a for a, b in zip(first_reads, first_reads[1:]))


def score(graph, layers):
    """CPI first, then the write lag at the end of an iteration."""
    first_reads, _, write_cycle = simulate(graph, layers)
    period = max(b - a for a, b in zip(first_reads, first_reads[1:]))
    return period, max(write_cycle.values()) - first_reads[-1]


def polish_score(graph, layers):
    """As score, but preferring schedules that keep their CPI if the termination decision
    came one cycle later."""
    period, lag = score(graph, layers)
    first_reads, _, _ = simulate(graph, layers, 4, ET_DELAY + 1)
    return period, max(b - a for a, b in zip(first_reads, first_reads[1:])), lag


def natural_layers(graph):
    return [(row, list(graph.row_entries[row]), list(graph.row_entries[row]))
            for row in range(graph.rows)]


def refine_orders(graph, order, layers=None, passes=4):
    """Reorder reads by ready time and writes by the next read of each column."""
    if layers is None:
        layers = [(row, list(graph.row_entries[row]), list(graph.row_entries[row]))
                  for row in order]
    col = graph.entry_col
    best = layers
    best_score = score(graph, layers)
    for _ in range(passes):
        _, read_cycle, write_cycle = simulate(graph, layers, 4)
        visits = {}
        for row, _, _ in layers:
            for entry in graph.row_entries[row]:
                visits.setdefault(col[entry], []).append(entry)
        next_read = {}
        for entries in visits.values():
            for index, entry in enumerate(entries):
                following = entries[(index + 1) % len(entries)]
                gap = read_cycle[following] - read_cycle[entry]
                next_read[entry] = gap if gap > 0 else gap + 10**6
        previous_write = {}
        for entries in visits.values():
            for index, entry in enumerate(entries):
                previous_write[entry] = write_cycle[entries[index - 1]] - read_cycle[entry]
        new_layers = []
        for row, reads, writes in layers:
            reads = sorted(reads, key=lambda e: (previous_write[e], reads.index(e)))
            writes = sorted(writes, key=lambda e: (next_read[e], writes.index(e)))
            new_layers.append((row, reads, writes))
        layers = new_layers
        current = score(graph, layers)
        if current < best_score:
            best, best_score = layers, current
    return best, best_score


def search_layer_order(graph, rng, steps):
    order = list(range(graph.rows))
    layers, current = refine_orders(graph, order)
    best_layers, best = layers, current
    temperature = 4.0
    for step in range(steps):
        candidate = list(order)
        move = rng.random()
        i, j = sorted(rng.sample(range(graph.rows), 2))
        if move < 0.4:
            candidate[i], candidate[j] = candidate[j], candidate[i]
        elif move < 0.8:
            candidate.insert(j, candidate.pop(i))
        else:
            candidate[i:j + 1] = reversed(candidate[i:j + 1])
        cand_layers, cand_score = refine_orders(graph, candidate)
        delta = (cand_score[0] - current[0]) + 0.01 * (cand_score[1] - current[1])
        if delta <= 0 or rng.random() < pow(2.718281828, -delta / temperature):
            order, layers, current = candidate, cand_layers, cand_score
            if current < best:
                best_layers, best = layers, current
        temperature = max(0.05, temperature * 0.999)
    return best_layers, best


def polish(graph, layers, rng, steps):
    """Swap pairs inside one read or write order while the score does not grow."""
    best = polish_score(graph, layers)
    layers = [(row, list(reads), list(writes)) for row, reads, writes in layers]
    for _ in range(steps):
        layer = rng.randrange(len(layers))
        row, reads, writes = layers[layer]
        if len(reads) < 2:
            continue
        target = reads if rng.random() < 0.5 else writes
        i, j = rng.sample(range(len(target)), 2)
        target[i], target[j] = target[j], target[i]
        current = polish_score(graph, layers)
        if current <= best:
            best = current
        else:
            target[i], target[j] = target[j], target[i]
    return layers, best


def best_rotation(graph, layers):
    """Pick the layer that starts an iteration.

    A rotation keeps the steady state and only moves the termination wait, so every one is tried.
    """
    options = [layers[start:] + layers[:start] for start in range(len(layers))]
    return min(options, key=lambda option: polish_score(graph, option))


def tables(graph, layers):
    """Derive the package tables from a schedule."""
    col = graph.entry_col
    lstart = [0]
    rd = []
    wr = []
    pos = [0] * graph.nnz
    for _, reads, writes in layers:
        rd.extend(reads)
        wr.extend(writes)
        lstart.append(len(rd))
        for position, entry in enumerate(reads):
            pos[entry] = position
    visits = {}
    for entry in rd:
        visits.setdefault(col[entry], []).append(entry)
    prev = [0] * graph.nnz
    first = [0] * graph.nnz
    last = [(1 << ENTRY_W) - 1] * graph.cols
    for column, entries in visits.items():
        for index, entry in enumerate(entries):
            prev[entry] = entries[index - 1]
        first[entries[0]] = 1
        last[column] = entries[-1]
    return {
        "LAYER": [row for row, _, _ in layers],
        "LSTART": lstart,
        "RD": rd,
        "WR": wr,
        "PREV": prev,
        "FIRST": first,
        "LAST": last,
        "POS": pos,
    }


def sv_list(values, width):
    text = [f"{width}'d{value}" for value in values]
    lines = [" " * 6 + ", ".join(text[first:first + 16]) for first in range(0, len(text), 16)]
    return ",\n".join(lines)


def write_outputs(results):
    header = "generated by scripts/gen_sched.py, do not edit"
    widths = {"LAYER": ("SCHED_ROW_W", ROW_W), "LSTART": ("SCHED_ENTRY_W", ENTRY_W),
              "RD": ("SCHED_ENTRY_W", ENTRY_W), "WR": ("SCHED_ENTRY_W", ENTRY_W),
              "PREV": ("SCHED_ENTRY_W", ENTRY_W), "FIRST": (None, 1),
              "LAST": ("SCHED_ENTRY_W", ENTRY_W), "POS": ("SCHED_DEG_W", DEG_W)}
    sv = [f"// {header}\n", "// verilog_format: off\n", "package dlp_sched_pkg;\n\n"]
    sv.append(f"  localparam int unsigned SCHED_ENTRY_W = {ENTRY_W};\n")
    sv.append(f"  localparam int unsigned SCHED_ROW_W = {ROW_W};\n")
    sv.append(f"  localparam int unsigned SCHED_DEG_W = {DEG_W};\n\n")
    sv.append("  // cycles per iteration\n")
    for name, (graph, layers, period) in results.items():
        sv.append(f"  localparam int unsigned CPI_{name} = {period};\n")
    py = [f"# {header}\n\n"]
    for name, (graph, layers, period) in results.items():
        py.append(f"CPI_{name} = {period}\n")
    for name, (graph, layers, period) in results.items():
        sizes = {"LAYER": f"{name}_ROWS", "LSTART": f"{name}_ROWS + 1", "RD": f"{name}_NNZ",
                 "WR": f"{name}_NNZ", "PREV": f"{name}_NNZ", "FIRST": f"{name}_NNZ",
                 "LAST": f"{name}_COLS", "POS": f"{name}_NNZ"}
        sv.append(f"\n  // {name.lower()}\n")
        py.append("\n")
        for field, values in tables(graph, layers).items():
            width_name, width = widths[field]
            element = "logic" if width_name is None else f"logic [{width_name}-1:0]"
            sv.append(f"  localparam {element} SCHED_{name}_{field}"
                      f"[dlp_bg_pkg::{sizes[field]}] = '{{\n")
            sv.append(sv_list(values, width) + "\n  };\n")
            py.append(f"SCHED_{name}_{field} = {values!r}\n")
    sv.append("\nendpackage\n// verilog_format: on\n")
    SV_OUT.write_text("".join(sv))
    PY_OUT.write_text("".join(py))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--natural", action="store_true")
    parser.add_argument("--steps", type=int, default=3000)
    parser.add_argument("--polish", type=int, default=20000)
    args = parser.parse_args()
    results = {}
    for name in ("BG1", "BG2"):
        graph = Graph(name)
        rng = random.Random(SEED)
        if args.natural:
            layers = natural_layers(graph)
        else:
            layers, _ = search_layer_order(graph, rng, args.steps)
            layers, _ = polish(graph, layers, rng, args.polish)
            layers = best_rotation(graph, layers)
        period = cpi(graph, layers)
        print(f"{name}: CPI {period} against {CPI_TARGET[name]}"
              f" ({graph.nnz} circulants, {period / graph.nnz:.3f} cycles each)")
        results[name] = (graph, layers, period)
    write_outputs(results)


if __name__ == "__main__":
    main()
