from dataclasses import dataclass

import numpy as np

from . import cnode
from .tables import GENERATED, base_graph, gather_index


@dataclass
class DecodeResult:
    hard: np.ndarray
    iterations: int
    early_term: bool
    app: np.ndarray


def decode_cb(app_load, bg, z, cap, max_it, offset, order=GENERATED):
    """Layered offset min-sum decode of one code block.

    app_load holds the loaded APP words, shape (Ncols, Z). The decode runs at most
    min(cap, max_it) iterations. hard holds the hard decisions of every column.
    """
    graph = base_graph(bg)
    app = np.asarray(app_load, dtype=np.int64).reshape(graph.cols * z).copy()
    layers = gather_index(bg, z, order)
    records = [None] * len(layers)
    iterations = 0
    early_term = False

    for iteration in range(min(cap, max_it)):
        clean = True
        for layer, index in enumerate(layers):
            read = app[index]
            pos = np.arange(index.shape[0])[:, None]
            v2c = cnode.v2c(read, records[layer], pos, iteration == 0, offset)
            record = cnode.accumulate(v2c)
            update = cnode.app_update(v2c, record, pos, offset)

            # syndrome of the values read and sign flips at write
            hard_read = read < 0
            if np.any(np.bitwise_xor.reduce(hard_read, axis=0)) or np.any((update < 0) != hard_read):
                clean = False

            app[index] = update
            records[layer] = record
        iterations += 1
        if clean:
            early_term = True
            break

    return DecodeResult((app < 0).astype(np.uint8), iterations, early_term, app.reshape(graph.cols, z))


def syndrome_ok(bits, bg, z):
    """True when the hard decisions of all columns satisfy every parity check."""
    graph = base_graph(bg)
    bits = np.asarray(bits, dtype=np.int64).reshape(graph.cols * z)
    ok = True
    for index in gather_index(bg, z, "natural"):
        ok &= not np.any(np.bitwise_xor.reduce(bits[index], axis=0))
    return bool(ok)
