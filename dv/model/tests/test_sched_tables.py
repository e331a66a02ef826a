import importlib.util
import pathlib
import re

import pytest

from dlp_model import bg_tables, sched_tables

ROOT = pathlib.Path(__file__).resolve().parents[3]
PKG = ROOT / "rtl" / "pkg" / "dlp_sched_pkg.sv"

spec = importlib.util.spec_from_file_location("gen_sched", ROOT / "scripts" / "gen_sched.py")
gen_sched = importlib.util.module_from_spec(spec)
spec.loader.exec_module(gen_sched)

GRAPHS = ("BG1", "BG2")
FIELDS = ("LAYER", "LSTART", "RD", "WR", "PREV", "FIRST", "LAST", "POS")


def parse_pkg():
    text = PKG.read_text()
    scalars = {
        name: int(value)
        for name, value in re.findall(r"localparam int unsigned (\w+) = (\d+);", text)
    }
    arrays = {}
    for name, body in re.findall(r"localparam logic(?: \[[^\]]+\])? (\w+)\[[^=]+= '\{(.*?)\n  \};",
                                 text, re.S):
        arrays[name] = [int(value) for value in re.findall(r"\d+'d(\d+)", body)]
    return scalars, arrays


def graph_tables(name):
    return {field: getattr(sched_tables, f"SCHED_{name}_{field}") for field in FIELDS}


def layers_of(name):
    t = graph_tables(name)
    return [(t["LAYER"][k], t["RD"][t["LSTART"][k]:t["LSTART"][k + 1]],
             t["WR"][t["LSTART"][k]:t["LSTART"][k + 1]]) for k in range(len(t["LAYER"]))]


@pytest.mark.parametrize("name", GRAPHS)
def test_package_matches_model_tables(name):
    scalars, arrays = parse_pkg()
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


@pytest.mark.parametrize("name", GRAPHS)
def test_cpi_matches_cycle_model(name):
    graph = gen_sched.Graph(name)
    assert gen_sched.cpi(graph, layers_of(name)) == getattr(sched_tables, f"CPI_{name}")


@pytest.mark.parametrize("name", GRAPHS)
def test_cpi_target(name):
    assert getattr(sched_tables, f"CPI_{name}") <= gen_sched.CPI_TARGET[name]
