import os
import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from dsc_model import adapt, fixed, mimo
from dsc_tb.env import start_clock, value_of

P = int(os.environ.get("DSC_P", "16"))
SEED = int(os.environ.get("DSC_SEED", "1"))
PH_DELAY = int(os.environ.get("DSC_PH_DELAY", "12"))
SYMS = P // 2
CD_W = adapt.CD_W
EQ_W = adapt.EQ_W
PH_W = adapt.PH_W
ZERO_EQ = (np.zeros(SYMS, dtype=np.int64), np.zeros(SYMS, dtype=np.int64))


def cfg_words(mode=adapt.MODE_CMA, mu_cma=4, mu_dd=3, radius=0x8000, level=0x80, threshold=0x400, period=4, qam_dd=0,
              leak=0):
    return (mode | qam_dd << 2, mu_cma | (mu_dd << 8) | (leak << 16), radius, level, threshold | (period << 16))


def tap_word(re, im):
    return (int(re) & 0xFF_FFFF) | ((int(im) & 0xFF_FFFF) << 24)


class AdaptBench:
    def __init__(self, dut, seed, cfg=None):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.gaps = random.Random(seed)
        self.cfg = tuple(cfg or adapt.CFG_RESET)
        self.model = adapt.AdaptModel(P, PH_DELAY, self.cfg)
        self.expected = None
        self.pending = None
        self.cd_line = []
        self.ph_line = []
        self.epoch = 0
        self.block = 0
        self.ticks = 0
        self.cycles = 0
        self.compared = 0
        self.kind = "random"
        self.cd_kind = "random"
        self.phase_drop = 0.05
        self.mixer = None
        self.mixer_out = []
        self.signal = None
        self.next_load = None
        self.stats = {
            "commands": {adapt.CMD_WRITE: 0, adapt.CMD_SNAP: 0, adapt.CMD_INIT: 0},
            "reinit": 0,
            "checks": 0,
            "saturated": 0,
            "modes": set(),
            "grid": 0,
            "loads": 0,
            "updates": 0,
            "busy_cycles": 0,
            "high_reads": 0,
            "nonzero_reads": 0,
            "tick_commands": 0,
            "forced": 0,
            "forced_without_phase": 0,
            "reseed_meets_load": 0,
            "negation_saturated": 0,
            "late_checks": 0,
        }

    async def start(self, cycles=4):
        dut = self.dut
        dut.rst.value = 1
        dut.tick.value = 0
        dut.s_cd_valid.value = 0
        dut.s_cd_x.value = 0
        dut.s_cd_y.value = 0
        dut.s_eq_valid.value = 0
        dut.s_eq_first.value = 0
        dut.s_eq_epoch.value = 0
        dut.s_eq_x.value = 0
        dut.s_eq_y.value = 0
        dut.s_ph_valid.value = 0
        dut.s_ph_x.value = 0
        dut.s_ph_y.value = 0
        dut.tap_cmd_valid.value = 0
        dut.tap_cmd.value = 0
        dut.tap_addr.value = 0
        dut.tap_wdata.value = 0
        self.drive_cfg()
        start_clock(dut.clk)
        for _ in range(cycles):
            await self.cycle(rst=1)

    def drive_cfg(self):
        dut = self.dut
        dut.cfg_eq_ctrl.value = int(self.cfg[0]) & 0xFFFF_FFFF
        dut.cfg_eq_step.value = int(self.cfg[1]) & 0xFFFF_FFFF
        dut.cfg_eq_cma_radius.value = int(self.cfg[2]) & 0xFFFF_FFFF
        dut.cfg_eq_dd_level.value = int(self.cfg[3]) & 0xFFFF_FFFF
        dut.cfg_eq_sing.value = int(self.cfg[4]) & 0xFFFF_FFFF

    def sample(self):
        dut = self.dut
        return {
            "m_tap": value_of(dut.m_tap),
            "stat_eq": value_of(dut.stat_eq),
            "evt_eq_reinit": value_of(dut.evt_eq_reinit),
            "tap_rdata": value_of(dut.tap_rdata),
            "tap_busy": value_of(dut.tap_busy),
        }

    def check(self, now):
        if self.expected is None:
            return
        where = f"cycle {self.cycles} (tick {self.ticks} after reset)"
        exp = self.expected
        if now["m_tap"] != exp["m_tap"]:
            got_re, got_im = fixed.unpack_complex(now["m_tap"], adapt.TAP_COUNT, adapt.TAP_W)
            exp_re, exp_im = fixed.unpack_complex(exp["m_tap"], adapt.TAP_COUNT, adapt.TAP_W)
            bad = int(np.flatnonzero((got_re != exp_re) | (got_im != exp_im))[0])
            raise AssertionError(
                f"{where}: m_tap tap {bad} is {got_re[bad]}{got_im[bad]:+d}j, "
                f"expected {exp_re[bad]}{exp_im[bad]:+d}j"
            )
        for name in ("tap_busy", "evt_eq_reinit", "tap_rdata"):
            assert now[name] == exp[name], f"{where}: {name} {now[name]:#x}, expected {exp[name]:#x}"
        for index, reg in enumerate(("EQ_STATUS", "EQ_REINIT_COUNT", "EQ_SING_METRIC")):
            got = (now["stat_eq"] >> (32 * index)) & 0xFFFF_FFFF
            want = (exp["stat_eq"] >> (32 * index)) & 0xFFFF_FFFF
            assert got == want, f"{where}: {reg} {got:#x}, expected {want:#x}"
        self.compared += 1

    def phase_word(self, carrier):
        if carrier is not None:
            return np.round(carrier * 256 / (2 * np.pi)).astype(np.int64) % 256
        return self.rng.integers(0, 256, SYMS)

    def eq_data(self):
        kind = self.kind
        if kind == "qpsk":
            base = self.rng.choice([-128, 128], (2, SYMS))
            return tuple(base + self.rng.integers(-40, 41, (2, SYMS)))
        if kind == "qam16":
            level = self.model.fields.level
            base = self.rng.choice([-3, -1, 1, 3], (2, SYMS)) * level
            return tuple(np.clip(base + self.rng.integers(-level, level + 1, (2, SYMS)), -512, 511))
        if kind == "extreme":
            return tuple(self.rng.choice([-512, 511], (2, SYMS)))
        if kind == "small":
            return tuple(self.rng.integers(-24, 25, (2, SYMS)))
        if kind == "zero":
            return ZERO_EQ
        return tuple(self.rng.integers(-512, 512, (2, SYMS)))

    def cd_data(self):
        if self.cd_kind == "extreme":
            return tuple(self.rng.choice([-512, 511], (2, P)))
        if self.cd_kind == "small":
            return tuple(self.rng.integers(-40, 41, (2, P)))
        return tuple(self.rng.integers(-512, 512, (2, P)))

    async def cycle(self, rst=0, tick=0, cd_valid=0, first=0, load=None, command=None,
                    addr=None, wdata=None, cfg=None, ph_valid=None):
        """Sample and check this cycle's outputs, then drive the inputs of the next edge."""
        dut = self.dut
        await FallingEdge(dut.clk)
        now = self.sample()
        self.check(now)
        self.cycles += 1

        if cfg is not None:
            self.cfg = tuple(cfg)
        addr = int(self.rng.integers(0, 64)) if addr is None else addr
        wdata = int(self.rng.integers(0, 1 << 48, dtype=np.uint64)) if wdata is None else wdata
        dut.rst.value = rst
        dut.tick.value = tick
        dut.tap_addr.value = addr
        dut.tap_wdata.value = wdata
        dut.tap_cmd_valid.value = int(command is not None)
        dut.tap_cmd.value = command if command is not None else int(self.rng.integers(0, 8))
        if command is not None:
            assert self.pending is None and not rst, "bench drove a command while one is held"

        if rst:
            self.drive_cfg()
            self.drive_idle()
            self.model.reset(self.cfg)
            self.pending = None
            self.cd_line = []
            self.ph_line = []
            self.epoch = 0
            self.block = 0
            self.ticks = 0
            if self.mixer is not None:
                self.mixer.reset()
            self.set_expected(addr, reinit=False)
            return

        result = None
        if tick:
            executing = self.pending
            self.pending = None
            result = self.tick_inputs(cd_valid, first, load, ph_valid, executing)
        else:
            self.drive_idle(noise=True)
            self.drive_cfg()
        if command is not None:
            self.pending = (command, addr, wdata)
            self.stats["tick_commands"] += int(bool(tick))
        self.set_expected(addr, reinit=bool(result and result.reinit))

    def drive_idle(self, noise=False):
        """Inputs of a cycle without a tick; noise makes sure the unit ignores them."""
        dut = self.dut
        if not noise:
            dut.s_cd_valid.value = 0
            dut.s_eq_valid.value = 0
            dut.s_ph_valid.value = 0
            return
        dut.s_cd_valid.value = int(self.rng.integers(0, 2))
        dut.s_eq_valid.value = int(self.rng.integers(0, 2))
        dut.s_eq_first.value = int(self.rng.integers(0, 2))
        dut.s_eq_epoch.value = int(self.rng.integers(0, 4))
        dut.s_ph_valid.value = int(self.rng.integers(0, 2))
        dut.s_cd_x.value = fixed.pack_complex(*self.cd_data(), CD_W)
        dut.s_cd_y.value = fixed.pack_complex(*self.cd_data(), CD_W)
        dut.s_eq_x.value = fixed.pack_complex(*self.eq_data(), EQ_W)
        dut.s_eq_y.value = fixed.pack_complex(*self.eq_data(), EQ_W)
        dut.s_ph_x.value = fixed.pack(self.rng.integers(0, 256, SYMS), PH_W)
        dut.s_ph_y.value = fixed.pack(self.rng.integers(0, 256, SYMS), PH_W)

    def tick_inputs(self, cd_valid, first, load, ph_valid, executing):
        dut = self.dut
        # CD word and its sideband, which the EQ word repeats six ticks later
        carrier = None
        if self.signal is not None:
            cd_x, cd_y, carrier = self.signal.cd_word(cd_valid)
        else:
            cd_x, cd_y = self.cd_data(), self.cd_data()
        epoch = self.epoch
        if load is not None:
            epoch = (self.epoch + 1) % 4
            self.epoch = epoch
        if not cd_valid:
            # an invalid word must not load, whatever its sideband
            first = int(self.rng.integers(0, 2))
            epoch = int(self.rng.integers(0, 4))
        self.cd_line.append((cd_valid, first, epoch, load, carrier))

        if len(self.cd_line) > mimo.LATENCY:
            eq_valid, eq_first, eq_epoch, eq_load, eq_carrier = self.cd_line.pop(0)
        else:
            eq_valid, eq_first, eq_epoch, eq_load, eq_carrier = 0, 0, 0, None, None
        if self.mixer is not None:
            eq_x, eq_y = self.mixer_out.pop(0)
            self.mixer_out.append(self.mixer.step(cd_valid, cd_x, cd_y, self.model.mimo_taps()))
        else:
            eq_x = self.eq_data()
            eq_y = self.eq_data()
        if eq_load is not None:
            self.cfg = eq_load
            self.stats["loads"] += 1
        elif self.rng.random() < 0.05:
            self.cfg = tuple(int(v) ^ int(self.rng.integers(0, 1 << 20)) for v in self.cfg)

        # phase word of the EQ word taken PH_DELAY ticks earlier
        self.ph_line.append((eq_valid, eq_carrier))
        if len(self.ph_line) > PH_DELAY:
            owner_valid, owner_carrier = self.ph_line.pop(0)
        else:
            owner_valid, owner_carrier = 0, None
        if ph_valid is None:
            ph_valid = int(owner_valid and self.rng.random() >= self.phase_drop)
        phi_x = self.phase_word(owner_carrier)
        phi_y = self.phase_word(owner_carrier)

        dut.s_cd_valid.value = cd_valid
        dut.s_cd_x.value = fixed.pack_complex(*cd_x, CD_W)
        dut.s_cd_y.value = fixed.pack_complex(*cd_y, CD_W)
        dut.s_eq_valid.value = eq_valid
        dut.s_eq_first.value = eq_first
        dut.s_eq_epoch.value = eq_epoch
        dut.s_eq_x.value = fixed.pack_complex(*eq_x, EQ_W)
        dut.s_eq_y.value = fixed.pack_complex(*eq_y, EQ_W)
        dut.s_ph_valid.value = ph_valid
        dut.s_ph_x.value = fixed.pack(phi_x, PH_W)
        dut.s_ph_y.value = fixed.pack(phi_y, PH_W)
        self.drive_cfg()

        result = self.model.step(
            (cd_valid, cd_x, cd_y),
            (eq_valid, eq_first, eq_epoch, eq_x, eq_y),
            (ph_valid, phi_x, phi_y),
            self.cfg,
            executing,
        )
        self.ticks += 1
        if executing is not None:
            self.stats["commands"][result.command] += 1
        if result.update_valid:
            self.stats["modes"].add(result.mode)
            self.stats["grid"] += int(result.grid)
        self.stats["reinit"] += int(result.reinit)
        self.stats["checks"] += int(result.check)
        self.stats["saturated"] += int(result.saturated)
        self.stats["updates"] += int(result.updated)
        self.stats["forced"] += int(result.forced)
        self.stats["forced_without_phase"] += int(result.forced_without_phase)
        self.stats["reseed_meets_load"] += int(result.reseed_meets_load)
        self.stats["negation_saturated"] += int(result.negation_saturated)
        self.stats["late_checks"] += int(result.late_check)
        return result

    def set_expected(self, addr, reinit):
        busy = int(self.pending is not None)
        self.stats["busy_cycles"] += busy
        rdata = self.model.read_tap(addr)
        self.stats["high_reads"] += int(addr >= adapt.TAP_COUNT)
        self.stats["nonzero_reads"] += int(rdata != 0)
        self.expected = {
            "m_tap": self.model.m_tap_word(),
            "stat_eq": self.model.stat_word(busy),
            "evt_eq_reinit": int(reinit),
            "tap_rdata": rdata,
            "tap_busy": busy,
        }

    def random_command(self):
        return int(self.rng.choice([1, 1, 1, 2, 2, 4, 3, 5, 6, 7]))

    async def traffic(self, ticks, density=0.7, invalid=0.1, loads=0.0, load_cfg=None,
                      commands=0.0, command_kinds=None, write_values=None):
        """Run `ticks` ticks at random density; first words every tenth tick, loads at some."""
        sent = 0
        while sent < ticks:
            command = None
            addr = None
            wdata = None
            if self.pending is None and self.rng.random() < commands:
                command = int(self.rng.choice(command_kinds)) if command_kinds else self.random_command()
                if write_values is not None:
                    addr, wdata = write_values()
            if self.gaps.random() >= density:
                await self.cycle(command=command, addr=addr, wdata=wdata)
                continue
            valid = int(self.rng.random() >= invalid)
            first = int(valid and self.block % 10 == 0)
            load = None
            if first and self.next_load is not None:
                load = self.next_load
                self.next_load = None
            elif first and load_cfg is not None and self.rng.random() < loads:
                load = tuple(load_cfg())
            await self.cycle(tick=1, cd_valid=valid, first=first, load=load,
                             command=command, addr=addr, wdata=wdata)
            self.block += valid
            sent += 1

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def command(self, bits, addr=0, wdata=0, tick=0):
        """Issue one command as soon as none is held, then run ticks until it has executed."""
        while self.pending is not None:
            await self.traffic(1, density=1.0)
        await self.cycle(tick=tick, cd_valid=int(tick), command=bits, addr=addr, wdata=wdata)
        while self.pending is not None:
            await self.traffic(1, density=0.6)

    async def flush(self, ticks=None):
        await self.traffic(ticks if ticks is not None else PH_DELAY + 20, density=0.8, invalid=0.0)
        await self.idle(3)
        self.dut._log.info(f"{self.compared} cycles compared, {self.ticks} ticks since reset, {self.stats}")


