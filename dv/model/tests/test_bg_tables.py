import pathlib

import numpy as np
import pytest
from py3gpp.nrLDPCEncode import _load_basegraph

from dlp_model import bg_tables
from sv_package import parse_localparams

ROOT = pathlib.Path(__file__).resolve().parents[3]
PKG = ROOT / "rtl" / "pkg" / "dlp_bg_pkg.sv"

GRAPHS = {"BG1": (1, 46, 68, 316), "BG2": (2, 42, 52, 197)}


@pytest.fixture(scope="module")
def pkg():
    return parse_localparams(PKG)


@pytest.mark.parametrize("name", GRAPHS)
def test_sizes(pkg, name):
    scalars, arrays = pkg
    _, rows, cols, nnz = GRAPHS[name]
    assert scalars[f"{name}_ROWS"] == rows
    assert scalars[f"{name}_COLS"] == cols
    assert scalars[f"{name}_NNZ"] == nnz
    assert len(arrays[f"{name}_ROW"]) == nnz
    assert len(arrays[f"{name}_COL"]) == nnz
    assert len(arrays[f"{name}_SHIFT"]) == nnz * 8
    assert len(arrays[f"{name}_ROW_START"]) == rows + 1
    assert len(arrays[f"{name}_ROW_DEG"]) == rows


@pytest.mark.parametrize("name", GRAPHS)
def test_entries_match_py3gpp(pkg, name):
    _, arrays = pkg
    bg, rows, cols, nnz = GRAPHS[name]
    row = arrays[f"{name}_ROW"]
    col = arrays[f"{name}_COL"]
    shift = np.array(arrays[f"{name}_SHIFT"]).reshape(nnz, 8)
    for ils in range(8):
        ref = _load_basegraph(ils, bg)
        assert ref.shape == (rows, cols)
        mat = np.full((rows, cols), -1)
        mat[row, col] = shift[:, ils]
        assert np.array_equal(mat, ref.astype(int)), f"lifting set {ils}"


@pytest.mark.parametrize("name", GRAPHS)
def test_table_order_and_rows(pkg, name):
    _, arrays = pkg
    _, rows, cols, nnz = GRAPHS[name]
    keys = list(zip(arrays[f"{name}_ROW"], arrays[f"{name}_COL"]))
    assert keys == sorted(keys)
    assert len(set(keys)) == nnz
    start = arrays[f"{name}_ROW_START"]
    deg = arrays[f"{name}_ROW_DEG"]
    assert start[0] == 0 and start[-1] == nnz
    for r in range(rows):
        assert deg[r] == start[r + 1] - start[r]
        assert all(arrays[f"{name}_ROW"][k] == r for k in range(start[r], start[r + 1]))
    assert max(deg) <= 19


@pytest.mark.parametrize("name", GRAPHS)
def test_model_tables_match_package(pkg, name):
    scalars, arrays = pkg
    for field in ("ROWS", "COLS", "NNZ"):
        assert getattr(bg_tables, f"{name}_{field}") == scalars[f"{name}_{field}"]
    for field in ("ROW", "COL", "ROW_START", "ROW_DEG"):
        assert getattr(bg_tables, f"{name}_{field}") == arrays[f"{name}_{field}"]
    flat = [value for entry in getattr(bg_tables, f"{name}_SHIFT") for value in entry]
    assert flat == arrays[f"{name}_SHIFT"]
