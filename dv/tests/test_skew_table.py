import re
from pathlib import Path

import numpy as np

from dsc_model import frontend as fe_unit

TABLE = Path(__file__).resolve().parents[2] / "rtl" / "include" / "dsc_skew_table.vh"
DEFS = Path(__file__).resolve().parents[2] / "rtl" / "include" / "dsc_defs.vh"


def define(name):
    match = re.search(rf"`define {name} (\d+)", DEFS.read_text())
    assert match, f"{name} is not defined in {DEFS.name}"
    return int(match.group(1))


def rtl_table():
    taps = define("DSC_SKEW_TAPS")
    width = define("DSC_SKEW_COEF_W")
    entries = {}
    for line in TABLE.read_text().splitlines():
        match = re.match(r"\s*6'd(\d+): dsc_skew_taps = \{(.*)\};", line)
        if not match:
            continue
        fields = [f.strip() for f in match.group(2).split(",")]
        assert len(fields) == taps, line
        values = []
        for field in reversed(fields):
            bits, digits = field.split("'h")
            assert int(bits) == width, line
            value = int(digits, 16)
            values.append(value - (1 << width) if value >= 1 << (width - 1) else value)
        code = int(match.group(1))
        entries[code - 64 if code >= 32 else code] = values
    return taps, width, entries


def test_table_equals_model_formula():
    taps, width, entries = rtl_table()
    assert taps == fe_unit.SKEW_TAPS and width == fe_unit.SKEW_COEF_W
    assert sorted(entries) == list(range(-32, 32))
    for code, values in entries.items():
        assert values == list(fe_unit.SKEW_TABLE[code]), f"code {code}"


def test_unit_impulse_at_zero_and_whole_sample():
    one = 1 << fe_unit.SKEW_FRAC
    assert list(fe_unit.SKEW_TABLE[0]) == [0, 0, one, 0, 0]
    assert list(fe_unit.SKEW_TABLE[-32]) == [0, one, 0, 0, 0]


def test_taps_follow_a_delay():
    # frontend.rst bounds the response error against an exact delay of d/32 over the fit band
    k = fe_unit.skew_offsets()
    freqs = np.linspace(-fe_unit.SKEW_BAND, fe_unit.SKEW_BAND, 1101)
    basis = np.exp(-2j * np.pi * np.outer(freqs, k))
    for code in range(-32, 32):
        response = basis @ (fe_unit.SKEW_TABLE[code] / float(1 << fe_unit.SKEW_FRAC))
        error = np.max(np.abs(response - np.exp(-2j * np.pi * freqs * code / 32.0)))
        assert 20.0 * np.log10(error + 1e-30) < -29.0, f"code {code}"