def random_fields(rng, modes=(0, 1, 2, 3), junk=True):
    mode = int(rng.choice(modes))
    mu = [int(rng.choice([int(rng.integers(2, 14)), int(rng.integers(0, 32))])) for _ in range(2)]
    words = cfg_words(
        mode=mode,
        mu_cma=mu[0],
        mu_dd=mu[1],
        radius=int(rng.choice([0x8000, int(rng.integers(0, 1 << 16))])),
        level=int(rng.choice([0x80, int(rng.integers(0, 512))])),
        threshold=int(rng.choice([0x400, int(rng.integers(0, 1 << 16))])),
        period=int(rng.choice([0, 1, 1, 2, 3])),
        qam_dd=int(rng.integers(0, 2)),
        leak=int(rng.choice([0, 0, 4, 12, 16, int(rng.integers(0, 32))])),
    )
    if junk and rng.random() < 0.33:
        masks = (0x7, 0x1F_1F1F, 0xFFFF, 0x1FF, 0xFF_FFFF)
        words = tuple(w | (int(rng.integers(0, 1 << 32, dtype=np.uint64)) & ~m & 0xFFFF_FFFF)
                      for w, m in zip(words, masks))
    return words


class QpskSignal:
    """Rotated-polarization QPSK at T/2 with a slow carrier phase that the phase bus reports."""

    def __init__(self, rng, theta=0.6, delta=0.9, drift=2e-3, noise=4.0):
        self.rng = rng
        self.jones = np.array([
            [np.cos(theta), -np.sin(theta) * np.exp(-1j * delta)],
            [np.sin(theta) * np.exp(1j * delta), np.cos(theta)],
        ])
        self.drift = drift
        self.noise = noise
        self.symbol = 0

    def cd_word(self, valid):
        angle = self.drift * (self.symbol + np.arange(SYMS))
        carrier = np.exp(1j * angle)
        sx = (self.rng.choice([-1, 1], SYMS) + 1j * self.rng.choice([-1, 1], SYMS)) * 110 * carrier
        sy = (self.rng.choice([-1, 1], SYMS) + 1j * self.rng.choice([-1, 1], SYMS)) * 110 * carrier
        tx = np.repeat(sx, 2)
        ty = np.repeat(sy, 2)
        rx = self.jones[0, 0] * tx + self.jones[0, 1] * ty
        ry = self.jones[1, 0] * tx + self.jones[1, 1] * ty
        rx = rx + self.noise * (self.rng.normal(size=P) + 1j * self.rng.normal(size=P))
        ry = ry + self.noise * (self.rng.normal(size=P) + 1j * self.rng.normal(size=P))
        if valid:
            self.symbol += SYMS

        def quantize(v):
            return (np.clip(np.round(v.real), -512, 511).astype(np.int64),
                    np.clip(np.round(v.imag), -512, 511).astype(np.int64))

        return quantize(rx), quantize(ry), angle


