import math
import re
from pathlib import Path

import numpy as np
import pytest

from dsc_model import cd
from dsc_model.chain import reset_values

from dsc_tb.runner import run
from dsc_tb.seeds import seeds


def run_coef(P, N, seed=1):
    run(
        toplevel="dsc_cd_coef",
        filelist="dsc_cd_coef",
        test_module="tb_coef",
        build_name=f"coef_{N}" + (f"_seed{seed}" if seed != 1 else ""),
        parameters={"P": P, "N": N},
        extra_env={"DSC_P": str(P), "DSC_N": str(N), "DSC_SEED": str(seed)},
    )


@pytest.mark.parametrize("seed", seeds())
def test_coef_reduced(seed):
    run_coef(16, 256, seed)


@pytest.mark.slow
def test_coef_full():
    run_coef(160, 2048)


# coefficient model against the formula of the receive matched filter

BAND = {2048: (463, 563, 101, 76), 256: (58, 70, 13, 12)}


def amplitude(u):
    if u <= 0.45:
        return 1.0
    if u >= 0.55:
        return 0.0
    return math.cos(5 * math.pi * (u - 0.45))


def exact_response(N, value, delta, scale):
    """A with the lane rule and ONE·A·exp(-j·2π·β·(f_k - δ)²) by bin, in natural bin order."""
    margin = 3 * N // 64
    start, end = BAND[N][:2]
    beta = value * scale * 2.0**-52
    magnitudes = np.zeros(N)
    response = np.zeros(N, dtype=complex)
    for k in range(N):
        lane = k // 8
        lane_bins = [abs(f if f < N // 2 else f - N) for f in range(8 * lane, 8 * lane + 8)]
        f = k if k < N // 2 else k - N
        if any(start - margin <= a <= end + margin for a in lane_bins):
            magnitude = amplitude(2.0 * abs(f - delta) / N)
        elif all(a < start - margin for a in lane_bins):
            magnitude = 1.0
        else:
            magnitude = 0.0
        magnitudes[k] = magnitude
        response[k] = cd.COEF_ONE * magnitude * complex(math.cos(2 * math.pi * beta * (f - delta) ** 2),
                                                   -math.sin(2 * math.pi * beta * (f - delta) ** 2))
    return magnitudes, response


@pytest.mark.parametrize("N", [256, 2048])
def test_rrc_table_and_lane_classes(N):
    start, end, entries, edge = BAND[N]
    table = cd.rrc_table(N)
    assert cd.rrc_band(N) == (start, end)
    assert np.all(table[:start] == 1024) and np.all(table[end + 1 :] == 0)
    assert np.count_nonzero((table > 0) & (table < 1024)) == entries
    assert np.count_nonzero(cd.lane_classes(N) == cd.LANE_EDGE) == edge
    for a in range(N // 2 + 1):
        assert abs(table[a] - 1024 * amplitude(2.0 * a / N)) <= 0.5


@pytest.mark.parametrize("N", [256, 2048])
@pytest.mark.parametrize("value", [25_000, -25_000, 0])
@pytest.mark.parametrize("delta_case", ["zero", "plus_margin", "minus_five", "minus_margin", "beyond", "beyond_minus"])
def test_coefficient_model_within_formula_bound(N, value, delta_case):
    """h of every bin within the bound that the stated quantization gives.

    Per component the phase term errs from the formula by half an LSB of its
    table plus 2π·ONE times the phase error of the coefficient generator
    (ONE = 256, the coefficient's 1.0), T errs from 1024·A by half an LSB of
    1024, and the product is rounded to one LSB of h, so
    |h - ONE·A·exp(-j·2π·β·(f_k - δ)²)| stays within 1.5 LSB plus the phase
    term. T = 1024 and T = 0 give h = e and h = 0 exactly.
    """
    margin = 3 * N // 64
    delta = {"zero": 0, "plus_margin": margin, "minus_five": -5, "minus_margin": -margin,
             "beyond": 2 * margin + 3, "beyond_minus": -2 * margin - 5}[delta_case]
    regs = reset_values(N)
    regs["CD_VALUE"] = value & 0x3FFFF
    regs["CD_DELTA"] = delta & 0xFFF
    scale = regs["CD_SCALE"]
    hr, hi = cd.coef_rows(N, regs)
    er, ei = cd.coef_phase_term(N, regs)
    model = cd.fft.rows_to_bins(hr + 1j * hi)
    phase_term = cd.fft.rows_to_bins(er + 1j * ei)
    magnitude, exact = exact_response(N, value, delta, scale)

    k = np.arange(N)
    f = np.where(k < N // 2, k, k - N)
    turns = 2.0**-32 * (f - delta) ** 2.0 + 9 * 2.0**-cd.PHASE_W + 2.0 ** -(cd.PSI_W + 1)
    phase_bound = 0.5 + 2 * np.pi * cd.COEF_ONE * turns
    full = magnitude == 1.0
    bound = np.where(magnitude == 0.0, 0.0, np.where(full, phase_bound, 1.0 + phase_bound))
    error = np.maximum(np.abs(model.real - exact.real), np.abs(model.imag - exact.imag))
    worst = int(np.argmax(error - bound))
    assert np.all(error <= bound), (
        f"bin {worst}: h {model[worst]}, formula {exact[worst]:.2f}, error {error[worst]:.2f}, bound {bound[worst]:.2f}"
    )
    # h = e where the formula has the full magnitude, and the phase term alone keeps its own bound
    assert np.array_equal(model[full], phase_term[full])
    unit = cd.COEF_ONE * np.exp(-2j * np.pi * value * scale * 2.0**-52 * (f - delta) ** 2.0)
    assert np.all(np.maximum(np.abs(phase_term.real - unit.real), np.abs(phase_term.imag - unit.imag)) <= phase_bound)
    if abs(delta) <= margin:
        # inside DM the lane rule equals T(|f_k - δ|) in every lane
        expected_t = cd.rrc_table(N)[np.minimum(np.abs(f - delta), N // 2)]
        assert np.array_equal(cd.fft.rows_to_bins(cd.coef_magnitude(N, regs)), expected_t)
    else:
        classes = np.repeat(cd.lane_classes(N), 8)
        assert np.all(model[classes == cd.LANE_OUTER] == 0)
        assert np.array_equal(model[classes == cd.LANE_INNER], phase_term[classes == cd.LANE_INNER])


RRC_TABLE = Path(__file__).resolve().parents[2] / "rtl" / "include" / "dsc_cd_rrc_table.vh"


def rtl_rrc_table():
    """Band limits and entries per size as the include states them; every line is accounted for."""
    text = RRC_TABLE.read_text()
    limits = {}
    for name in ("RRC_BS", "RRC_BE"):
        match = re.search(rf"localparam integer {name} = \(N == 2048\) \? (\d+) : (\d+);", text)
        assert match, f"{name} not found in {RRC_TABLE.name}"
        limits[name] = {2048: int(match.group(1)), 256: int(match.group(2))}
    entries = {}
    size = None
    for line in text.splitlines():
        if re.match(r"\s*if \(N == 2048\) begin", line):
            size = 2048
        elif re.match(r"\s*end else begin", line):
            size = 256
        match = re.match(r"\s*7'd(\d+): dsc_cd_rrc = 10'd(\d+);", line)
        if match:
            assert size is not None, line
            entries.setdefault(size, {})[int(match.group(1))] = int(match.group(2))
    return limits, entries


@pytest.mark.parametrize("N", [256, 2048])
def test_rrc_include_equals_model_formula(N):
    limits, entries = rtl_rrc_table()
    start, end = cd.rrc_band(N)
    assert (limits["RRC_BS"][N], limits["RRC_BE"][N]) == (start, end)
    table = cd.rrc_table(N)
    assert entries.get(N) == {i: int(table[start + i]) for i in range(end - start + 1)}


SINCOS_TABLE = Path(__file__).resolve().parents[2] / "rtl" / "include" / "dsc_cd_sincos.vh"


def test_sincos_include_equals_formula():
    """Entries 0 to 128 are floor(256·cos(2π·g/1024) + 0.5) and the same with sin, and nothing else."""
    entries = {}
    for line in SINCOS_TABLE.read_text().splitlines():
        match = re.match(r"\s*8'd(\d+): dsc_cd_sincos = \{9'd(\d+), 8'd(\d+)\};", line)
        if match:
            entries[int(match.group(1))] = (int(match.group(2)), int(match.group(3)))
    expected = {
        g: (math.floor(256 * math.cos(2 * math.pi * g / 1024) + 0.5), math.floor(256 * math.sin(2 * math.pi * g / 1024) + 0.5))
        for g in range(129)
    }
    assert entries == expected
    assert np.array_equal(cd.SINCOS_COS, [c for c, _ in expected.values()])
    assert np.array_equal(cd.SINCOS_SIN, [s for _, s in expected.values()])
