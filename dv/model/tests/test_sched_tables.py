import importlib.util
import pathlib

import pytest

from dlp_model import bg_tables, sched_tables
from sv_package import parse_localparams

ROOT = pathlib.Path(__file__).resolve().parents[3]
PKG = ROOT / "rtl" / "pkg" / "dlp_sched_pkg.sv"

spec = importlib.util.spec_from_file_location("gen_sched", ROOT / "scripts" / "gen_sched.py")
gen_sched = importlib.util.module_from_spec(spec)
spec.loader.exec_module(gen_sched)

GRAPHS = ("BG1", "BG2")
FIELDS = ("LAYER", "LSTART", "RD", "WR", "PREV", "FIRST", "LAST", "POS")


def graph_tables(name):
    return {field: getattr(sched_tables, f"SCHED_{name}_{field}") for field in FIELDS}


def layers_of(name):
    t = graph_tables(name)
    return [(t["LAYER"][k], t["RD"][t["LSTART"][k]:t["LSTART"][k + 1]],
             t["WR"][t["LSTART"][k]:t["LSTART"][k + 1]]) for k in range(len(t["LAYER"]))]


@pytest.mark.parametrize("name", GRAPHS)
def test_package_matches_model_tables(name):
    scalars, arrays = parse_localparams(PKG)
    assert scalars[f"CPI_{name}"] == getattr(sched_tables, f"CPI_{name}")
    for field in FIELDS:
        assert arrays[f"SCHED_{name}_{field}"] == getattr(sched_tables, f"SCHED_{name}_{field}"), field


@pytest.mark.parametrize("name", GRAPHS)
def test_layers_cover_rows(name):
    t = graph_tables(name)
    rows = getattr(bg_tables, f"{name}_ROWS")
    nnz = getattr(bg_tables, f"{name}_NNZ")
    start = getattr(bg_tables, f"{name}_ROW_START")
    assert sorted(t["LAYER"]) == list(range(rows))
    assert t["LSTART"][0] == 0 and t["LSTART"][-1] == nnz
    for k, row in enumerate(t["LAYER"]):
        entries = list(range(start[row], start[row + 1]))
        slots = slice(t["LSTART"][k], t["LSTART"][k + 1])
        assert sorted(t["RD"][slots]) == entries
        assert sorted(t["WR"][slots]) == entries
        for position, entry in enumerate(t["RD"][slots]):
            assert t["POS"][entry] == position


@pytest.mark.parametrize("name", GRAPHS)
def test_visit_links(name):
    t = graph_tables(name)
    col = getattr(bg_tables, f"{name}_COL")
    cols = getattr(bg_tables, f"{name}_COLS")
    for column in range(cols):
        visits = [entry for entry in t["RD"] if col[entry] == column]
        assert visits, f"column {column} never visited"
        assert t["LAST"][column] == visits[-1]
        for index, entry in enumerate(visits):
            assert t["PREV"][entry] == visits[index - 1]
            assert t["FIRST"][entry] == (1 if index == 0 else 0)


def stepped_reads(name, iterations, entries=64):
    """Cycle-by-cycle model of the read and write rules, kept apart from the generator's own.

    Returns the first read of every iteration and the read cycle of every entry in the last one.
    """
    col = getattr(bg_tables, f"{name}_COL")
    layers = layers_of(name)
    reads = [(iteration, layer, entry) for iteration in range(iterations)
             for layer, (_, order, _) in enumerate(layers) for entry in order]
    write_at = {}
    held = []
    pending = {}
    last_write = -1
    first_reads = []
    read_cycle = {}
    next_read = 0
    cycle = 0
    while next_read < len(reads):
        iteration, layer, entry = reads[next_read]
        ready = pending.get(col[entry], -1) <= cycle
        in_use = sum(1 for start, end in held
                     if start <= cycle + 3 and (end is None or end >= cycle + 3))
        if ready and in_use < entries:
            held.append([cycle + 3, None])
            write_at[(iteration, layer, entry)] = held[-1]
            if layer == 0 and entry == layers[0][1][0]:
                first_reads.append(cycle)
            read_cycle[entry] = cycle
            last_of_layer = next_read + 1 == len(reads) or reads[next_read + 1][1] != layer
            if last_of_layer:
                start = max(cycle + 5, last_write + 1)
                for position, written in enumerate(layers[layer][2]):
                    write_at[(iteration, layer, written)][1] = start + position
                    pending[col[written]] = start + position
                last_write = start + len(layers[layer][2]) - 1
            next_read += 1
        held = [slot for slot in held if slot[1] is None or slot[1] >= cycle]
        cycle += 1
    return first_reads, read_cycle


@pytest.mark.parametrize("name", GRAPHS)
@pytest.mark.parametrize("entries", (64, 19))
def test_cycle_model_agrees_with_stepped_model(name, entries, monkeypatch):
    monkeypatch.setattr(gen_sched, "V2C_ENTRIES", entries)
    graph = gen_sched.Graph(name)
    first_reads, read_cycle, _ = gen_sched.simulate(graph, layers_of(name), 4)
    assert stepped_reads(name, 4, entries) == (first_reads, read_cycle)


def test_small_v2c_buffer_stalls():
    graph = gen_sched.Graph("BG1")
    _, full, _ = gen_sched.simulate(graph, layers_of("BG1"), 2)
    _, small = stepped_reads("BG1", 2, 19)
    assert small != full


@pytest.mark.parametrize("name", GRAPHS)
def test_cpi_matches_cycle_model(name):
    graph = gen_sched.Graph(name)
    assert gen_sched.cpi(graph, layers_of(name)) == getattr(sched_tables, f"CPI_{name}")


@pytest.mark.parametrize("name", GRAPHS)
def test_cpi_target(name):
    assert getattr(sched_tables, f"CPI_{name}") <= gen_sched.CPI_TARGET[name]