@cocotb.test()
async def modes_by_epoch(dut):
    """HOLD, CMA, DD and the reserved mode loaded at new epochs, random steps and fields, random data."""
    bench = AdaptBench(dut, SEED, cfg_words())
    await bench.start()
    for kind in ("random", "qpsk", "small", "qam16", "random", "qpsk"):
        bench.kind = kind
        await bench.traffic(120, density=0.7, invalid=0.1, loads=0.7,
                            load_cfg=lambda: random_fields(bench.rng))
    await bench.flush()
    stats = bench.stats
    assert stats["modes"] == {0, 1, 2, 3}, f"effective modes seen {stats['modes']}"
    assert stats["loads"] >= 20
    assert stats["updates"] >= 100
    assert stats["checks"] >= 3
    assert stats["late_checks"] >= 1, "no check with the counter past 10·PERIOD − 1"
    assert bench.compared >= 800


@cocotb.test()
async def step_shifts(dut):
    """Every step shift from 0 to 31 for CMA and DD, including the shifts of 25 and above."""
    bench = AdaptBench(dut, SEED + 10, cfg_words(period=0))
    await bench.start()
    bench.kind = "qpsk"
    shifts = list(range(32))
    bench.rng.shuffle(shifts)
    for index, mu in enumerate(shifts):
        mode = adapt.MODE_CMA if index % 2 else adapt.MODE_DD
        fields = cfg_words(mode=mode, mu_cma=mu, mu_dd=mu, period=0)
        await bench.traffic(10, density=1.0, invalid=0.0, loads=1.0, load_cfg=lambda f=fields: f)
        await bench.traffic(10, density=0.7, invalid=0.0)
        if index % 8 == 7:
            await bench.command(adapt.CMD_INIT)
    await bench.flush()
    assert bench.stats["loads"] >= 30
    assert bench.stats["updates"] >= 250


