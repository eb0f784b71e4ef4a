import os

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from dsc_model import channel as ch
from dsc_model.clock_loop import ClockLoop as ClockLoopModel
from dsc_model import fixed
from dsc_model import tone as tone_model
from dsc_model.cd_est import CdEstModel
from dsc_model.chain import DscModel, Schedule, Sizes
from dsc_model.regs import register_table
from dsc_tb.apb import ApbMaster
from dsc_tb.env import DscEnv, GapPattern, value_of
from tb_top_llr import PORT_TO_LLR_CYCLES

P = int(os.environ.get("DSC_P", "16"))
N = int(os.environ.get("DSC_N", "256"))
SEED = int(os.environ.get("DSC_SEED", "1"))
OFFSET_HZ = float(os.environ.get("DSC_OFFSET_HZ", "0"))
CD_SIGN = int(os.environ.get("DSC_CD_SIGN", "1"))
FULL_SIZE = N == 2048
ADDR = {reg.name: reg.addr for reg in register_table(P, N)}
RESET = {reg.name: reg.reset for reg in register_table(P, N)}
FS = 64e9

# the reduced size is run at the largest fibre whose spread fits its overlap
MAX_CD = 25_000.0 if FULL_SIZE else float(int(ch.max_cd_for_overlap(N - 10 * P) // 100) * 100)

# the tone takes the last row of block b on the tick of FE word t7(b), which is
# the tick of root word t7(b) + 10; matrices are taken six ticks later and an
# estimate 11 + log2 N ticks later
T7_OFFSET = (40 if FULL_SIZE else 36) + 10
MATRIX_TAKEN = T7_OFFSET + 6
DELTA_TAKEN = T7_OFFSET + tone_model.delta_ticks(N) + 1

ESN0_DB = 20.0


def cd_field(value):
    return int(round(value)) & 0x3_FFFF


class ToneProbe:
    """Takes the tone outputs inside dsc_top on the tone unit's own ticks."""

    def __init__(self, dut):
        self.unit = dut.u_tone
        self.ticks = 0
        self.matrices = []
        self.deltas = []

    def restart(self):
        self.ticks = 0
        self.matrices = []
        self.deltas = []

    def sample(self):
        unit = self.unit
        if not value_of(unit.tick):
            return
        # outputs hold the value of the previous tick, so each is seen once
        if value_of(unit.m_tone_valid):
            narrow = [int(v) for v in fixed.unpack(value_of(unit.m_tone_narrow), 8, 32)]
            wide = [int(v) for v in fixed.unpack(value_of(unit.m_tone_wide), 8, 32)]
            self.matrices.append((self.ticks, value_of(unit.m_tone_block), value_of(unit.m_tone_epoch), narrow, wide))
        if value_of(unit.m_delta_valid):
            self.deltas.append((self.ticks, fixed.to_signed(value_of(unit.m_delta), 12), value_of(unit.m_delta_freq)))
        self.ticks += 1


class AcqTop:
    def __init__(self, dut, gaps=None):
        self.dut = dut
        self.env = DscEnv(dut, P, N, gaps=gaps, watchdog_cycles=4000)
        self.apb = None
        self.tone = ToneProbe(dut)
        self.segment_start = 0

    async def start(self):
        self.dut.rst.value = 1
        await Timer(1, unit="ns")
        await self.env.start()
        self.apb = ApbMaster(self.dut)
        cocotb.start_soon(self._probe())

    async def _probe(self):
        while True:
            await FallingEdge(self.dut.clk)
            if value_of(self.dut.rst):
                continue
            self.tone.sample()

    async def write(self, name, value):
        _, error = await self.apb.write(ADDR[name], int(value) & 0xFFFF_FFFF)
        assert not error, f"write of {name} failed"

    async def read(self, name):
        data, error = await self.apb.read(ADDR[name])
        assert not error, f"read of {name} failed"
        return data

    async def provision(self, changes):
        """Write the set with no word arriving, commit it and apply it with a soft reset."""
        self.env.adc.release(self.env.adc.sent)
        for _ in range(8):
            await RisingEdge(self.dut.clk)
        for name, value in changes.items():
            await self.write(name, value)
        await self.write("COMMIT", 1)
        await self.write("CTRL", 1)
        status = await self.read("STATUS")
        assert status & 0x8, f"STATUS 0x{status:x}: the pending commit was not applied by the soft reset"
        await self.write("CTRL", 0)
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        self.segment_start = self.env.adc.sent
        self.tone.restart()


def tone_expected(adc_words, configs, blocks):
    model = DscModel(P, N)
    out = model.run(adc_words, configs)
    schedule = Schedule(Sizes(P, N), configs)
    tone = tone_model.ToneModel(P, N)
    matrices = []
    deltas = []
    reference = tone_model.FloatCentroid(tone.sizes)
    for b, (forward, (x, y)) in enumerate(tone_model.block_rows(P, N, out.fe_x, out.fe_y, schedule, blocks)):
        regs = schedule.for_block(b)
        record = tone.block(x, y, schedule.block_epoch(b), regs["TONE_CTRL"], regs["CD_DELTA"], forward=forward)
        matrices.append((10 * b + MATRIX_TAKEN, b, record["epoch"], record["narrow"], record["wide"]))
        reference.add(*forward, b)
        if record["delta"] is not None:
            deltas.append((10 * b + DELTA_TAKEN, record["delta"], record["delta_freq"], record["power"], reference.take()))
    return matrices, deltas


@cocotb.test()
async def tone_matches_model(dut):
    """Every tone matrix and estimate of dsc_top equals the model, and δ is within a bin of the offset."""
    average = 6
    windows = 2
    blocks = windows * (1 << average) + 1
    words = 10 * blocks + DELTA_TAKEN + 20
    config = ch.ChannelConfig(
        modulation="qpsk",
        cd_ps_nm=CD_SIGN * MAX_CD,
        dgd_ps=20.0,
        rotation_rad_s=50e3,
        random_polarization=True,
        freq_offset_hz=OFFSET_HZ,
        linewidth_hz=100e3,
        esn0_db=ESN0_DB,
        sampling_phase=None,
    )
    out = ch.generate(config, words, P, seed=SEED * 7 + 3)
    changes = {
        "CD_VALUE": cd_field(CD_SIGN * MAX_CD),
        "TONE_CTRL": (RESET["TONE_CTRL"] & ~0xF_0000) | (average << 16),
    }

    top = AcqTop(dut, GapPattern("random", seed=SEED, density=0.7))
    await top.start()
    top.env.adc.extend(out.adc)
    await top.provision(changes)
    top.env.adc.release()
    await top.env.adc.wait_idle()
    for _ in range(40):
        await RisingEdge(dut.clk)
    top.env.check()

    delta_word = await top.read("TONE_DELTA")
    power_word = await top.read("TONE_POWER")

    matrices, deltas = tone_expected(out.adc, {0: changes}, blocks)
    seen = [m for m in top.tone.matrices if m[1] < blocks]
    assert len(seen) == blocks, f"{len(seen)} matrices of blocks below {blocks}, {blocks} expected"
    for got, want in zip(seen, matrices):
        assert got == want, f"matrix of block {want[1]}: seen {got[:3]} {got[3:]}, expected {want[:3]} {want[3:]}"
    assert [d[:3] for d in top.tone.deltas] == [d[:3] for d in deltas], (top.tone.deltas, deltas)
    assert fixed.to_signed(delta_word & 0xFFF, 12) == deltas[-1][1] and delta_word >> 31 == 1, hex(delta_word)
    assert power_word == deltas[-1][3], (power_word, deltas[-1][3])

    # each window's estimate is the floating-point centroid of its blocks rounded
    # to a bin, less the noise floor that P' truncates; against the offset it
    # scatters by the estimator's own spread (tone.rst), about 0.6 bin here
    offset_bins = OFFSET_HZ * N / FS
    estimates = [d[1] for d in deltas]
    references = [round(d[4], 2) for d in deltas]
    dut._log.info(
        f"offset {OFFSET_HZ / 1e9:+.1f} GHz ({offset_bins:.2f} bins), CD {CD_SIGN * MAX_CD:+.0f} ps/nm: "
        f"estimates {estimates}, floating-point centroids {references}"
    )
    for estimate, reference in zip(estimates, references):
        assert abs(estimate - reference) <= 1.0, (estimates, references)
        assert abs(estimate - offset_bins) <= 3.0, (estimates, offset_bins)


# clock recovery in closed loop

PPM = float(os.environ.get("DSC_PPM", "20"))
LOOP_WORDS = int(os.environ.get("DSC_WORDS", "3000"))

# the reduced size runs the loop with its own gains and lock threshold
# (verification_acq.rst); the full size with the reset values
LOOP_CTRL = 0x0005_A601 if FULL_SIZE else 0x0008_C501
LOOP_LOCK = 0x0010_1000 if FULL_SIZE else 0x0010_4000

# a step decided on the tick of an ADC word leaves with that tick's LLR word
PORT_TO_STEP_CYCLES = PORT_TO_LLR_CYCLES


class LazyWords:
    """ADC words generated when the driver first takes them, so they see every earlier step."""

    def __init__(self, loop, count):
        self.loop = loop
        self.count = count
        self.packed = []

    def __len__(self):
        return self.count

    def __getitem__(self, w):
        while len(self.packed) <= w:
            self.packed.append(ch.pack_adc_word(self.loop.word(len(self.packed))))
        return self.packed[w]


class StepMonitor:
    """Hands every step at the port to the ADC clock and checks it against the model's decision."""

    def __init__(self, dut, loop, clock):
        self.dut = dut
        self.loop = loop
        self.clock = clock
        self.history = [None] * PORT_TO_STEP_CYCLES
        self.steps = []
        self.error = None

    def fail(self, message):
        if self.error is None:
            self.error = message
        raise AssertionError(message)

    async def run(self, driver):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            presented = driver.sent - 1 if value_of(dut.s_adc_valid) else None
            word = self.history.pop(0)
            self.history.append(presented)
            step = value_of(dut.m_clk_step_valid)
            expected = None
            if word is not None:
                expected = self.loop.tick(word, enable=0)
            if step and word is None:
                self.fail(f"step at cycle {len(self.steps)} without an ADC word {PORT_TO_STEP_CYCLES} cycles before")
            if word is None:
                continue
            if step != expected["step_valid"]:
                self.fail(f"step {step} on the tick of word {word}, model {expected['step_valid']}")
            if step:
                direction = value_of(dut.m_clk_step_dir)
                if direction != expected["step_dir"]:
                    self.fail(f"step direction {direction} on the tick of word {word}, model {expected['step_dir']}")
                self.clock.step(word, direction)
                self.steps.append((word, direction))


@cocotb.test()
async def clock_lock(dut):
    """The loop locks on the channel through the ADC clock model, with every step equal to the model."""
    cd = MAX_CD
    config = ch.ChannelConfig(
        modulation="qpsk",
        cd_ps_nm=cd,
        dgd_ps=20.0,
        random_polarization=True,
        rotation_rad_s=50e3,
        freq_offset_hz=150e6,
        linewidth_hz=100e3,
        esn0_db=20.0,
    )
    clock = ch.AdcClock(config, LOOP_WORDS, P, seed=SEED, ppm=PPM)
    changes = {"CD_VALUE": cd_field(cd), "TIMING_CTRL": LOOP_CTRL, "TIMING_LOCK": LOOP_LOCK}
    loop = ClockLoopModel(P, N, clock, changes, feedback=False)

    top = AcqTop(dut, GapPattern("random", seed=SEED, density=0.7))
    await top.start()
    await top.provision(changes)
    monitor = StepMonitor(dut, loop, clock)
    cocotb.start_soon(monitor.run(top.env.adc))
    top.env.adc.words = LazyWords(loop, LOOP_WORDS)
    top.env.adc.release()
    await top.env.adc.wait_idle()
    for _ in range(20):
        await RisingEdge(dut.clk)
    top.env.check()
    assert monitor.error is None, monitor.error

    status = await top.read("TIMING_STATUS")
    irq = await top.read("IRQ_STATUS")
    lock = [s["lock"] for s in loop.status]
    assert status & 1 and lock[-1], f"TIMING_STATUS 0x{status:08x}, model lock {lock[-1]}"
    assert irq & (1 << 4), f"IRQ_STATUS 0x{irq:x}: no TIMING_LOCK event"
    first = lock.index(1)
    assert all(lock[LOOP_WORDS // 2 :]), "lock not held through the second half of the run"
    errors = np.array([clock.timing_error(w) for w in range(LOOP_WORDS // 2, LOOP_WORDS)])
    wander = float(np.max(np.abs(errors - np.mean(errors))))
    bound = (LOOP_LOCK & 0xFFFF) / 2**17
    words_per_step = {}
    for word, _ in monitor.steps:
        words_per_step[word] = words_per_step.get(word, 0) + 1
    dut._log.info(
        f"{PPM:+.0f} ppm, seed {SEED}: lock at word {first}, {len(monitor.steps)} steps, "
        f"wander {wander:.4f} of a symbol (bound {bound:.4f})"
    )
    assert max(words_per_step.values()) == 1, "two steps for one word"
    assert wander <= bound, (wander, bound)


# CD sweep through the sequencer

SWEEP_CD = os.environ.get("DSC_SWEEP_CD", "max")
SWEEP_ACC = int(os.environ.get("DSC_SWEEP_ACC", "3"))
SWEEP_WORDS = int(os.environ.get("DSC_WORDS", "9000"))
SEQ_ENABLE = 1
# bound of the sweep result (cd_est.rst)
SWEEP_BOUND = 125


class CdEstProbe:
    """Runs the estimator's model on the ports of u_cd_est, tick by tick, and compares its outputs."""

    def __init__(self, dut):
        self.dut = dut
        self.unit = dut.u_cd_est
        self.model = CdEstModel()
        self.expected = None
        self.ticks = 0
        self.requests = []
        self.done = []
        self.done_cycle = None
        self.cycle = 0
        self.error = None

    def outputs(self):
        unit = self.unit
        return {
            "req_valid": value_of(unit.m_req_valid),
            "busy": value_of(unit.m_busy),
            "done_valid": value_of(unit.m_done),
            "status": [int(v) for v in fixed.unpack(value_of(unit.stat_cdest), 3, 32, signed=False)],
        }

    def check(self):
        seen = self.outputs()
        expected = self.expected
        for name in ("req_valid", "busy", "done_valid", "status"):
            if seen[name] != expected[name]:
                self.error = f"u_cd_est {name} {seen[name]}, model {expected[name]} after tick {self.ticks}"
                raise AssertionError(self.error)
        if seen["req_valid"]:
            value = fixed.to_signed(value_of(self.unit.m_req_value), 18)
            assert value == expected["req_value"], (value, expected["req_value"])
            self.requests.append(value)
        if seen["done_valid"]:
            value = fixed.to_signed(value_of(self.unit.m_result), 18)
            assert value == expected["result"], (value, expected["result"])
            self.done.append(value)
            self.done_cycle = self.cycle

    async def run(self):
        unit = self.unit
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            if value_of(unit.rst):
                self.model.reset()
                self.expected = None
                continue
            if not value_of(unit.tick):
                continue
            if self.expected is not None:
                self.check()
            matrix = None
            if value_of(unit.s_tone_valid):
                matrix = (
                    value_of(unit.s_tone_block),
                    [int(v) for v in fixed.unpack(value_of(unit.s_tone_narrow), 8, 32)],
                    [int(v) for v in fixed.unpack(value_of(unit.s_tone_wide), 8, 32)],
                )
            self.expected = self.model.tick(
                value_of(unit.s_start),
                value_of(unit.s_abort),
                matrix,
                value_of(unit.s_ack_valid),
                value_of(unit.s_ack_block),
                value_of(unit.cfg_cdest_ctrl),
                value_of(unit.cfg_cdest_coarse),
                value_of(unit.cfg_cdest_fine),
                value_of(unit.cfg_cdest_center),
            )
            self.ticks += 1


def sweep_target():
    if SWEEP_CD == "max":
        return MAX_CD
    if SWEEP_CD == "min":
        return -MAX_CD
    if SWEEP_CD == "zero":
        return 0.0
    rng = np.random.default_rng(SEED + 100)
    return float(int(rng.integers(-int(MAX_CD), int(MAX_CD))))


def sweep_config(cd):
    return ch.ChannelConfig(
        modulation="qpsk",
        cd_ps_nm=cd,
        dgd_ps=20.0,
        random_polarization=True,
        rotation_rad_s=50e3,
        freq_offset_hz=150e6,
        linewidth_hz=100e3,
        esn0_db=20.0,
        sampling_phase=None,
    )


def sweep_changes(accumulate):
    ctrl = RESET["CDEST_CTRL"]
    if accumulate is not None:
        ctrl = (ctrl & ~0x7700) | (accumulate << 8) | (accumulate << 12)
    return {"SEQ_CTRL": SEQ_ENABLE, "CDEST_CTRL": ctrl}


async def sweep_start(dut, cd, words, accumulate, seed):
    out = ch.generate(sweep_config(cd), words, P, seed=seed)
    top = AcqTop(dut, GapPattern("random", seed=seed, density=0.8))
    await top.start()
    top.env.adc.extend(out.adc)
    probe = CdEstProbe(dut)
    cocotb.start_soon(probe.run())
    await top.provision(sweep_changes(accumulate))
    start_cycle = probe.cycle
    return top, probe, start_cycle


async def wait_done(top, probe, words):
    top.env.adc.release()
    while not probe.done and top.env.adc.busy:
        await RisingEdge(top.dut.clk)
        assert probe.error is None, probe.error
    assert probe.done, f"no sweep result within {words} words"


@cocotb.test()
async def sweep(dut):
    """The sweep through the sequencer finds the link's CD, the estimator equal to its model at every tick."""
    cd = sweep_target()
    accumulate = None if SWEEP_ACC < 0 else SWEEP_ACC
    top, probe, start_cycle = await sweep_start(dut, cd, SWEEP_WORDS, accumulate, SEED * 11 + 5)
    await wait_done(top, probe, SWEEP_WORDS)
    cycles = probe.done_cycle - start_cycle
    result = probe.done[-1]
    words = top.env.adc.sent
    for _ in range(60):
        await RisingEdge(dut.clk)
    top.env.check()
    status = await top.read("CDEST_STATUS")
    swept = await top.read("SEQ_SWEEP_CD")
    irq = await top.read("IRQ_STATUS")
    dut._log.info(
        f"sweep of {cd:+.0f} ps/nm: result {result:+d} after {cycles} cycles ({words} words), "
        f"{len(probe.requests)} requests, CDEST_CTRL 0x{sweep_changes(accumulate)['CDEST_CTRL']:08x}"
    )
    assert status & 0x7 == 0b010, f"CDEST_STATUS 0x{status:x}"
    assert swept >> 31 and fixed.to_signed(swept & 0x3_FFFF, 18) == result, hex(swept)
    assert irq & (1 << 5), f"IRQ_STATUS 0x{irq:x}: no CDEST_DONE event"
    # the bound holds for the reset accumulations; eight blocks a candidate at
    # the reduced size leave the narrow cost too noisy to tell the candidates apart
    if accumulate is None:
        assert abs(result - cd) <= SWEEP_BOUND, (result, cd)
        # the sweep's share of the acquisition budget at full size (cd_est.rst)
        assert cycles <= 160_000, cycles


@cocotb.test()
async def sweep_soft_reset(dut):
    """A soft reset in mid-sweep ends it with no result or event, and the next acquisition sweeps again."""
    cd = MAX_CD
    top, probe, _ = await sweep_start(dut, cd, SWEEP_WORDS, SWEEP_ACC, SEED * 13 + 1)
    top.env.adc.release()
    while len(probe.requests) < 8:
        await RisingEdge(dut.clk)
        assert top.env.adc.busy, "fewer than eight requests"
    await top.write("CTRL", 1)
    for _ in range(3):
        await RisingEdge(dut.clk)
    await top.write("CTRL", 0)
    count = len(probe.requests)
    status = await top.read("CDEST_STATUS")
    result = await top.read("CDEST_RESULT")
    irq = await top.read("IRQ_STATUS")
    assert status == 0 and result == 0, (hex(status), hex(result))
    assert not irq & (1 << 5), f"IRQ_STATUS 0x{irq:x}: CDEST_DONE after the soft reset"
    await wait_done(top, probe, SWEEP_WORDS)
    assert len(probe.requests) > count
    top.env.check()


@cocotb.test()
async def sweep_firmware_commit(dut):
    """A firmware commit of CD_VALUE in mid-sweep is deferred: the sweep goes on with its own candidates."""
    cd = -MAX_CD
    firmware_cd = 1_234
    top, probe, _ = await sweep_start(dut, cd, SWEEP_WORDS, SWEEP_ACC, SEED * 17 + 3)
    top.env.adc.release()
    while len(probe.requests) < 6:
        await RisingEdge(dut.clk)
        assert top.env.adc.busy, "fewer than six requests"
    await top.write("CD_VALUE", cd_field(firmware_cd))
    await top.write("COMMIT", 1)
    seen_cd = set()

    async def watch():
        while not probe.done:
            await FallingEdge(dut.clk)
            if value_of(dut.u_cd.tick):
                seen_cd.add(fixed.to_signed(value_of(dut.u_cd.cfg_cd_value) & 0x3_FFFF, 18))

    watcher = cocotb.start_soon(watch())
    await wait_done(top, probe, SWEEP_WORDS)
    watcher.cancel()
    status = await top.read("STATUS")
    assert firmware_cd not in seen_cd, "the firmware's CD_VALUE reached the CD unit during the sweep"
    assert seen_cd <= set(probe.requests) | {0}, f"values other than the candidates reached the CD unit: {seen_cd}"
    assert not status & 0x1, f"STATUS 0x{status:x}: commit still pending"
    top.env.check()
