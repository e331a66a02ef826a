#!/usr/bin/env python3
"""Stimulus for the dlp_cnu unit bench, with expected values from dlp_model.cnode."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from dlp_model import cnode  # noqa: E402

APP_W = 10
REC_W = 40
DEG_MIN = 3
DEG_MAX = 19
OFFSET_MAX = 15

# cycles from a read at stage 3 to its record at stage 5
ACC_LATENCY = 2
RESET_CYCLES = 3


class Memory:
    """One hex file of words, one lane-packed word per line."""

    def __init__(self, lane_width):
        self.lane_width = lane_width
        self.words = []

    def add(self, lanes):
        mask = (1 << self.lane_width) - 1
        word = 0
        for lane, value in enumerate(np.asarray(lanes, dtype=np.int64).tolist()):
            word |= (value & mask) << (lane * self.lane_width)
        self.words.append(word)
        return len(self.words) - 1

    def write(self, path, lanes):
        digits = (lanes * self.lane_width + 3) // 4
        with open(path, "w") as handle:
            for word in self.words:
                handle.write(f"{word:0{digits}x}\n")


def draw_apps(rng, deg, lanes, mode):
    if mode == "uniform":
        return rng.integers(-511, 512, size=(deg, lanes))
    if mode == "extreme":
        apps = rng.integers(-511, 512, size=(deg, lanes))
        pick = rng.random(size=(deg, lanes))
        apps[pick < 0.3] = 511
        apps[(pick >= 0.3) & (pick < 0.6)] = -511
        return apps
    if mode == "tie":
        return rng.integers(-3, 4, size=(deg, lanes))
    if mode == "zero":
        return np.zeros((deg, lanes), dtype=np.int64)
    if mode == "large":
        apps = rng.integers(200, 300, size=(deg, lanes))
        return np.where(rng.random(size=(deg, lanes)) < 0.5, -apps, apps)
    if mode == "equal":
        value = rng.integers(-511, 512, size=lanes)
        signs = np.where(rng.random(size=(deg, lanes)) < 0.5, -1, 1)
        return signs * value[None, :]
    raise ValueError(mode)


def draw_record(rng, deg, lanes, consistent):
    if consistent:
        min1 = rng.integers(0, 256, size=lanes)
        min2 = np.maximum(min1, rng.integers(0, 256, size=lanes))
        small = rng.random(size=lanes) < 0.2
        min1[small] = rng.integers(0, 4, size=int(small.sum()))
        min2[small] = np.maximum(min1[small], rng.integers(0, 6, size=int(small.sum())))
        idx = rng.integers(0, deg, size=lanes)
        signs = rng.integers(0, 1 << deg, size=lanes)
    else:
        min1 = rng.integers(0, 256, size=lanes)
        min2 = rng.integers(0, 256, size=lanes)
        idx = rng.integers(0, 32, size=lanes)
        signs = rng.integers(0, 1 << DEG_MAX, size=lanes)
    return cnode.C2vRecord(min1, min2, idx, signs)


def build(args):
    rng = np.random.default_rng(args.seed)
    lanes = args.lanes
    apps = Memory(APP_W)
    v2cs = Memory(APP_W)
    news = Memory(APP_W)
    recs = Memory(REC_W)
    cycles = {}

    def slot(cycle):
        return cycles.setdefault(cycle, {})

    modes = ["uniform", "uniform", "extreme", "tie", "zero", "large", "equal"]
    new_records = {}
    read_cycle = 0
    write_free = 0
    reset_layer = args.layers // 2

    for layer in range(args.layers):
        deg = int(rng.integers(DEG_MIN, DEG_MAX + 1))
        if layer % 17 == 0:
            deg = DEG_MAX
        elif layer % 17 == 1:
            deg = DEG_MIN
        offset = int(rng.integers(0, OFFSET_MAX + 1))
        zero = bool(rng.random() < 0.3)
        mode = modes[int(rng.integers(0, len(modes)))]

        # old record: garbage in the first iteration, else drawn or taken from an earlier layer
        if zero:
            old = draw_record(rng, deg, lanes, consistent=False)
        elif deg in new_records and rng.random() < 0.4:
            old = new_records[deg]
        else:
            old = draw_record(rng, deg, lanes, consistent=rng.random() < 0.8)
        old_index = recs.add(cnode.pack_record(old))

        layer_apps = draw_apps(rng, deg, lanes, mode)
        v2c = [cnode.v2c(layer_apps[pos], old, pos, zero, offset) for pos in range(deg)]

        # a layer cut short, as a squashed iteration leaves it, or a reset after part of the
        # layer's reads with earlier writes still in flight
        if layer == reset_layer or layer % 23 == 11:
            for pos in range(int(rng.integers(1, deg))):
                app_index = apps.add(layer_apps[pos])
                slot(read_cycle).update(
                    rd=(1, int(pos == 0), 0, pos, int(zero), offset, app_index, old_index,
                        v2cs.add(v2c[pos])))
                read_cycle += 1
            if layer != reset_layer:
                continue
            reset_cycle = read_cycle
            read_cycle += RESET_CYCLES
            write_free = read_cycle

            # the reset drops every write and result still due from the layers before it
            for cycle, entry in cycles.items():
                if cycle >= reset_cycle:
                    for key in ("wr", "acc", "out"):
                        entry.pop(key, None)
            for cycle in range(reset_cycle, read_cycle):
                slot(cycle)["rst"] = 1
            continue

        rec = cnode.accumulate(v2c)
        rec_index = recs.add(cnode.pack_record(rec))
        new_records[deg] = rec
        updated = [cnode.app_update(v2c[pos], rec, pos, offset) for pos in range(deg)]

        # read phase, with the odd stall inside the layer
        if rng.random() < 0.2:
            read_cycle += int(rng.integers(1, 8))
        v2c_index = []
        for pos in range(deg):
            if rng.random() < 0.1:
                read_cycle += int(rng.integers(1, 3))
            app_index = apps.add(layer_apps[pos])
            v2c_index.append(v2cs.add(v2c[pos]))
            slot(read_cycle).update(
                rd=(1, int(pos == 0), int(pos == deg - 1), pos, int(zero), offset,
                    app_index, old_index, v2c_index[pos]))
            read_cycle += 1
        last_read = read_cycle - 1
        slot(last_read + ACC_LATENCY)["acc"] = rec_index

        # write phase in a shuffled order, overlapping the next reads
        write_cycle = max(last_read + ACC_LATENCY + int(rng.integers(0, 3)), write_free)
        for pos in rng.permutation(deg).tolist():
            if rng.random() < 0.05:
                write_cycle += 1
            new_index = news.add(updated[pos])
            slot(write_cycle)["wr"] = (1, pos, offset, rec_index, v2c_index[pos])
            slot(write_cycle + 1)["out"] = new_index
            write_cycle += 1
        write_free = write_cycle

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    apps.write(out / "app.hex", lanes)
    v2cs.write(out / "v2c.hex", lanes)
    news.write(out / "app_new.hex", lanes)
    recs.write(out / "rec.hex", lanes)

    total = max(cycles) + 3
    counts = [sum(key in entry for entry in cycles.values()) for key in ("rd", "acc", "out")]
    with open(out / "cycles.txt", "w") as handle:
        handle.write(f"{total} {len(apps.words)} {len(v2cs.words)} {len(news.words)} "
                     f"{len(recs.words)} {lanes} {counts[0]} {counts[1]} {counts[2]}\n")
        for cycle in range(total):
            entry = cycles.get(cycle, {})
            rd = entry.get("rd", (0,) * 9)
            wr = entry.get("wr", (0,) * 5)
            acc = entry.get("acc", -1)
            new = entry.get("out", -1)
            fields = [entry.get("rst", 0)] + list(rd) + list(wr)
            fields += [int(acc >= 0), max(acc, 0), int(new >= 0), max(new, 0)]
            handle.write(" ".join(str(value) for value in fields) + "\n")
    print(f"{args.layers} layers, {len(apps.words)} reads, {total} cycles in {out}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--layers", type=int, default=160)
    parser.add_argument("--lanes", type=int, default=384)
    build(parser.parse_args())


if __name__ == "__main__":
    main()