@cocotb.test()
async def bank_saturation(dut):
    """Step shifts of 0 and 1 with full-scale words drive taps to both limits of the bank."""
    bench = AdaptBench(dut, SEED + 20, cfg_words(mu_cma=0, mu_dd=0, period=0))
    await bench.start()
    limits = set()
    for kind, cd_kind in (("small", "extreme"), ("extreme", "extreme"), ("random", "random")) * 3:
        bench.kind = kind
        bench.cd_kind = cd_kind
        if len(limits) == 2 and bench.stats["saturated"] >= 10 and kind == "random":
            break
        for _ in range(60):
            await bench.traffic(1, density=0.8, invalid=0.05, loads=0.5,
                                load_cfg=lambda: cfg_words(mode=int(bench.rng.integers(1, 3)),
                                                           mu_cma=int(bench.rng.integers(0, 2)),
                                                           mu_dd=int(bench.rng.integers(0, 2)),
                                                           radius=int(bench.rng.integers(0, 1 << 16)),
                                                           level=int(bench.rng.integers(0, 512)), period=0))
            bank = np.concatenate([bench.model.bank[0].ravel(), bench.model.bank[1].ravel()])
            limits |= set(int(v) for v in bank if v in (adapt.BANK_MAX, adapt.BANK_MIN))
        await bench.command(adapt.CMD_INIT)
    await bench.flush()
    assert bench.stats["saturated"] >= 10
    assert limits == {adapt.BANK_MAX, adapt.BANK_MIN}, f"limits reached {limits}"


