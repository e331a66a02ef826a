from dataclasses import dataclass

import numpy as np

from . import cnode
from .tables import GENERATED, NATURAL, base_graph, gather_index


@dataclass
class DecodeResult:
    hard: np.ndarray
    iterations: int
    early_term: bool
    app: np.ndarray


def decode_batch(app_load, bg, z, cap, max_it, offset, order=GENERATED):
    """Layered offset min-sum decode of a batch of code blocks, shape (frames, Ncols, Z).

    Every frame follows the single-block rules exactly. A frame that terminates
    early is frozen while the others go on.
    """
    graph = base_graph(bg)
    app_load = np.asarray(app_load, dtype=np.int64)
    frames = app_load.shape[0]
    app = app_load.reshape(frames, graph.cols * z).copy()
    layers = gather_index(bg, z, order)
    records = [None] * len(layers)
    iterations = np.zeros(frames, dtype=np.int64)
    early_term = np.zeros(frames, dtype=bool)
    active = np.ones(frames, dtype=bool)

    for iteration in range(min(cap, max_it)):
        clean = np.ones(frames, dtype=bool)
        for layer, index in enumerate(layers):
            read = np.moveaxis(app[:, index], 1, 0)
            pos = np.arange(index.shape[0])[:, None, None]
            v2c = cnode.v2c(read, records[layer], pos, iteration == 0, offset)
            record = cnode.accumulate(v2c)
            update = cnode.app_update(v2c, record, pos, offset)

            # syndrome of the values read and sign flips at write
            hard_read = read < 0
            parity = np.bitwise_xor.reduce(hard_read, axis=0).any(axis=-1)
            flips = ((update < 0) != hard_read).any(axis=(0, 2))
            clean &= ~parity & ~flips

            keep = active[None, :, None]
            app[:, index] = np.moveaxis(np.where(keep, update, read), 0, 1)
            if records[layer] is None:
                records[layer] = record
            else:
                records[layer] = cnode.C2vRecord(*(np.where(active[:, None], new, old)
                                                   for new, old in zip(record, records[layer])))
        iterations += active
        early_term |= active & clean
        active &= ~clean
        if not active.any():
            break

    hard = (app < 0).astype(np.uint8)
    return hard, iterations, early_term, app.reshape(frames, graph.cols, z)


def decode_cb(app_load, bg, z, cap, max_it, offset, order=GENERATED):
    """Decode of one code block from its APP words, shape (Ncols, Z).

    The decode runs at most min(cap, max_it) iterations; hard holds the hard
    decisions of every column.
    """
    hard, iterations, early_term, app = decode_batch(np.asarray(app_load)[None], bg, z, cap, max_it, offset, order)
    return DecodeResult(hard[0], int(iterations[0]), bool(early_term[0]), app[0])


def syndrome_ok(bits, bg, z):
    """True when the hard decisions of all columns satisfy every parity check."""
    graph = base_graph(bg)
    bits = np.asarray(bits, dtype=np.int64).reshape(graph.cols * z)
    ok = True
    for index in gather_index(bg, z, NATURAL):
        ok &= not np.any(np.bitwise_xor.reduce(bits[index], axis=0))
    return bool(ok)
