from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from . import bg_tables

LIFTING_ODD = {1: 0, 3: 1, 5: 2, 7: 3, 9: 4, 11: 5, 13: 6, 15: 7}

# schedule orders accepted by layer_schedule
GENERATED = "generated"
NATURAL = "natural"


@dataclass(frozen=True)
class BaseGraph:
    bg: int
    rows: int
    cols: int
    nnz: int
    row: tuple
    col: tuple
    shift: tuple
    row_start: tuple


@lru_cache(maxsize=None)
def base_graph(bg):
    name = f"BG{bg}_"
    get = lambda field: getattr(bg_tables, name + field)
    return BaseGraph(bg, get("ROWS"), get("COLS"), get("NNZ"), tuple(get("ROW")), tuple(get("COL")),
                     tuple(tuple(s) for s in get("SHIFT")), tuple(get("ROW_START")))


def legal_z(z):
    return z in all_z()


def lifting_set(z):
    odd = z
    while odd % 2 == 0:
        odd //= 2
    if odd not in LIFTING_ODD or z < 2 or z > 384:
        raise ValueError(f"Z = {z} is not a lifting size")
    return LIFTING_ODD[odd]


@lru_cache(maxsize=None)
def all_z():
    return tuple(sorted(a << j for a in (2, 3, 5, 7, 9, 11, 13, 15) for j in range(8) if (a << j) <= 384))


def entry_shift(bg, entry, z):
    return base_graph(bg).shift[entry][lifting_set(z)] % z


@lru_cache(maxsize=None)
def layer_schedule(bg, order=GENERATED):
    """Layers as (row, entries in read order, entries in write order)."""
    graph = base_graph(bg)
    if order == NATURAL:
        return tuple((row, tuple(range(graph.row_start[row], graph.row_start[row + 1])),
                      tuple(range(graph.row_start[row], graph.row_start[row + 1])))
                     for row in range(graph.rows))
    if order != GENERATED:
        raise ValueError(f"unknown schedule order {order}")
    from . import sched_tables
    name = f"SCHED_BG{bg}_"
    get = lambda field: getattr(sched_tables, name + field)
    layer_row, start, reads, writes = get("LAYER"), get("LSTART"), get("RD"), get("WR")
    return tuple((layer_row[layer], tuple(reads[start[layer]:start[layer + 1]]),
                  tuple(writes[start[layer]:start[layer + 1]]))
                 for layer in range(graph.rows))


def cycles_per_iteration(bg):
    from . import sched_tables
    return getattr(sched_tables, f"CPI_BG{bg}")


@lru_cache(maxsize=None)
def gather_index(bg, z, order=GENERATED):
    """Per layer: flat APP index (column * Z + lane) read by lane i of each edge, in read order."""
    graph = base_graph(bg)
    lanes = np.arange(z)
    result = []
    for _, reads, _ in layer_schedule(bg, order):
        index = np.array([graph.col[e] * z + (lanes + entry_shift(bg, e, z)) % z for e in reads])
        result.append(index)
    return tuple(result)