@cocotb.test()
async def tap_commands(dut):
    """WRITE, SNAP and INIT with several bits set, addresses up to 63, commands with and without a tick."""
    bench = AdaptBench(dut, SEED + 30, cfg_words(mu_cma=6, period=1))
    await bench.start()
    bench.kind = "qpsk"

    def write_values():
        addr = int(bench.rng.integers(0, 64))
        value = int(bench.rng.choice([adapt.BANK_MAX, adapt.BANK_MIN, 0, int(bench.rng.integers(-(1 << 23), 1 << 23))]))
        return addr, tap_word(value, int(bench.rng.integers(-(1 << 23), 1 << 23)))

    await bench.traffic(300, density=0.5, invalid=0.1, commands=0.4, write_values=write_values,
                        loads=0.3, load_cfg=lambda: random_fields(bench.rng, modes=(0, 1, 2)))
    await bench.traffic(100, density=1.0, invalid=0.0, commands=0.6)
    await bench.flush()
    commands = bench.stats["commands"]
    assert min(commands.values()) >= 10, f"commands executed {commands}"
    assert bench.stats["tick_commands"] >= 5
    assert bench.stats["high_reads"] >= 20 and bench.stats["nonzero_reads"] >= 50


@cocotb.test()
async def start_setting(dut):
    """Reset and INIT load the centre spike: snapshots read back before traffic, after writes and under traffic."""
    bench = AdaptBench(dut, SEED + 100, cfg_words(mu_cma=6, period=1))
    await bench.start()
    bench.kind = "qpsk"

    async def read_all():
        for addr in range(64):
            await bench.cycle(addr=addr)

    # snapshot of the reset bank, taken at the first tick
    await bench.command(adapt.CMD_SNAP, tick=1)
    await read_all()
    spike_re, spike_im = adapt.center_spike()
    start = bench.model.snapshot
    assert np.array_equal(start[0], spike_re) and np.array_equal(start[1], spike_im), "reset bank is not the centre spike"

    # writes over the start taps, then INIT with and without traffic
    for index in range(3):
        for addr in bench.rng.choice(60, 12, replace=False):
            await bench.command(adapt.CMD_WRITE, int(addr), tap_word(int(bench.rng.integers(-(1 << 23), 1 << 23)), 7))
        await bench.traffic(30, density=0.7)
        await bench.command(adapt.CMD_INIT, tick=index % 2)
        await bench.command(adapt.CMD_SNAP)
        await read_all()
        await bench.traffic(40 + PH_DELAY, density=0.8)
    await bench.flush()
    assert bench.stats["commands"][adapt.CMD_INIT] == 3
    assert bench.stats["nonzero_reads"] >= 4 * 2


