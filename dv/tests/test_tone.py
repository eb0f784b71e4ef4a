import numpy as np
import pytest

from dsc_tb.seeds import seeds

from dsc_model import channel as ch
from dsc_model import tone as tone_model
from dsc_model.chain import Schedule, Sizes
from dsc_model.frontend import FrontEnd
from dsc_model.regs import shadow_reset
from dsc_tb.runner import run
from dsc_tb.seeds import seeds

CASES = [
    "random_spectra_and_loads",
    "clamps_saturation_and_silence",
    "reset_in_traffic",
    "short_resets_and_later_sets",
    "new_epoch_at_block_zero",
]


def run_tone(p, n, seed, testcase=CASES):
    run(
        toplevel="dsc_tone",
        filelist="dsc_tone",
        test_module="tb_tone",
        build_name=f"tone_{p}_{seed}",
        parameters={"P": p, "N": n},
        extra_env={"DSC_P": str(p), "DSC_N": str(n), "DSC_SEED": str(seed)},
        testcase=testcase,
    )


@pytest.mark.parametrize("seed", seeds())
def test_tone_16(seed):
    run_tone(16, 256, seed)


@pytest.mark.slow
def test_tone_full():
    run_tone(160, 2048, 1)


# offset estimate on the model over many windows of the reset length

def window_estimates(P, N, offset_hz, esn0_db, windows, seed):
    sizes = Sizes(P, N)
    schedule = Schedule(sizes, {0: {"CD_VALUE": REACH[N] & 0x3_FFFF}})
    regs = schedule.for_block(0)
    blocks = windows << tone_model.Fields(tone_model.Sizes(P, N), regs["TONE_CTRL"], 0).avg
    config = ch.reference_channel("qpsk", esn0_db=esn0_db, cd_ps_nm=float(REACH[N]), freq_offset_hz=offset_hz)
    words = 10 * (blocks + 1)
    out = ch.generate(config, words, P, seed=seed)
    fe_x, fe_y = FrontEnd(P).run(out.adc, [regs] * words)
    tone = tone_model.ToneModel(P, N, regs["TONE_CTRL"], regs["CD_DELTA"])
    estimates, references = [], []
    reference = tone_model.FloatCentroid(tone.sizes)
    # block 0 starts before the record and is left out of every window
    rows = tone_model.block_rows(P, N, fe_x, fe_y, schedule, blocks + 1)
    for b, (forward, (x, y)) in enumerate(rows):
        record = tone.block(x, y, 0, regs["TONE_CTRL"], regs["CD_DELTA"], forward=forward)
        if b == 0:
            tone.reset(regs["TONE_CTRL"], regs["CD_DELTA"])
            continue
        reference.add(*forward, b - 1)
        if record["delta"] is not None:
            estimates.append(record["delta"])
            references.append(reference.take())
    return np.array(estimates), np.array(references)


REACH = {256: 5_300, 2048: 25_000}


def check_estimates(P, N, offset_hz, esn0_db, windows, seed):
    estimates, references = window_estimates(P, N, offset_hz, esn0_db, windows, seed)
    assert len(estimates) == windows
    bins = offset_hz * N / 64e9
    share = 1.0 / (1.0 + 2.0 / 10 ** (esn0_db / 10))
    # the design's estimate is the floating-point centroid above the same floor
    # rounded to a bin; the truncation of P' removes at most the rest of the
    # noise's pull
    sign = np.sign(bins)
    assert np.all(np.sign(estimates) == sign), estimates
    low = np.abs(references) - 0.6
    high = np.abs(references) / share + 0.6
    assert np.all((np.abs(estimates) >= low) & (np.abs(estimates) <= high)), (estimates, references)
    band = 1.1 * 32e9 * N / 64e9
    blocks = 1 << tone_model.Fields(tone_model.Sizes(P, N), shadow_reset(N)["TONE_CTRL"], 0).avg
    # the floor raises the scatter of the centroid by about 7 %, and the
    # rounding to a bin adds 1/12 bin² to its variance
    scatter = np.hypot(1.07 * band / np.sqrt(12.0 * blocks * N / 2), np.sqrt(1.0 / 12.0))
    mean = float(np.mean(estimates))
    spread = float(np.std(estimates))
    print(f"{N}-point, {offset_hz / 1e9:+.0f} GHz, {esn0_db} dB: mean {mean:.2f} bins (offset {bins:.2f}, "
          f"noise share {share * bins:.2f}), rms {spread:.2f} bins (expected {scatter:.2f})")
    assert share * abs(bins) - 1.0 <= abs(mean) <= abs(bins) + 0.5 and np.sign(mean) == np.sign(bins), mean
    assert spread <= 1.5 * scatter, (spread, scatter)


@pytest.mark.parametrize("offset", [-3e9, 3e9])
def test_estimate_scatter_reduced(offset):
    check_estimates(16, 256, offset, 20.0, 16, 31)


@pytest.mark.slow
@pytest.mark.parametrize("offset", [-3e9, 3e9])
def test_estimate_scatter_full(offset):
    check_estimates(160, 2048, offset, 14.0, 12, 37)
