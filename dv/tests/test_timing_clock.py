import numpy as np
import pytest

from dsc_model import channel as ch

P = 16


def quantized_record(clock, start, count, shift=0):
    begin = clock.offset + start * P - shift
    codes = clock.codes[:, begin : begin + count * P]
    return np.clip(np.floor(codes + 0.5), -128, 127).reshape(4, count, P).transpose(1, 0, 2)


def test_integer_instants_give_the_record():
    clock = ch.AdcClock(ch.ChannelConfig(esn0_db=20.0, guard_symbols=256), 120, P, seed=3, phase=0.0)
    words = np.array([clock.word(w) for w in range(100)])
    assert np.array_equal(words, quantized_record(clock, 0, 100))


def test_fractional_phase_matches_a_frequency_domain_delay():
    config = ch.ChannelConfig(guard_symbols=0, quantize=False, freq_offset_hz=3e9)
    clock = ch.AdcClock(config, 200, P, seed=4, phase=0.37)
    values = np.concatenate([clock.word(w) for w in range(60, 120)], axis=1)
    delayed = ch.fractional_delay_real(clock.codes, [-0.37] * 4)[:, clock.offset + 60 * P : clock.offset + 120 * P]
    error = np.sqrt(np.mean((values - delayed) ** 2))
    # a 48-tap Kaiser sinc leaves under 5e-3 LSB rms on a 32 LSB rms signal at the
    # edge of the offset range, far below the 0.29 LSB rms of the ADC rounding
    assert error < 5e-3, error


@pytest.mark.parametrize("advance", [True, False])
def test_steps_apply_after_the_latency(advance):
    clock = ch.AdcClock(ch.ChannelConfig(esn0_db=20.0, guard_symbols=256), 120, P, seed=5, phase=0.0)
    before = np.array([clock.word(w) for w in range(40)])
    for _ in range(64):
        clock.step(10, advance)
    after = np.array([clock.word(w) for w in range(40)])
    assert np.array_equal(after[:18], before[:18])
    shift = 1 if advance else -1
    assert np.array_equal(after[18:], quantized_record(clock, 18, 22, shift))


def test_clock_offset_drifts_the_instants():
    clock = ch.AdcClock(ch.ChannelConfig(guard_symbols=64), 2000, P, seed=6, ppm=20.0, phase=0.25)
    first = clock.instants(0)
    last = clock.instants(1999)
    assert first[0] == pytest.approx(0.25)
    assert last[0] - 1999 * P == pytest.approx(0.25 + 1999 * P * 20e-6)
    clock.word(1999)
    negative = ch.AdcClock(ch.ChannelConfig(guard_symbols=64), 2000, P, seed=6, ppm=-20.0, phase=0.25)
    assert negative.instants(1999)[0] - 1999 * P == pytest.approx(0.25 - 1999 * P * 20e-6)
    negative.word(0)
    negative.word(1999)


def test_random_phase_within_one_symbol():
    phases = [ch.AdcClock(ch.ChannelConfig(guard_symbols=16), 4, P, seed=s).phase for s in range(40)]
    assert min(phases) >= 0.0 and max(phases) < 2.0
    assert max(phases) - min(phases) > 1.0