@cocotb.test()
async def leak_shifts(dut):
    """The leak from the reset field on, a shift of 4 that empties preloaded taps in a few hundred words, LEAK 0 and HOLD."""
    bench = AdaptBench(dut, SEED + 110, adapt.CFG_RESET)
    await bench.start()
    bench.kind = "qpsk"
    await bench.traffic(170, density=0.8, invalid=0.05)
    assert bench.model.fields.leak == 16 and bench.stats["updates"] >= 80

    def preload():
        values = {}
        for addr in bench.rng.choice(60, 10, replace=False):
            value = (int(bench.rng.choice([adapt.BANK_MAX, adapt.BANK_MIN, int(bench.rng.integers(-(1 << 23), 1 << 23))])),
                     int(bench.rng.integers(-(1 << 23), 1 << 23)))
            values[int(addr)] = value
        return values

    async def load(fields):
        bench.next_load = fields
        while bench.next_load is not None or bench.model.fields != adapt.Fields.from_words(fields):
            await bench.traffic(1, density=1.0, invalid=0.0)

    # zero outputs give a zero CMA error, so only the leak moves the taps
    bench.kind = "zero"
    for fields, leak in ((cfg_words(leak=4, period=0), 4), (cfg_words(leak=0, period=0), 0),
                         (cfg_words(mode=adapt.MODE_HOLD, leak=4, period=0), 0),
                         (cfg_words(mode=adapt.MODE_RDE, leak=1, period=0), 1)):
        await load(fields)
        await bench.traffic(PH_DELAY + 20, density=1.0, invalid=0.0)
        values = preload()
        for addr, (re, im) in values.items():
            await bench.command(adapt.CMD_WRITE, addr, tap_word(re, im))
        before = (bench.model.bank[0].copy(), bench.model.bank[1].copy())
        updates = bench.stats["updates"]
        await bench.traffic(400, density=0.8, invalid=0.05)
        re, im = bench.model.bank
        if leak:
            # rounding half up leaves every part within 2^(L-1) of zero
            assert bench.stats["updates"] - updates >= 300
            dead = 1 << (leak - 1)
            assert np.all((re >= -dead) & (re < dead) & (im >= -dead) & (im < dead)), "taps left after 300 leaking updates"
        else:
            assert np.array_equal(re, before[0]) and np.array_equal(im, before[1]), "taps moved without a leak"

    # data with leaks of every size and the reset word at new epochs
    bench.kind = "qpsk"
    for leak in (31, 12, 2, 16, 0, 24):
        await load(cfg_words(mode=int(bench.rng.choice([1, 2, 3])), mu_cma=int(bench.rng.integers(3, 9)),
                             mu_dd=int(bench.rng.integers(3, 9)), period=0, leak=leak))
        await bench.traffic(60, density=0.7, invalid=0.05)
    await load(adapt.CFG_RESET)
    await bench.traffic(60, density=0.7, invalid=0.05)
    await bench.flush()


