import os
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from dsc_model import adapt, fixed, regs
from dsc_model.chain import DscModel
from dsc_tb.apb import ApbMaster
from dsc_tb.env import BusMonitor

CLOCK_PS = 2500
NUM_CFG = 64

P = int(os.environ.get("DSC_P", "16"))
N = int(os.environ.get("DSC_N", "256"))
MODE = os.environ.get("DSC_REGS_MODE", "top")
# seed 1 keeps each case's own stream; every further seed moves all of them
SEED_OFFSET = 1000 * (int(os.environ.get("DSC_SEED", "1")) - 1)
# chain latency in words to the last built unit (CHAIN_LATENCY, Architecture, Latency)
CHAIN_LATENCY_TABLE = {(160, 2048): 122, (16, 256): 127, (20, 256): 128}
CHAIN_LATENCY = CHAIN_LATENCY_TABLE[(P, N)]
# words before the first CD word reaches the equalizer units (FE_LATENCY + CD_LATENCY, Architecture, Latency)
CD_OUTPUT_LATENCY = {(160, 2048): 9 + 64, (16, 256): 9 + 57, (20, 256): 9 + 58}[(P, N)]

ADDR = {r.name: r.addr for r in regs.register_table(P, N)}
STAT_REGS = [r for r in regs.register_table(P, N) if 0x200 <= r.addr < 0x300]
STAT_INDEX = {r.name: (r.addr - 0x200) // 4 for r in STAT_REGS}
# transfers that use the status words or the tap read data
STAT_ADDRS = {r.addr for r in STAT_REGS} | {ADDR[name] for name in ("EQ_TAP_CMD", "EQ_TAP_RRE", "EQ_TAP_RIM")}
# SEQ_CTRL.ENABLE (Acquisition sequencer, States)
SEQ_ENABLE = 0x1


def stat_flat(values):
    word = 0
    for reg in STAT_REGS:
        word |= (values[reg.name] & reg.mask) << (32 * STAT_INDEX[reg.name])
    return word


def now_cycle():
    return int(get_sim_time("ps")) // CLOCK_PS


def bits(handle):
    value = handle.value
    if not value.is_resolvable:
        raise AssertionError(f"{handle._path} is unresolved: {value}")
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def find_ctrl(dut):
    if MODE == "ctrl":
        return dut
    for name in ("u_ctrl", "u_regs", "ctrl"):
        try:
            handle = getattr(dut, name)
            handle.cfg_committed
            return handle
        except AttributeError:
            pass
    for handle in dut:
        try:
            handle.cfg_committed
            return handle
        except (AttributeError, TypeError):
            continue
    raise AssertionError("no dsc_ctrl instance with cfg_committed under the top")


class RegBench:
    """Clock, resets, ADC stimulus and a cycle scoreboard of the register file.

    Every cycle the scoreboard feeds what happened at the pins to the
    register model and compares each completed APB transfer, irq and the
    committed set with it. In the ctrl harness the bench also stands in for
    the tick root and the chain: root_tick and root_rst follow the ADC valid
    and the resets by one cycle, and the done inputs carry the output
    register of a last unit with latency CHAIN_LATENCY, two cycles after the
    root tick.
    """

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ctrl = find_ctrl(dut)
        self.model = regs.RegModel(P, N, CHAIN_LATENCY)
        self.apb = ApbMaster(dut)
        self.errors = []
        self.traffic = "off"
        self.density = 0.7
        self.plan = {}
        self.presented = {}
        self.events_plan = {}
        self.commit_log = []
        self.done_cycles = []
        self.clashes = {}
        self.stat_random = False
        self._setup = None
        self._released = None
        self._complete_at = None
        self.waits = 0
        self._tick_word = None
        self._tick_now = None
        self._done_pipe = [(0, 0, 0, 0)] * 2
        self._chain_loaded = False
        self._compared = None
        self.fe = None
        self.cd = None
        self._prev = dict(rst=1, srst=0, adc=0)
        self._root_epochs = []

    # setup

    async def start(self, reset_cycles=6):
        dut = self.dut
        dut.rst.value = 1
        if MODE == "top":
            dut.s_adc_valid.value = 0
            dut.s_adc_data.value = 0
        else:
            dut.stat_words.value = 0
            dut.tap_rdata.value = 0
            dut.own_words.value = 0
            dut.own_value.value = 0
            self._drive_ctrl_inputs(0, 0, (0, 0, 0, 0), 0)
        # rst must be in place before the first edge, where the checkers start sampling
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        cocotb.start_soon(self._driver())
        cocotb.start_soon(self._scoreboard())
        if MODE == "top":
            self._attach_monitors()
        await self.hw_reset(reset_cycles)

    def _attach_monitors(self):
        fe = self.dut.u_fe
        cd = self.dut.u_cd
        self.fe = BusMonitor(fe.tick, fe.m_fe_valid, fe.m_fe_first, fe.m_fe_epoch, [fe.m_fe_x, fe.m_fe_y], P, 10)
        self.cd = BusMonitor(cd.tick, cd.m_cd_valid, cd.m_cd_first, cd.m_cd_epoch, [cd.m_cd_x, cd.m_cd_y], P, 10)

    async def hw_reset(self, cycles=6):
        await RisingEdge(self.dut.clk)
        self.dut.rst.value = 1
        await self.cycles(cycles)
        self.dut.rst.value = 0

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def check(self):
        if self.errors:
            raise AssertionError(f"{len(self.errors)} mismatches, first: " + " | ".join(self.errors[:6]))

    def error(self, text):
        self.errors.append(f"cycle {now_cycle()}: {text}")

    # adc stimulus

    def _want_word(self, cycle):
        if cycle in self.plan:
            return self.plan.pop(cycle)
        if self.traffic == "full":
            return True
        if self.traffic == "random":
            return self.rng.random() < self.density
        return False

    async def _driver(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            cycle = now_cycle()
            valid = self._want_word(cycle)
            if MODE == "top":
                dut.s_adc_valid.value = int(valid)
                if valid:
                    data = self.rng.getrandbits(4 * P * 8)
                    dut.s_adc_data.value = data
                    self.presented[cycle] = data
            else:
                self.presented[cycle] = valid
                self._drive_ctrl_root(cycle)

    def _drive_ctrl_inputs(self, tick, rst, done, events):
        dut = self.dut
        dut.root_tick.value = tick
        dut.root_rst.value = rst
        dut.done_tick.value, dut.done_valid.value, dut.done_first.value, dut.done_epoch.value = done
        dut.events.value = events
        if self.stat_random and self.rng.random() < 0.05:
            values = {n: self.rng.getrandbits(32) for n in STAT_INDEX}
        elif not self.stat_random:
            values = {r.name: r.reset for r in STAT_REGS}
        else:
            return
        dut.stat_words.value = stat_flat(values)
        dut.tap_rdata.value = self.rng.getrandbits(48) if self.stat_random else 0

    def _drive_ctrl_root(self, cycle):
        prev = self._prev
        in_reset = prev["rst"] or prev["srst"]
        tick = int(prev["adc"] and not in_reset)
        if in_reset:
            self._root_epochs = []
            self._done_pipe = [(0, 0, 0, 0)] * 2
        done = (0, 0, 0, 0)
        if tick:
            word = len(self._root_epochs)
            self._root_epochs.append(None)
            self._tick_now = word
            out = word - 1 - CHAIN_LATENCY
            if out >= 0:
                block = out // 10
                latch = regs.latch_word(block, P, N)
                epoch = self._root_epochs[latch] if block >= 1 else 0
                done = (1, 1, int(out % 10 == 0), epoch or 0)
            else:
                done = (1, 0, 0, 0)
        self._done_pipe.append(done)
        self._drive_ctrl_inputs(tick, int(in_reset), self._done_pipe.pop(0), self.events_plan.pop(cycle, 0))

    # scoreboard

    async def _scoreboard(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            try:
                self._score_cycle(now_cycle())
            except AssertionError as exc:
                self.error(str(exc))

    def _score_cycle(self, cycle):
        dut = self.dut
        ctrl = self.ctrl
        model = self.model
        adc = self.presented.pop(cycle, None)
        # root_epoch is valid in the cycle after the root tick
        if self._tick_word is not None and self._tick_word < len(self._root_epochs):
            epoch = bits(ctrl.root_epoch)
            self._root_epochs[self._tick_word] = epoch
            if not model.srst and not bits(dut.rst):
                first = bits(ctrl.root_first)
                if (first, epoch) != (int(self._tick_word % 10 == 0), model.epoch):
                    self.error(f"root word {self._tick_word}: first {first} epoch {epoch}, model epoch {model.epoch}")
        self._tick_word, self._tick_now = self._tick_now, None

        if bits(dut.rst):
            if bits(dut.s_apb_pready):
                self.error("PREADY high during rst")
            model.hw_reset()
            self._setup = None
            # a dp transfer sampled in the last rst cycle, held or set up there, completes in the
            # fourth cycle after it
            self._released = cycle
            reg = model.by_addr.get(bits(dut.s_apb_paddr)) if bits(dut.s_apb_psel) else None
            self._complete_at = cycle + 4 if reg and reg.datapath else None
            self._prev = dict(rst=1, srst=0, adc=int(bool(adc)))
            self._sample_monitors()
            return
        if model.in_hw_reset:
            model.hw_release()

        # outputs at the start of the cycle
        irq = bits(dut.irq)
        if irq != int(model.irq):
            state = f"status 0x{model.irq_status:x} enable 0x{model.irq_enable:x}"
            self.error(f"irq {irq}, model {int(model.irq)} ({state})")
        srst = bits(ctrl.srst) if MODE == "ctrl" else int(model.srst)
        if srst != int(model.srst):
            self.error(f"srst {srst}, CTRL.SRST {int(model.srst)}")
        # the wide committed bus is compared when the model changes it and every eighth cycle
        if not model.srst and (model.view is not self._compared or cycle % 8 == 0):
            committed = bits(ctrl.cfg_committed)
            if committed != self._flat(model.view):
                self.error("cfg_committed: " + self._diff(committed, model.view))
            self._compared = model.view

        tap_port = (bits(ctrl.tap_addr), bits(ctrl.tap_wdata), bits(ctrl.tap_cmd_valid))
        direct = model.direct
        wdata = direct["EQ_TAP_WIM"] << 24 | direct["EQ_TAP_WRE"]
        tap_model = (direct["EQ_TAP_ADDR"], wdata, int(bool(model.tap_command)))
        if tap_port != tap_model or (model.tap_command and bits(ctrl.tap_cmd) != model.tap_command):
            self.error(f"tap port (addr, wdata, cmd_valid) {tap_port}, model {tap_model} command {model.tap_command}")

        access = None
        psel = bits(dut.s_apb_psel)
        if psel and bits(dut.s_apb_paddr) in STAT_ADDRS:
            stat_words = bits(ctrl.stat_words)
            for name, index in STAT_INDEX.items():
                model.stat[name] = (stat_words >> (32 * index)) & 0xFFFF_FFFF
            tap = bits(ctrl.tap_rdata)
            model.stat["EQ_TAP_RRE"] = tap & 0xFF_FFFF
            model.stat["EQ_TAP_RIM"] = tap >> 24
        if psel and not bits(dut.s_apb_penable):
            addr = bits(dut.s_apb_paddr)
            self._setup = (addr, model.read_view(addr))
            # a dp access set up in the two cycles after the last rst cycle or the write that clears SRST
            # waits until it has been sampled in the third and completes in the fourth (Interface, Wait
            # states after a reset)
            reg = model.by_addr.get(addr)
            since = None if self._released is None else cycle - self._released
            self._complete_at = self._released + 4 if reg and reg.datapath and since in (1, 2) else None
        if psel and bits(dut.s_apb_penable):
            if not bits(dut.s_apb_pready):
                if self._complete_at is None or cycle >= self._complete_at:
                    self.error("wait state outside the release of a reset")
                else:
                    self.waits += 1
                    self._setup = (bits(dut.s_apb_paddr), model.read_view(bits(dut.s_apb_paddr)))
            else:
                if self._complete_at is not None and cycle != self._complete_at:
                    self.error(f"dp access after a reset completed in cycle {cycle}, not {self._complete_at}")
                self._complete_at = None
                addr = bits(dut.s_apb_paddr)
                data = bits(dut.s_apb_pwdata) if bits(dut.s_apb_pwrite) else None
                access = (addr, data)

        loaded = model.busy and bits(ctrl.done_tick) and bits(ctrl.done_valid) and bits(ctrl.done_first)
        if loaded and bits(ctrl.done_epoch) == model.epoch:
            self._chain_loaded = True
        events = bits(ctrl.events) & 0xFE

        pending_before = model.pending is not None
        words_before = model.words
        latches_before = len(model.latches)
        srst_before = model.srst
        done_before = model.done_count
        payload = adc if isinstance(adc, int) else None
        result = model.cycle(access=access, adc_valid=bool(adc), events=events, payload=payload)
        ticked = model.words > words_before
        if access and access[1] is not None and access[0] == ADDR["IRQ_STATUS"]:
            raised = model.last_events & access[1]
            for bit in range(8):
                if raised >> bit & 1:
                    self.clashes[bit] = self.clashes.get(bit, 0) + 1
        if model.done_count > done_before:
            self.done_cycles.append(cycle)
            if not self._chain_loaded:
                self.error("commit released before the last unit showed the first word of its block")
            self._chain_loaded = False

        if access is not None:
            addr, data = access
            err = bits(dut.s_apb_pslverr)
            if srst_before and addr == ADDR["CTRL"] and data is not None and not data & 1 and not err:
                self._released = cycle
            if data is None:
                rdata = bits(dut.s_apb_prdata)
                # a read returns the register as it was in its setup cycle
                if not result[1] and self._setup and self._setup[0] == addr:
                    result = (self._setup[1], False)
                if result[0] is None:
                    # value from outside the register file: reserved bits and error only
                    result = (rdata & self.model.by_addr[addr].mask, result[1])
                if (rdata, bool(err)) != result:
                    self.error(
                        f"read 0x{addr:03x}: got (0x{rdata:x}, {err}), model (0x{result[0]:x}, {int(result[1])})"
                    )
            elif bool(err) != result[1]:
                self.error(f"write 0x{addr:03x} = 0x{data:x}: PSLVERR {err}, model {int(result[1])}")
            if data is not None and addr == ADDR["COMMIT"] and data & 1 and not result[1]:
                self.commit_log.append(dict(cycle=cycle, word=words_before, tick=ticked, pending=pending_before))
        if len(model.latches) > latches_before and self.commit_log:
            self.commit_log[-1].setdefault("latch", model.latches[-1])

        self._sample_monitors()
        self._prev = dict(rst=0, srst=srst, adc=int(bool(adc)))

    def _sample_monitors(self):
        # a bus restarts when the reset reaches its unit, a few cycles after rst or SRST
        if self.fe is None:
            return
        for monitor, unit in ((self.fe, self.dut.u_fe), (self.cd, self.dut.u_cd)):
            if bits(unit.rst):
                monitor.clear()
            else:
                monitor.sample()

    @staticmethod
    def _flat(values):
        word = 0
        for name, value in values.items():
            index = (ADDR[name] - 0x100) // 4
            word |= (value & 0xFFFF_FFFF) << (32 * index)
        return word

    @staticmethod
    def _diff(flat, values):
        out = []
        for index in range(NUM_CFG):
            got = (flat >> (32 * index)) & 0xFFFF_FFFF
            name = next((n for n in values if ADDR[n] == 0x100 + 4 * index), None)
            want = values[name] if name else 0
            if got != want:
                out.append(f"{name or hex(0x100 + 4 * index)} 0x{got:x} not 0x{want:x}")
        return ", ".join(out[:4])

    # helpers for tests

    async def read(self, name):
        return await self.apb.read(ADDR[name] if isinstance(name, str) else name)

    async def write(self, name, value):
        return await self.apb.write(ADDR[name] if isinstance(name, str) else name, value)

    async def settle(self):
        """Stop the ADC words and wait until the root has ticked the last one."""
        self.traffic = "off"
        self.plan = {}
        await self.cycles(3)

    async def send_words(self, count):
        """Send count words back to back from a quiet input."""
        start = now_cycle() + 1
        for i in range(count):
            self.plan[start + i] = True
        await self.cycles(count + 2)

    async def run_words(self, count, traffic="random"):
        """Keep the given traffic until count more words have been ticked."""
        target = self.model.words + count
        self.traffic = traffic
        while self.model.words < target:
            await RisingEdge(self.dut.clk)
        self.traffic = "off"

    async def wait_idle_tracker(self, limit=4000):
        """Run traffic until no commit is pending or in flight."""
        self.traffic = "random"
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if not self.model.busy and self.model.pending is None:
                self.traffic = "off"
                return
        raise AssertionError("commit tracker still busy")

    async def commit_at_word(self, word, same_cycle):
        """Issue COMMIT from a quiet input so that it completes just before the root tick of word.

        With same_cycle the access phase is the cycle of that root tick,
        otherwise the word arrives in the access cycle and ticks one cycle
        after it. The words before are sent back to back.
        """
        await self.settle()
        missing = word - self.model.words
        assert missing >= 0, (word, self.model.words)
        if missing:
            await self.send_words(missing)
        assert self.model.words == word
        await RisingEdge(self.dut.clk)
        c1 = now_cycle() + 1
        if same_cycle:
            self.plan[c1] = True
        else:
            self.plan[c1 + 1] = True
        await RisingEdge(self.dut.clk)
        result = await self.apb.write(ADDR["COMMIT"], 1, aligned=True)
        return result


async def make_bench(dut, seed=1):
    bench = RegBench(dut, seed + SEED_OFFSET)
    await bench.start()
    return bench


def expected_block(word):
    return max(1, -(-(word + regs.lead(P, N)) // 10))


def random_shadow(rng):
    """Random shadow values with the sequencer left disabled.

    The commit model does not play the sequencer, so an enabled sequencer on
    dsc_top would latch its owned fields at latch points of its own.
    """
    values = {r.name: rng.getrandbits(32) & r.mask for r in regs.register_table(P, N) if r.shadow}
    values["SEQ_CTRL"] &= ~SEQ_ENABLE
    return values


async def write_shadow(bench, values):
    await bench.apb.burst([(ADDR[name], value) for name, value in values.items()])


async def wait_latch(bench, count, traffic="random", limit=3000):
    bench.traffic = traffic
    for _ in range(limit):
        if len(bench.model.latches) >= count:
            break
        await RisingEdge(bench.dut.clk)
    bench.traffic = "off"
    m = bench.model
    assert len(m.latches) >= count, (
        f"commit never latched: words {m.words} latches {m.latches} busy {m.busy} pending {m.pending is not None}"
        f" commits {bench.commit_log[-2:]} dones {bench.done_cycles[-3:]}"
    )


def check_buses(bench):
    """FE and CD sideband against the commit schedule of the model."""
    if bench.fe is None:
        return
    lead = regs.lead(P, N)
    latched = sorted(b for b in bench.model.configs if b >= 1)
    fe = bench.fe.words
    assert len(fe) <= bench.model.words
    for w, (first, epoch, _) in enumerate(fe):
        want_epoch = sum(1 for b in latched if 10 * b - lead <= w) % 4
        assert first == int(w % 10 == 0), f"FE word {w} first {first}"
        assert epoch == want_epoch, f"FE word {w} epoch {epoch}, schedule {want_epoch}"
    for w, (first, epoch, _) in enumerate(bench.cd.words):
        b = w // 10
        want_epoch = sum(1 for c in latched if c <= b) % 4
        assert first == int(w % 10 == 0), f"CD word {w} first {first}"
        assert epoch == want_epoch, f"CD word {w} (block {b}) epoch {epoch}, schedule {want_epoch}"


def check_datapath(bench, min_blocks):
    """FE and CD words exactly against the chain model, with the committed sets of the register model."""
    words = bench.model.accepted
    adc = np.array([fixed.unpack(w, 4 * P, 8).reshape(4, P) for w in words])
    out = DscModel(P, N).run(adc, configs=bench.model.configs)
    fe = bench.fe.words
    cd = bench.cd.words
    assert fe and len(cd) >= 10 * min_blocks, f"{len(fe)} FE and {len(cd)} CD words"
    for w, (_, _, (x, y)) in enumerate(fe):
        assert np.array_equal(x, out.fe_x[w]) and np.array_equal(y, out.fe_y[w]), f"FE word {w} differs"
    for w, (_, _, (x, y)) in enumerate(cd[: len(out.cd_x)]):
        assert np.array_equal(x, out.cd_x[w]) and np.array_equal(y, out.cd_y[w]), f"CD word {w} differs"


def check_top(bench, min_blocks=0):
    """Sideband, and on dsc_top the FE and CD data against the chain model."""
    check_buses(bench)
    if MODE == "top":
        check_datapath(bench, min_blocks)


# tests


@cocotb.test()
async def reset_values(dut):
    bench = await make_bench(dut, 11)
    for reg in regs.register_table(P, N):
        data, err = await bench.read(reg.name)
        expected = 0 if reg.access == "WO" else reg.reset
        if reg.name in regs.EXTERNAL:
            expected = data & reg.mask
        assert (data, err) == (expected, False), f"{reg.name} (0x{data:x}, {err}), reset 0x{expected:x}"
    bench.check()


@cocotb.test()
async def tap_snapshot_reset(dut):
    bench = await make_bench(dut, 25)
    for name in regs.EXTERNAL:
        data, err = await bench.read(name)
        assert (data, err) == (0, False), f"{name} reads 0x{data:x} after reset"
    bench.check()


@cocotb.test()
async def access_types(dut):
    bench = await make_bench(dut, 12)
    rng = bench.rng
    for reg in regs.register_table(P, N):
        if reg.name in ("CTRL", "COMMIT"):
            continue
        before = bench.model.value(reg.name)
        for pattern in (0xFFFF_FFFF, 0, rng.getrandbits(32), rng.getrandbits(32)):
            _, err = await bench.write(reg.name, pattern)
            data, rerr = await bench.read(reg.name)
            assert not rerr, reg.name
            if reg.access == "RO":
                assert err, f"write to read-only {reg.name} accepted"
                if before is not None and reg.name not in regs.READ_ACTION:
                    assert data == before & reg.mask, f"{reg.name} changed by a refused write"
            elif reg.access == "WO":
                # on dsc_top a tap command waits for a tick, so with no words the next write meets
                # TAP_BUSY and is refused; the scoreboard checks every PSLVERR against the model
                assert data == 0, reg.name
                assert not err or reg.name == "EQ_TAP_CMD", reg.name
            elif reg.access == "W1C":
                assert not err and data == 0, reg.name
            else:
                assert not err, reg.name
                assert data == pattern & reg.mask, f"{reg.name} wrote 0x{pattern:x}, read 0x{data:x}"
    assert await bench.read("COMMIT") == (0, False)
    assert (await bench.write("COMMIT", 0)).error is False
    assert (await bench.read("STATUS")).data & regs.STATUS_PENDING == 0, "COMMIT of 0 requested a commit"
    assert (await bench.write("CTRL", 0xFFFF_FFFF)).error is False
    assert (await bench.read("CTRL")).data == 1
    assert (await bench.read("STATUS")).data & regs.STATUS_SRST_ACTIVE
    await bench.write("CTRL", 0)
    assert (await bench.read("STATUS")).data & regs.STATUS_SRST_ACTIVE == 0
    bench.check()


@cocotb.test()
async def unmapped_and_unaligned(dut):
    bench = await make_bench(dut, 13)
    rng = bench.rng
    mapped = set(ADDR.values())
    await write_shadow(bench, random_shadow(rng))
    await bench.write("IRQ_ENABLE", rng.getrandbits(32))
    snapshot = {r.name: bench.model.value(r.name) for r in regs.register_table(P, N)}
    refused = 0
    for addr in range(0, 0x1000, 4):
        if addr in mapped:
            continue
        r = await bench.apb.read(addr)
        w = await bench.apb.write(addr, rng.getrandbits(32))
        refused += r == (0, True) and w.error
    assert refused == 0x400 - len(mapped), f"{0x400 - len(mapped) - refused} unmapped addresses answered"
    for addr in sorted(mapped):
        for offset in (1, 2, 3):
            r = await bench.apb.read(addr + offset)
            w = await bench.apb.write(addr + offset, 0xFFFF_FFFF)
            assert r == (0, True) and w.error, f"unaligned 0x{addr + offset:03x} answered"
    for reg in regs.register_table(P, N):
        if reg.access != "WO" and snapshot[reg.name] is not None:
            assert await bench.read(reg.name) == (snapshot[reg.name], False), f"{reg.name} changed"
    bench.check()


@cocotb.test()
async def pready_during_reset(dut):
    bench = await make_bench(dut, 14)
    await bench.write("FE_GAIN_Y", 0x77)
    bench.traffic = "random"
    await RisingEdge(dut.clk)
    dut.rst.value = 1
    await bench.cycles(2)

    # a transfer started in rst waits and completes in the cycle after release
    task = cocotb.start_soon(bench.apb.read(ADDR["FE_GAIN_Y"]))
    await bench.cycles(6)
    assert not task.done(), "a transfer completed during rst"
    dut.rst.value = 0
    released = now_cycle()
    result = await task
    assert result == (0x1000, False), "register file kept a value through rst"
    assert now_cycle() - released == 1, f"completed {now_cycle() - released} cycles after release"

    # an access phase in the first cycle after rst
    await RisingEdge(dut.clk)
    dut.rst.value = 1
    await bench.cycles(4)
    await RisingEdge(dut.clk)
    dut.rst.value = 0
    task = cocotb.start_soon(bench.apb.write(ADDR["FE_GAIN_X"], 0x1234, aligned=True))
    result = await task
    assert result.error is False
    assert (await bench.read("FE_GAIN_X")).data == 0x1234
    await bench.settle()
    bench.check()
    check_buses(bench)


@cocotb.test()
async def read_held_across_reset(dut):
    bench = await make_bench(dut, 22)
    for setup_in_reset, back_to_back in ((True, False), (False, False), (False, True)):
        for name in ("FE_SKEW", "FE_GAIN_X", "IRQ_ENABLE"):
            await bench.write(name, 0x0A0B_0C0D)
            if back_to_back:
                task = cocotb.start_soon(bench.apb.read(ADDR[name]))
            else:
                await RisingEdge(dut.clk)
                task = cocotb.start_soon(bench.apb.read(ADDR[name], aligned=True))
            if not setup_in_reset:
                await RisingEdge(dut.clk)
            dut.rst.value = 1
            await bench.cycles(3)
            dut.rst.value = 0
            data, err = await task
            reset = bench.model.by_name[name].reset
            assert (data, err) == (reset, False), f"{name}: read 0x{data:x} after rst, reset value 0x{reset:x}"
    bench.check()


class PinLog:
    """rst and the ADC valid of every cycle, sampled in the read-only phase."""

    def __init__(self, dut):
        self.dut = dut
        self.rows = {}
        self.task = cocotb.start_soon(self._sample())

    async def _sample(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            adc = bits(dut.s_adc_valid) if MODE == "top" else 0
            self.rows[now_cycle()] = dict(rst=bits(dut.rst), adc=adc)

    def unit_ticks(self, start):
        """Cycles of the unit ticks of the words presented from cycle start on with rst low (Architecture, Latency)."""
        return [c + 2 for c, row in sorted(self.rows.items()) if c >= start and row["adc"] and not row["rst"]]


def log_strobes(bench):
    """(cycle, index) of every stat_read_valid from now on, and the task that samples them."""
    strobes = []

    async def sample():
        while True:
            await RisingEdge(bench.dut.clk)
            await ReadOnly()
            if bits(bench.ctrl.stat_read_valid):
                strobes.append((now_cycle(), bits(bench.ctrl.stat_read_index)))

    return strobes, cocotb.start_soon(sample())


async def timed(bench, addr, data=None, aligned=False):
    """One transfer through the bench's master, with end the cycle in which it completed."""
    rdata, error = await bench.apb.transfer(addr, data, aligned)
    return dict(rdata=rdata, error=error, end=now_cycle() - 1)


async def timed_burst(bench, ops):
    return [await timed(bench, addr, data) for addr, data in ops]


def read_taken(transfer):
    # the read data is taken in the setup cycle or in the last wait state
    return transfer["end"] - 1


def executing_tick(command, ticks):
    """The tap command is executed at the first unit tick from the second cycle after its access cycle on."""
    return next((t for t in ticks if t >= command["end"] + 2), None)


def tap_busy_errors(command, reads, ticks):
    """TAP_BUSY of each EQ_STATUS read: set from the cycle after the command write through the executing tick."""
    errors = []
    executing = executing_tick(command, ticks)
    for read in reads:
        taken = read_taken(read)
        want = int(taken >= command["end"] + 1 and (executing is None or taken <= executing))
        seen = read["rdata"] >> 3 & 1
        if read["error"]:
            errors.append(f"EQ_STATUS taken in a + {taken - command['end']}: PSLVERR")
        elif seen != want:
            where = f"a + {taken - command['end']}"
            tick = "no tick" if executing is None else f"tick a + {executing - command['end']}"
            errors.append(f"EQ_STATUS taken in {where} ({tick}): TAP_BUSY {seen}, expected {want}")
    return errors, executing


def bank_model(ticks, commands):
    """Adaptation model stepped on each unit tick since the reset, before any CD word reaches the unit.

    commands maps the index of the executing tick to (bits, addr, wdata).
    """
    assert len(ticks) < CD_OUTPUT_LATENCY, f"{len(ticks)} words since the reset reach the equalizer"
    model = adapt.AdaptModel(P)
    lanes = np.zeros(P, dtype=np.int64)
    symbols = np.zeros(P // 2, dtype=np.int64)
    for n in range(len(ticks)):
        idle_cd = (0, (lanes, lanes), (lanes, lanes))
        idle_eq = (0, 0, 0, (symbols, symbols), (symbols, symbols))
        model.step(idle_cd, idle_eq, (0, symbols, symbols), adapt.CFG_RESET, commands.get(n))
    return model


async def read_snapshot(bench, taps):
    values = {}
    for tap in taps:
        assert (await bench.write("EQ_TAP_ADDR", tap)).error is False
        real, imaginary = await bench.read("EQ_TAP_RRE"), await bench.read("EQ_TAP_RIM")
        assert not real.error and not imaginary.error, f"snapshot read of tap {tap} refused"
        values[tap] = imaginary.data << 24 | real.data
    return values


def snapshot_errors(seen, model, where):
    errors = []
    for tap, value in seen.items():
        want = model.read_tap(tap)
        if value != want:
            errors.append(f"{where}: snapshot tap {tap} is (0x{value & 0xFF_FFFF:x}, 0x{value >> 24:x}),"
                          f" model (0x{want & 0xFF_FFFF:x}, 0x{want >> 24:x})")
    return errors


def check_start_setting():
    # Equalizer adaptation, Start setting: the real parts of XX tap 7 and YY tap 7 are 2^22
    model = bank_model([0], {0: (adapt.CMD_SNAP, 0, 0)})
    start = {7: 1 << 22, 52: 1 << 22, 0: 0, 22: 0, 37: 0}
    for tap, real in start.items():
        assert model.read_tap(tap) == real, f"model start tap {tap} 0x{model.read_tap(tap):x}"


async def reset_with_transfer(bench, length, placement, addr, data=None, stop_words=False):
    """Hold rst for length cycles, s to e, with one transfer set up in s - 1 ("held") or in e + placement.

    With stop_words no ADC word is presented from s on. Returns e and the task of the timed transfer.
    """
    dut = bench.dut
    await RisingEdge(dut.clk)
    task = None
    if placement == "held":
        task = cocotb.start_soon(timed(bench, addr, data, aligned=True))
        await RisingEdge(dut.clk)
    dut.rst.value = 1
    if stop_words:
        bench.traffic = "off"
    last = now_cycle() + length - 1
    await bench.cycles(length - 1)
    if placement == 0:
        task = cocotb.start_soon(timed(bench, addr, data, aligned=True))
    await RisingEdge(dut.clk)
    dut.rst.value = 0
    if task is None:
        await bench.cycles(placement - 1)
        task = cocotb.start_soon(timed(bench, addr, data, aligned=True))
    return last, task


# wait states after rst of a dp access (Interface, Wait states after a reset, with e the last rst cycle)
DP_WAITS = {"held": 3, 0: 3, 1: 2, 2: 1, 3: 0}


def placed(placement):
    return "held through rst" if placement == "held" else f"set up in e + {placement}"


def master_waits(length, placement, datapath):
    """Cycles with PREADY low in the access phase as ApbMaster counts them, the rst cycles included."""
    in_reset = length if placement == "held" else 0
    return in_reset + (DP_WAITS[placement] if datapath else 0)


def check_waits(bench, before, length, placement, datapath, where):
    seen = bench.apb.wait_cycles - before
    want = master_waits(length, placement, datapath)
    if seen != want:
        bench.error(f"{where}: PREADY low in {seen} access cycles, expected {want}")


@cocotb.test()
async def hw_reset_wait_states(dut):
    """Transfers held through rst or set up in its last cycle or the three after it, for resets of 1 to 6 cycles."""
    bench = await make_bench(dut, 30)
    rng = bench.rng
    strobes, sampler = log_strobes(bench)
    every = list(DP_WAITS)
    early = ["held", 0, 1, 2]
    unmapped = [a for a in range(0x200, 0x400, 4) if a not in bench.model.by_addr]
    stat_hole = min(a for a in unmapped if a < 0x300)
    direct_hole = min(a for a in unmapped if a >= 0x300)
    # register or address, write data or None, placements
    cases = [
        ("HOP_COUNT", None, every),
        ("SEQ_STATE", None, every),
        ("EQ_TAP_ADDR", 0x2A, every),
        ("STATUS", None, every),
        ("IRQ_ENABLE", 0x5, every),
        ("SEQ_TIMEOUT_COUNT", None, early),
        ("MON_LOL_COUNT", None, early),
        ("MON_TAP", None, early),
        (stat_hole, None, ["held", 0]),
        (direct_hole, 0x1, ["held", 0]),
        (ADDR["FE_STAT_COUNT"] + 2, None, ["held", 0]),
        (ADDR["EQ_TAP_ADDR"] + 1, 0x1, ["held", 0]),
    ]
    for length in range(1, 7):
        for name, data, placements in cases:
            addr = ADDR[name] if isinstance(name, str) else name
            reg = bench.model.by_addr.get(addr)
            label = name if reg else f"0x{addr:03x}"
            for placement in placements:
                bench.traffic = "random"
                await bench.cycles(rng.randrange(4, 12))
                value = None if data is None else rng.getrandbits(32)
                where = f"rst of {length}, {label} {placed(placement)}"
                before = bench.apb.wait_cycles
                last, task = await reset_with_transfer(bench, length, placement, addr, value)
                transfer = await task
                check_waits(bench, before, length, placement, reg is not None and reg.datapath, where)

                # unmapped and unaligned addresses in the dp windows
                if reg is None:
                    refused = transfer["error"] and (value is not None or transfer["rdata"] == 0)
                    if not refused:
                        bench.error(f"{where}: completed with (0x{transfer['rdata'] or 0:x}, {transfer['error']})")
                    continue
                if transfer["error"]:
                    bench.error(f"{where}: PSLVERR")

                # the clear on read and the pointer advance act in e + 3 only
                if name in regs.READ_ACTION:
                    after = [s for s in strobes if s[0] > last]
                    if after != [(last + 3, STAT_INDEX[name])]:
                        shown = [(c - last, index) for c, index in after]
                        bench.error(f"{where}: read strobes (e + n, index) {shown}, expected [(3, {STAT_INDEX[name]})]")
                    if MODE == "top" and transfer["rdata"] != reg.reset:
                        bench.error(f"{where}: read 0x{transfer['rdata']:x}, reset value 0x{reg.reset:x}")
                if name == "MON_TAP" and MODE == "top":
                    pointer = (await bench.read("MON_TAP")).data >> 24 & 0x3F
                    if pointer != 1:
                        bench.error(f"{where}: next MON_TAP read shows tap {pointer}, expected 1")
                if value is not None and await bench.read(name) != (value & reg.mask, False):
                    bench.error(f"{where}: write of 0x{value:x} lost")
    sampler.cancel()
    bench.traffic = "off"
    await bench.settle()
    bench.check()


@cocotb.test()
async def tap_busy_after_command(dut):
    """TAP_BUSY in every EQ_STATUS read from the one set up right after an EQ_TAP_CMD write to the executing tick."""
    bench = await make_bench(dut, 31)
    log = PinLog(dut)
    start = now_cycle()
    await bench.cycles(6)
    staged = (7, 0x12_3456, 0x65_4321)
    # command, words presented relative to the access cycle a of the write, back-to-back reads
    rounds = [
        (adapt.CMD_SNAP, [13], 12),
        (adapt.CMD_WRITE, [-1, 12], 12),
        (adapt.CMD_SNAP, [0], 4),
        (adapt.CMD_INIT, [9], 8),
        (adapt.CMD_SNAP, [1], 4),
    ]
    commands = {}
    snapshots = []
    for command, words, reads in rounds:
        if command == adapt.CMD_WRITE:
            names = ("EQ_TAP_ADDR", "EQ_TAP_WRE", "EQ_TAP_WIM")
            await bench.apb.burst([(ADDR[name], value) for name, value in zip(names, staged)])
        await RisingEdge(dut.clk)
        access = now_cycle() + 2
        for offset in words:
            bench.plan[access + offset] = True
        await RisingEdge(dut.clk)
        write = await timed(bench, ADDR["EQ_TAP_CMD"], command, aligned=True)
        direct = dict(bench.model.direct)
        status = await timed_burst(bench, [(ADDR["EQ_STATUS"], None)] * reads)
        await bench.cycles(4)
        assert write["end"] == access, write
        assert status[0]["end"] == access + 2, status[0]
        if write["error"]:
            bench.error(f"command {command} refused")
        found, executing = tap_busy_errors(write, status, log.unit_ticks(start))
        for text in found:
            bench.error(f"command {command}: {text}")
        ticks = log.unit_ticks(start)
        if executing is not None:
            wdata = direct["EQ_TAP_WIM"] << 24 | direct["EQ_TAP_WRE"]
            commands[ticks.index(executing)] = (command, direct["EQ_TAP_ADDR"], wdata)
        if command == adapt.CMD_SNAP:
            seen = await read_snapshot(bench, range(64))
            snapshots.append((seen, list(commands.items())))
            await bench.write("EQ_TAP_ADDR", 0)
    for index, (seen, executed) in enumerate(snapshots):
        if not executed:
            bench.error(f"snapshot {index}: no command executed")
            continue
        model = bank_model(log.unit_ticks(start)[: executed[-1][0] + 1], dict(executed))
        for text in snapshot_errors(seen, model, f"snapshot {index}"):
            bench.error(text)
    check_start_setting()
    bench.check()


@cocotb.test()
async def tap_command_at_reset_end(dut):
    """EQ_TAP_CMD held through rst or set up in its last cycle and the three after it: held, then executed."""
    bench = await make_bench(dut, 32)
    log = PinLog(dut)
    rng = bench.rng
    placements = {adapt.CMD_SNAP: list(DP_WAITS), adapt.CMD_WRITE: ["held", 0], adapt.CMD_INIT: ["held", 0]}
    for length in range(1, 7):
        for command, where_list in placements.items():
            for placement in where_list:
                # after a 1-cycle rst the held write also meets a TAP_BUSY left set before the reset
                for stale in (False, True) if (length, placement) == (1, "held") else (False,):
                    where = f"rst of {length}, command {command} {placed(placement)}"
                    await bench.run_words(rng.randrange(3, 15), "full")
                    if stale:
                        where += ", TAP_BUSY set before rst"
                        await bench.settle()
                        if (await bench.write("EQ_TAP_CMD", adapt.CMD_SNAP)).error:
                            bench.error(f"{where}: SNAP before the reset refused")
                        if not (await bench.read("EQ_STATUS")).data & regs.TAP_BUSY:
                            bench.error(f"{where}: TAP_BUSY clear with a command waiting for a word")
                    else:
                        bench.traffic = "full"
                    before = bench.apb.wait_cycles
                    address = ADDR["EQ_TAP_CMD"]
                    last, task = await reset_with_transfer(bench, length, placement, address, command, stop_words=True)
                    write = await task
                    direct = dict(bench.model.direct)
                    check_waits(bench, before, length, placement, True, where)
                    if write["error"]:
                        bench.error(f"{where}: PSLVERR")

                    # no words until TAP_BUSY has been read, then one word
                    status = await timed_burst(bench, [(ADDR["EQ_STATUS"], None)] * 3)
                    await bench.send_words(1)
                    status.append(await timed(bench, ADDR["EQ_STATUS"]))
                    start = last + 1
                    found, executing = tap_busy_errors(write, status, log.unit_ticks(start))
                    for text in found:
                        bench.error(f"{where}: {text}")
                    executed = {}
                    if executing is not None:
                        wdata = direct["EQ_TAP_WIM"] << 24 | direct["EQ_TAP_WRE"]
                        executed[log.unit_ticks(start).index(executing)] = (command, direct["EQ_TAP_ADDR"], wdata)
                    else:
                        bench.error(f"{where}: command never executed")

                    # the bank through a snapshot at the next word
                    if command != adapt.CMD_SNAP:
                        snap = await timed(bench, ADDR["EQ_TAP_CMD"], adapt.CMD_SNAP)
                        if snap["error"]:
                            bench.error(f"{where}: SNAP after the command refused")
                        await bench.send_words(1)
                        ticks = log.unit_ticks(start)
                        executed[ticks.index(executing_tick(snap, ticks))] = (adapt.CMD_SNAP, 0, 0)
                    seen = await read_snapshot(bench, (7, 52, 0, 22))
                    await bench.write("EQ_TAP_ADDR", 0)
                    ticks = log.unit_ticks(start)
                    for text in snapshot_errors(seen, bank_model(ticks, executed), where):
                        bench.error(text)
    check_start_setting()
    await bench.settle()
    bench.check()


@cocotb.test()
async def stat_read_after_short_reset(dut):
    """FE_STAT_COUNT read right after a reset of one and of two cycles under words reads its reset value."""
    bench = await make_bench(dut, 33)
    count = bench.model.by_name["FE_STAT_COUNT"]
    for length in (1, 2):
        for placement in DP_WAITS:
            where = f"rst of {length}, read {placed(placement)}"
            # a statistics window per word
            await bench.write("FE_STAT_CTRL", 0)
            await bench.write("COMMIT", 1)
            await bench.wait_idle_tracker()
            await bench.run_words(20, "full")
            before = await bench.read("FE_STAT_COUNT")
            assert before.data != count.reset, f"{where}: no statistics window before the reset"
            bench.traffic = "full"
            waits = bench.apb.wait_cycles
            last, task = await reset_with_transfer(bench, length, placement, ADDR["FE_STAT_COUNT"])
            read = await task
            check_waits(bench, waits, length, placement, True, where)
            if (read["rdata"], read["error"]) != (count.reset, False):
                bench.error(f"{where}: read (0x{read['rdata']:x}, {read['error']}), reset value 0x{count.reset:x}"
                            f" (0x{before.data:x} before the reset)")
    await bench.settle()
    bench.check()


LEVEL_NAMES = tuple(regs.FORMAT_LEVELS)


def levels_seen(bench):
    """DEMAP_CTRL.FORMAT and the three level words on the committed bus."""
    committed = bits(bench.ctrl.cfg_committed)
    word = lambda name: (committed >> (32 * ((ADDR[name] - 0x100) // 4))) & 0xFFFF_FFFF
    return (word("DEMAP_CTRL") & 1,) + tuple(word(name) for name in LEVEL_NAMES)


@cocotb.test()
async def format_levels(dut):
    """Level words of 0 follow the committed format; a nonzero word is used as written in either format."""
    bench = await make_bench(dut, 26)
    changes = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if bits(dut.rst):
                continue
            seen = levels_seen(bench)
            if not changes or changes[-1][1] != seen:
                changes.append((now_cycle(), seen, len(bench.model.latches)))

    await bench.run_words(15)
    cocotb.start_soon(watch())
    for name in LEVEL_NAMES:
        assert await bench.read(name) == (0, False), f"{name} after reset"

    qpsk = tuple(levels[0] for levels in regs.FORMAT_LEVELS.values())
    qam16 = tuple(levels[1] for levels in regs.FORMAT_LEVELS.values())
    override = 0x50
    steps = [
        ({"DEMAP_CTRL": 1}, (1,) + qam16),
        ({"DEMAP_LEVEL": override}, (1,) + qam16[:2] + (override,)),
        ({"DEMAP_CTRL": 0}, (0,) + qpsk[:2] + (override,)),
        ({"DEMAP_LEVEL": 0, "EQ_DD_LEVEL": 0x1FF}, (0, qpsk[0], 0x1FF, qpsk[2])),
        ({"DEMAP_CTRL": 1, "EQ_DD_LEVEL": 0}, (1,) + qam16),
    ]
    for values, expected in steps:
        await write_shadow(bench, values)
        latches = len(bench.model.latches) + 1
        await bench.write("COMMIT", 1)
        await wait_latch(bench, latches)
        await bench.wait_idle_tracker()
        await bench.settle()
        view = bench.model.configs[bench.model.latches[-1][1]]
        assert (view["DEMAP_CTRL"] & 1,) + tuple(view[name] for name in LEVEL_NAMES) == expected, view
        assert levels_seen(bench) == expected, f"committed bus {levels_seen(bench)}, expected {expected}"
        for name in LEVEL_NAMES:
            assert (await bench.read(name)).data == bench.model.shadow[name], f"{name} reads back as written"

    # each format and level change is one step of the committed bus, taken in the cycle of its latch
    assert [seen for _, seen, _ in changes] == [(0,) + qpsk] + [expected for _, expected in steps], changes
    assert [latches for _, _, latches in changes[1:]] == list(range(1, len(steps) + 1)), changes
    await bench.run_words(20)
    await bench.settle()
    bench.check()


async def hammer_w1c(bench, bit, cycles):
    for _ in range(cycles // 2):
        await bench.write("IRQ_STATUS", 1 << bit)


@cocotb.test()
async def interrupt(dut):
    bench = await make_bench(dut, 15)
    assert (await bench.write("IRQ_ENABLE", 0xFFFF_FFFF)).error is False
    assert (await bench.read("IRQ_ENABLE")).data == regs.EVENT_MASK

    # commit-done sets its bit, irq follows the enable
    await bench.write("COMMIT", 1)
    await bench.wait_idle_tracker()
    await bench.cycles(2)
    assert (await bench.read("IRQ_STATUS")).data & 1
    assert bits(dut.irq) == 1
    # other bits enabled: on dsc_top the datapath can raise bits 1 to 3 at any time (a slip on the
    # bench's random words), so only the events of the disabled sequencer are enabled there
    others = 0xE if MODE == "ctrl" else (1 << regs.EVT_SEQ_TIMEOUT) | (1 << regs.EVT_LOSS_OF_LOCK)
    await bench.write("IRQ_ENABLE", others)
    await bench.cycles(1)
    assert bits(dut.irq) == 0, f"irq with IRQ_STATUS 0x{(await bench.read('IRQ_STATUS')).data:x}, enable 0x{others:x}"
    await bench.write("IRQ_ENABLE", 1)
    await bench.write("IRQ_STATUS", 0xE)
    assert (await bench.read("IRQ_STATUS")).data & 1, "W1C cleared a bit written with 0"
    await bench.write("IRQ_STATUS", 1)
    assert (await bench.read("IRQ_STATUS")).data & 1 == 0
    await bench.cycles(1)
    assert bits(dut.irq) == 0, f"irq with IRQ_STATUS 0x{(await bench.read('IRQ_STATUS')).data:x} and enable 0x1"

    # W1C of commit-done in the cycle of a done, until it has happened twice
    for _ in range(40):
        if bench.clashes.get(0, 0) >= 2:
            break
        await bench.write("COMMIT", 1)
        bench.traffic = "full"
        await hammer_w1c(bench, 0, 2 * (CHAIN_LATENCY + 20))
        await bench.wait_idle_tracker()
    assert bench.clashes.get(0, 0) >= 2, "no W1C met a commit-done"

    # other events
    if MODE == "ctrl":
        # every event enabled, so each one raises irq until its W1C
        await bench.write("IRQ_ENABLE", regs.EVENT_MASK)
        for bit in (1, 2, 3, regs.EVT_SEQ_TIMEOUT, regs.EVT_LOSS_OF_LOCK):
            for delay in range(4):
                await RisingEdge(dut.clk)
                c1 = now_cycle() + 1
                bench.events_plan[c1 + delay - 1] = 1 << bit
                await RisingEdge(dut.clk)
                await bench.apb.write(ADDR["IRQ_STATUS"], 1 << bit, aligned=True)
                await bench.cycles(3)
            assert bench.clashes.get(bit, 0) >= 1, f"no W1C met event {bit}"
    else:
        # statistics windows of two words give a STAT_DONE every other word
        await bench.write("FE_STAT_CTRL", 1)
        await bench.write("COMMIT", 1)
        await bench.wait_idle_tracker()
        bench.traffic = "full"
        await hammer_w1c(bench, regs.EVT_STAT_DONE, 200)
        bench.traffic = "off"
        assert bench.clashes.get(regs.EVT_STAT_DONE, 0) >= 1, "no W1C met a STAT_DONE"
    await bench.settle()
    bench.check()
    check_buses(bench)


async def commit_sweep(bench, alignments=(True, False), positions=range(10)):
    rng = bench.rng
    for same_cycle in alignments:
        for k in positions:
            await bench.wait_idle_tracker()
            await bench.settle()
            await write_shadow(bench, random_shadow(rng))
            word = bench.model.words + 1
            word += (k - word) % 10
            latches = len(bench.model.latches) + 1
            result = await bench.commit_at_word(word, same_cycle)
            assert result.error is False
            entry = bench.commit_log[-1]
            assert entry["word"] == word and entry["tick"] == same_cycle, entry
            await wait_latch(bench, latches)
            block = expected_block(word)
            assert bench.model.latches[-1] == (regs.latch_word(block, P, N), block), (word, bench.model.latches[-1])
            await bench.settle()
            assert await bench.read("COMMIT_BLOCK") == (block, False)
            assert (await bench.read("EPOCH")).data == len(bench.model.latches) % 4
    await bench.wait_idle_tracker()
    await bench.settle()


@cocotb.test()
async def commit_positions(dut):
    bench = await make_bench(dut, 16)
    await commit_sweep(bench)
    bench.check()
    check_top(bench, max(bench.model.configs))


@cocotb.test()
async def commit_pending_and_refused(dut):
    bench = await make_bench(dut, 17)
    rng = bench.rng
    set_a, set_b, set_c = (random_shadow(rng) for _ in range(3))
    await bench.run_words(25)

    # A in flight, B pending, C in the shadow set
    await write_shadow(bench, set_a)
    assert (await bench.write("COMMIT", 1)).error is False
    await wait_latch(bench, 1)
    assert bench.model.busy
    await write_shadow(bench, set_b)
    assert (await bench.write("COMMIT", 1)).error is False
    status = (await bench.read("STATUS")).data
    assert status & (regs.STATUS_PENDING | regs.STATUS_BUSY) == regs.STATUS_PENDING | regs.STATUS_BUSY, hex(status)
    assert (await bench.write("COMMIT", 1)).error, "COMMIT while pending accepted"
    await write_shadow(bench, set_c)
    await bench.wait_idle_tracker()
    await bench.run_words(60)
    await bench.settle()

    blocks = sorted(b for b in bench.model.configs if b >= 1)
    assert len(blocks) == 2
    assert bench.model.configs[blocks[0]] == regs.levels_in_use(set_a)
    assert bench.model.configs[blocks[1]] == regs.levels_in_use(set_b)
    for name, value in set_c.items():
        assert (await bench.read(name)).data == value
    bench.check()
    check_top(bench, blocks[1] + 1)


@cocotb.test()
async def shadow_write_after_commit(dut):
    bench = await make_bench(dut, 18)
    rng = bench.rng
    bench.traffic = "random"
    for _ in range(6):
        set_a, set_b = random_shadow(rng), random_shadow(rng)
        await write_shadow(bench, set_a)
        ops = [(ADDR["COMMIT"], 1)] + [(ADDR[name], value) for name, value in set_b.items()]
        results = await bench.apb.burst(ops)
        assert not any(r.error for r in results)
        bench.traffic = "random"
        await bench.wait_idle_tracker()
        last = max(bench.model.configs)
        assert bench.model.configs[last] == regs.levels_in_use(set_a)
    await bench.run_words(40)
    await bench.settle()
    bench.check()
    check_top(bench, max(bench.model.configs))


@cocotb.test()
async def soft_reset_access_rules(dut):
    bench = await make_bench(dut, 19)
    rng = bench.rng
    await bench.run_words(37)
    await bench.settle()
    dp_regs = [r for r in regs.register_table(P, N) if r.datapath]

    # a commit pending at the soft reset is applied
    pending_set = random_shadow(rng)
    await write_shadow(bench, pending_set)
    await bench.write("COMMIT", 1)
    assert (await bench.read("STATUS")).data & regs.STATUS_PENDING
    assert (await bench.write("CTRL", 1)).error is False
    status = (await bench.read("STATUS")).data
    assert status & 0xF == regs.STATUS_SRST_ACTIVE | regs.STATUS_SRST_APPLIED, hex(status)

    # during the soft reset
    for reg in dp_regs:
        assert await bench.read(reg.name) == (0, True), f"{reg.name} read during soft reset"
        _, err = await bench.write(reg.name, rng.getrandbits(32) | 1)
        assert err, f"{reg.name} written during soft reset"
    assert (await bench.write("COMMIT", 1)).error, "COMMIT accepted during soft reset"
    later = random_shadow(rng)
    await write_shadow(bench, later)
    for name, value in later.items():
        assert await bench.read(name) == (value, False)

    # accesses in the first cycles after release
    dp_writes = [(r.addr, rng.getrandbits(32) & r.mask) for r in dp_regs if r.access == "RW"]
    ops = [(ADDR["CTRL"], 0)] + [(r.addr, None) for r in dp_regs] + [(ADDR["COMMIT"], 1), (ADDR["STATUS"], None)]
    results = await bench.apb.burst(ops + dp_writes + [(a, None) for a, _ in dp_writes])
    assert not any(r.error for r in results), [r for r in results if r.error]
    assert [r.data for r in results[-len(dp_writes) :]] == [v for _, v in dp_writes]
    results = results[: len(ops)]
    if MODE == "top":
        for reg, r in zip(dp_regs, results[1:]):
            if reg.name == "FOE_FREQ":
                # the frequency recovery shows the committed NCO frequency while it is in reset
                want = bench.model.view["FOE_NCO"] & reg.mask
                assert r.data == want, f"FOE_FREQ 0x{r.data:x} after soft reset, committed 0x{want:x}"
            elif reg.name not in regs.EXTERNAL:
                assert r.data == reg.reset, f"{reg.name} 0x{r.data:x} after soft reset"
    assert results[-1].data & 0xF == regs.STATUS_PENDING, hex(results[-1].data)

    await wait_latch(bench, 1)
    block = 1
    assert bench.model.latches[-1] == (regs.latch_word(block, P, N), block)
    assert bench.model.configs[0] == regs.levels_in_use(pending_set)
    assert bench.model.configs[1] == regs.levels_in_use(later)
    await bench.wait_idle_tracker()
    await bench.run_words(30)
    await bench.settle()
    assert await bench.read("COMMIT_BLOCK") == (block, False)
    bench.check()
    check_buses(bench)


@cocotb.test()
async def soft_reset_wait_states(dut):
    """dp accesses set up one, two and three cycles after the write that clears SRST take 2, 1 and 0 wait states."""
    bench = await make_bench(dut, 27)
    await bench.run_words(25)
    await bench.settle()
    clk = bench.dut.clk
    strobes, counter = log_strobes(bench)
    cases = [
        ("SEQ_STATE", None, 1, 2),
        ("SEQ_TIMEOUT_COUNT", None, 1, 2),
        ("MON_SLIP_COUNT", None, 2, 1),
        ("HOP_COUNT", None, 2, 1),
        ("EQ_TAP_ADDR", 0x2A, 1, 2),
        ("SEQ_STATE", None, 3, 0),
        ("STATUS", None, 1, 0),
        ("IRQ_ENABLE", 0x5, 1, 0),
        ("ID", None, 2, 0),
    ]
    for name, data, setup, waits in cases:
        assert (await bench.write("CTRL", 1)).error is False
        await bench.cycles(bench.rng.randrange(2, 6))
        assert (await bench.write("CTRL", 0)).error is False
        for _ in range(setup - 1):
            await RisingEdge(clk)
        before_waits, before_strobes = bench.apb.wait_cycles, len(strobes)
        data_read, error = await bench.apb.transfer(ADDR[name], data, aligned=setup > 1)
        seen = bench.apb.wait_cycles - before_waits
        assert seen == waits, f"{name} set up in cycle c + {setup}: {seen} wait states, expected {waits}"
        assert not error, f"{name} refused after the soft reset"
        reg = bench.model.by_addr[ADDR[name]]
        if data is None and reg.datapath and MODE == "top" and name not in regs.EXTERNAL:
            assert data_read == reg.reset, f"{name} 0x{data_read:x} after the soft reset, reset 0x{reg.reset:x}"
        if data is None and 0x200 <= ADDR[name] < 0x300:
            assert len(strobes) - before_strobes == 1, f"{name}: read strobes {strobes[before_strobes:]}"
        if data is not None:
            assert await bench.read(name) == (data, False), f"{name} write after the soft reset lost"
        await bench.run_words(12)
        await bench.settle()
    counter.cancel()
    assert bench.waits == sum(w for *_, w in cases), bench.waits
    bench.check()


@cocotb.test()
async def id_register(dut):
    """ID reads the model's value with its block and version fields, in and out of the soft reset, and refuses writes."""
    bench = await make_bench(dut, 28)
    assert regs.ID_VALUE >> 8 == 0x445343 and regs.ID_VALUE & 0xFF == 0x02
    assert await bench.read("ID") == (regs.ID_VALUE, False)
    for value in (0, 0xFFFF_FFFF, regs.ID_VALUE ^ 0xFF, bench.rng.getrandbits(32)):
        assert (await bench.write("ID", value)).error, f"write of 0x{value:x} to ID accepted"
        assert await bench.read("ID") == (regs.ID_VALUE, False)
    assert (await bench.write("CTRL", 1)).error is False
    assert (await bench.write("ID", 0)).error
    assert await bench.read("ID") == (regs.ID_VALUE, False)
    assert (await bench.write("CTRL", 0)).error is False
    assert await bench.read("ID") == (regs.ID_VALUE, False)
    bench.check()


@cocotb.test()
async def soft_reset_commit_in_flight(dut):
    bench = await make_bench(dut, 20)
    rng = bench.rng
    await bench.run_words(23)
    for attempt in range(3):
        await write_shadow(bench, random_shadow(rng))
        latches = len(bench.model.latches) + 1
        await bench.write("COMMIT", 1)
        await wait_latch(bench, latches)
        # let the new epoch reach the front end output but not the last unit
        await bench.run_words(regs.lead(P, N) + 11 + 10 * attempt, "full")
        if bench.fe is not None:
            new_epoch = bench.model.epoch
            assert bench.fe.words[-1][1] == new_epoch
            assert not bench.cd.words or bench.cd.words[-1][1] != new_epoch
        assert bench.model.busy, (
            f"commit finished before the soft reset: words {bench.model.words} latches {bench.model.latches}"
            f" dones {bench.done_cycles[-2:]} now {now_cycle()} commits {bench.commit_log}"
        )
        await bench.settle()
        committed = dict(bench.model.committed)
        assert (await bench.write("CTRL", 1)).error is False
        assert (await bench.read("STATUS")).data & 0xF == regs.STATUS_SRST_ACTIVE
        await bench.cycles(rng.randint(1, 5))
        next_set = random_shadow(rng)
        await write_shadow(bench, next_set)
        results = await bench.apb.burst([(ADDR["CTRL"], 0), (ADDR["COMMIT"], 1)])
        assert not any(r.error for r in results)
        assert await bench.read("COMMIT_BLOCK") == (0, False)
        assert await bench.read("EPOCH") == (0, False)
        await wait_latch(bench, 1)
        assert bench.model.latches[-1] == (regs.latch_word(1, P, N), 1)
        assert bench.model.configs[0] == regs.levels_in_use(committed)
        assert bench.model.configs[1] == regs.levels_in_use(next_set)
        await bench.wait_idle_tracker()
        await bench.run_words(30)
        await bench.settle()
        check_top(bench, 2)
    bench.check()


async def traffic_with_apb(bench, cycles):
    rng = bench.rng
    bench.traffic = "random"
    bench.stat_random = MODE == "ctrl"
    for _ in range(cycles // 4):
        name = rng.choice(["STATUS", "HOP_COUNT", "FE_GAIN", "EPOCH", "FE_SKEW", "COMMIT_BLOCK", "EQ_TAP_CMD"])
        if name == "EQ_TAP_CMD":
            await bench.write(name, rng.choice([0, 2]))
        else:
            await bench.read(name)


@cocotb.test()
async def resets_in_mid_traffic(dut):
    bench = await make_bench(dut, 21)
    rng = bench.rng
    for round_index in range(4):
        await write_shadow(bench, random_shadow(rng))
        await bench.write("COMMIT", 1)
        await traffic_with_apb(bench, rng.randint(60, 200))
        if round_index % 2:
            # hardware reset, with a transfer in flight and words arriving
            bench.traffic = "full"
            task = cocotb.start_soon(bench.apb.write(ADDR["FE_SKEW"], rng.getrandbits(32)))
            await RisingEdge(bench.dut.clk)
            bench.dut.rst.value = 1
            await bench.cycles(rng.randint(1, 6))
            bench.dut.rst.value = 0
            await task
            first = await bench.apb.read(ADDR["HOP_COUNT"], aligned=True)
            assert first.error is False
        else:
            bench.traffic = "full"
            await bench.write("CTRL", 1)
            await bench.cycles(rng.randint(1, 8))
            results = await bench.apb.burst([(ADDR["CTRL"], 0), (ADDR["HOP_COUNT"], None), (ADDR["COMMIT"], 1)])
            assert not any(r.error for r in results)
        await traffic_with_apb(bench, 300)
        await bench.wait_idle_tracker()
        await bench.run_words(30)
        await bench.settle()
        check_top(bench)
    bench.check()


def fe_cd_set(rng):
    """A random shadow set with the front end in manual gain, so every word depends on its fields."""
    values = random_shadow(rng)
    values["FE_CTRL"] &= ~(1 << 3)
    return values


def set_owned(bench, words, values):
    """Drive the sequencer's owned bus of dsc_ctrl and the model's copy of it in the same cycle."""
    bench.dut.own_words.value = words
    bench.dut.own_value.value = sum((v & 0xFFFF_FFFF) << (32 * k) for k, v in enumerate(values))
    bench.model.own_words_in = words
    bench.model.own_values_in = list(values)


async def latch_once(bench):
    count = len(bench.model.latches)
    await wait_latch(bench, count + 1)
    await bench.wait_idle_tracker()
    await bench.settle()
    return bench.model.configs[bench.model.latches[-1][1]]


@cocotb.test()
async def owned_fields(dut):
    """Owned-field commits through the tracker, deferral of firmware values, and the soft reset (dsc_ctrl only)."""
    bench = await make_bench(dut, 21)
    await bench.run_words(15)
    await write_shadow(bench, {"CD_VALUE": 0x111, "FE_GAIN_X": 0x1234})
    await bench.write("COMMIT", 1)
    await bench.wait_idle_tracker()
    await bench.settle()

    # the sequencer takes every owned word; its change is a commit of its own
    values = [0x2222, 0x33, 1, 0, 0x4444, 0]
    set_owned(bench, 0x3F, values)
    await bench.cycles(3)
    assert bits(dut.own_in_force) == 0
    epoch = bench.model.epoch
    view = await latch_once(bench)
    assert bits(dut.own_in_force) == 1
    assert bench.model.epoch == (epoch + 1) % 4 and bench.model.pending is None
    assert view["CD_VALUE"] == 0x2222 and view["CD_DELTA"] == 0x33 and view["EQ_CTRL"] == 1
    # the sequencer owns PRELOAD only, here cleared, the other bits keep their reset values
    foe_ctrl = regs.shadow_reset(N)["FOE_CTRL"] & ~0x2
    assert view["FOE_CTRL"] == foe_ctrl and view["FOE_NCO"] == 0x4444 and view["DEMAP_SCALE"] == 0
    assert view["FE_GAIN_X"] == 0x1234

    # a firmware commit of an owned field is deferred, the rest applies
    await write_shadow(bench, {"CD_VALUE": 0x555, "FE_GAIN_X": 0x4321})
    await bench.write("COMMIT", 1)
    view = await latch_once(bench)
    assert view["CD_VALUE"] == 0x2222 and view["FE_GAIN_X"] == 0x4321
    assert (await bench.read("CD_VALUE")).data == 0x555

    # giving the word back shows the firmware value
    set_owned(bench, 0x3E, values)
    view = await latch_once(bench)
    assert view["CD_VALUE"] == 0x555 and view["CD_DELTA"] == 0x33

    # a pending firmware commit and an owned change share one latch
    await write_shadow(bench, {"FE_GAIN_X": 0x777})
    await bench.write("COMMIT", 1)
    set_owned(bench, 0x3E, [0, 0x44, 2, 0, 0x4444, 0x0100_0200])
    latches = len(bench.model.latches)
    view = await latch_once(bench)
    assert len(bench.model.latches) == latches + 1
    assert view["FE_GAIN_X"] == 0x777 and view["CD_DELTA"] == 0x44 and view["DEMAP_SCALE"] == 0x0100_0200

    # the soft reset clears the owned copy, so the units see the firmware's set again
    await bench.write("CTRL", 1)
    await bench.cycles(4)
    assert bits(dut.own_in_force) == 0
    set_owned(bench, 0, [0] * 6)
    await bench.write("CTRL", 0)
    await bench.cycles(4)
    assert bench.model.configs[0]["CD_DELTA"] == 0 and bench.model.configs[0]["FE_GAIN_X"] == 0x777
    assert bits(dut.own_in_force) == 1
    await bench.run_words(30)
    await bench.settle()
    bench.check()


@cocotb.test()
async def datapath_after_commits(dut):
    bench = await make_bench(dut, 23)
    rng = bench.rng
    await bench.run_words(rng.randint(5, 25))
    for _ in range(4):
        await write_shadow(bench, fe_cd_set(rng))
        bench.traffic = "random"
        await bench.write("COMMIT", 1)
        await bench.wait_idle_tracker()
        await bench.run_words(rng.randint(0, 12))
    await bench.run_words(CHAIN_LATENCY + 30)
    await bench.settle()
    bench.check()
    check_top(bench, max(bench.model.configs) + 1)


@cocotb.test()
async def frontend_commit_word(dut):
    bench = await make_bench(dut, 24)
    rng = bench.rng
    await bench.run_words(rng.randint(15, 25), "full")
    values = {"FE_GAIN_X": 0x0C00, "FE_GAIN_Y": 0x1400}
    await write_shadow(bench, values)
    await bench.write("COMMIT", 1)
    await bench.wait_idle_tracker()
    await bench.settle()
    bench.check()
    check_buses(bench)
    block = max(bench.model.configs)
    assert bench.fe.words, "no FE word"

    # the front end output matches the commit at block b and no neighbour
    adc = np.array([fixed.unpack(w, 4 * P, 8).reshape(4, P) for w in bench.model.accepted])
    seen = np.array([x for _, _, (x, _) in bench.fe.words])
    count = len(seen)
    assert count > 10 * block + 1, f"{count} FE words do not reach word {10 * block}"
    matches = {}
    for b in (block - 1, block, block + 1):
        configs = {0: bench.model.configs[0], b: bench.model.configs[block]}
        out = DscModel(P, N).run(adc, configs=configs)
        matches[b] = np.array_equal(seen, out.fe_x[:count])
    assert matches == {block - 1: False, block: True, block + 1: False}, matches