@cocotb.test()
async def forced_singularity(dut):
    """Both outputs preloaded onto one polarization are re-seeded, with the event, the count and CMA forcing."""
    bench = AdaptBench(dut, SEED + 40, cfg_words(mode=adapt.MODE_HOLD, mu_cma=18, mu_dd=18, period=1))
    await bench.start()
    bench.kind = "qpsk"
    one = adapt.BANK_ONE
    stuck = [
        (0 * 15 + 7, tap_word(one, 0)),
        (1 * 15 + 7, tap_word(adapt.BANK_MIN, adapt.BANK_MIN)),
        (2 * 15 + 7, tap_word(one, 0)),
        (3 * 15 + 7, tap_word(adapt.BANK_MIN, adapt.BANK_MIN)),
        (0 * 15 + 3, tap_word(-(one // 3), adapt.BANK_MIN)),
        (2 * 15 + 3, tap_word(-(one // 3), adapt.BANK_MIN)),
    ]
    # clear the rest of XX and YY so that the rows above are all the bank holds
    stuck = [(f * 15 + j, 0) for f in (0, 3) for j in range(15) if j not in (3, 7)] + stuck
    for addr, value in stuck:
        await bench.command(adapt.CMD_WRITE, addr, value)
    await bench.traffic(60 + PH_DELAY, density=0.8, invalid=0.0)
    assert bench.stats["reinit"] == 0, "a HOLD word re-seeded the bank"
    assert bench.stats["checks"] >= 2

    # DD words of the next epoch meet the singular matrix at a check
    bench.next_load = cfg_words(mode=adapt.MODE_DD, mu_cma=18, mu_dd=18, period=1)
    await bench.traffic(80 + PH_DELAY, density=0.8, invalid=0.0)
    assert bench.stats["reinit"] >= 1, "no re-seed of a singular bank"
    assert bench.model.forced
    await bench.command(adapt.CMD_SNAP)
    for addr in range(64):
        await bench.cycle(addr=addr)

    # a new commit of DD releases the forcing
    bench.next_load = cfg_words(mode=adapt.MODE_DD, mu_cma=18, mu_dd=18, period=2)
    await bench.traffic(60 + PH_DELAY, density=0.8, invalid=0.0)
    assert not bench.model.forced
    first = bench.stats["reinit"]

    # a second singular preload while DD is in force, and the count past one
    await bench.command(adapt.CMD_INIT)
    for addr, value in stuck:
        await bench.command(adapt.CMD_WRITE, addr, value)
    await bench.traffic(80 + PH_DELAY, density=0.8, invalid=0.0)
    assert bench.stats["reinit"] > first
    assert bench.model.reinit_count == bench.stats["reinit"]
    assert bench.stats["negation_saturated"] >= 2
    bench.next_load = cfg_words(mode=adapt.MODE_CMA, period=0)
    await bench.traffic(40 + PH_DELAY, density=0.8, invalid=0.0)
    await bench.flush()
    assert 2 in bench.stats["modes"] and 1 in bench.stats["modes"]


@cocotb.test()
async def reseed_storm(dut):
    """A threshold above the metric of any regular bank re-seeds at every check, with loads at the same ticks."""
    bench = AdaptBench(dut, SEED + 70, cfg_words(threshold=0xFFFF, period=1))
    await bench.start()
    bench.kind = "qpsk"
    bench.phase_drop = 0.3

    def load_cfg():
        mode = int(bench.rng.choice([1, 2, 2, 0]))
        return cfg_words(mode=mode, mu_cma=int(bench.rng.integers(6, 12)), mu_dd=int(bench.rng.integers(6, 12)),
                         threshold=int(bench.rng.choice([0xFFFF, 0xFFFF, 0x1001, 0x0FFF])), period=1)

    for _ in range(80):
        await bench.traffic(100, density=float(bench.rng.choice([1.0, 0.7])), invalid=0.15, loads=0.9,
                            load_cfg=load_cfg, commands=0.05)
        if bench.stats["reseed_meets_load"] >= 1 and bench.stats["reinit"] >= 15:
            break
    await bench.flush()
    stats = bench.stats
    assert stats["reinit"] >= 15
    assert stats["reseed_meets_load"] >= 1, "no re-seed met a word that loaded fields"
    assert stats["forced_without_phase"] >= 1


@cocotb.test()
async def rde_levels(dut):
    """RDE words on a 16QAM grid for inner levels across the range, CMA and RDE steps."""
    bench = AdaptBench(dut, SEED + 80, cfg_words(mode=adapt.MODE_RDE, mu_cma=9, level=40, period=0))
    await bench.start()
    bench.kind = "qam16"
    for level in (40, 1, 70, 128, 0, 170, 511, 23):
        fields = cfg_words(mode=int(bench.rng.choice([adapt.MODE_RDE, adapt.MODE_RDE, adapt.MODE_CMA])),
                           mu_cma=int(bench.rng.integers(4, 14)), level=level, period=0)
        bench.next_load = fields
        await bench.traffic(50, density=0.7, invalid=0.05)
    await bench.flush()
    assert adapt.MODE_RDE in bench.stats["modes"]
    assert bench.stats["updates"] >= 250


@cocotb.test()
async def qam_dd_levels(dut):
    """RDE words with QAM_DD on a 16QAM grid for levels across the range, with and without a valid phase word."""
    bench = AdaptBench(dut, SEED + 90, cfg_words(mode=adapt.MODE_RDE, mu_dd=9, level=40, period=0, qam_dd=1))
    await bench.start()
    bench.kind = "qam16"
    bench.phase_drop = 0.2
    for level in (40, 1, 70, 128, 0, 170, 511, 23, 57):
        fields = cfg_words(mode=adapt.MODE_RDE, mu_cma=int(bench.rng.integers(4, 14)),
                           mu_dd=int(bench.rng.integers(4, 14)), level=level, period=0,
                           qam_dd=int(bench.rng.choice([1, 1, 1, 0])))
        bench.next_load = fields
        await bench.traffic(60, density=0.7, invalid=0.05)
    await bench.flush()
    assert bench.stats["grid"] >= 150, f"{bench.stats['grid']} words with grid decisions"
    assert bench.stats["updates"] - bench.stats["grid"] >= 20, "no RDE word without a phase or with QAM_DD clear"


@cocotb.test()
async def reset_in_traffic(dut):
    """Resets of 1 to 5 cycles with words and commands in flight, each followed by a command and a tick."""
    bench = AdaptBench(dut, SEED + 50, cfg_words(mu_cma=5, period=1))
    await bench.start()
    bench.kind = "qpsk"
    for index, length in enumerate((3, 1, 5, 2, 4)):
        await bench.traffic(int(bench.rng.integers(30, 70)), density=0.7, commands=0.2, loads=0.5,
                            load_cfg=lambda: random_fields(bench.rng, modes=(1, 2)))
        if index % 2 == 0 and bench.pending is None:
            await bench.cycle(command=int(bench.rng.choice([1, 2, 4])))
        for _ in range(length):
            await bench.cycle(rst=1, cfg=random_fields(bench.rng, modes=(1, 2)))
        command = [adapt.CMD_WRITE, adapt.CMD_SNAP, adapt.CMD_INIT, adapt.CMD_WRITE, adapt.CMD_SNAP][index]
        tick = int(index != 3)
        await bench.cycle(tick=tick, cd_valid=tick, command=command, addr=int(bench.rng.integers(0, 60)))
        await bench.traffic(60, density=0.7, commands=0.1)
    await bench.flush()
    assert bench.compared >= 400


@cocotb.test()
async def closed_loop(dut):
    """EQ words from the MIMO model of the unit's own taps: CMA separates the polarizations, then DD."""
    bench = AdaptBench(dut, SEED + 60, cfg_words(mu_cma=4, mu_dd=4, period=2))
    bench.signal = QpskSignal(bench.rng)
    bench.mixer = mimo.MimoModel(P)
    bench.mixer_out = [(ZERO_EQ, ZERO_EQ)] * mimo.LATENCY
    bench.phase_drop = 0.0
    await bench.start()
    await bench.traffic(1400, density=0.8, invalid=0.02)
    bench.next_load = cfg_words(mode=adapt.MODE_DD, mu_cma=4, mu_dd=5, period=2)
    await bench.traffic(800, density=0.8, invalid=0.02)
    await bench.flush()
    assert 2 in bench.stats["modes"]
    assert bench.stats["reinit"] == 0
    assert adapt.metric(*bench.model.bank) > 3000
