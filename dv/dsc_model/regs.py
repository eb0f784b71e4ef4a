"""Register map and commit model of the register file."""

from dataclasses import dataclass

ID_VALUE = 0x4453_4302
CD_SCALE_2048 = 17_622_703

EVT_COMMIT_DONE = 0
EVT_STAT_DONE = 1
EVT_EQ_REINIT = 2
EVT_CPR_SLIP = 3
EVT_TIMING_LOCK = 4
EVT_CDEST_DONE = 5
EVT_SEQ_TIMEOUT = 6
EVT_LOSS_OF_LOCK = 7
EVENT_MASK = 0xFF

STATUS_PENDING = 1 << 0
STATUS_BUSY = 1 << 1
STATUS_SRST_ACTIVE = 1 << 2
STATUS_SRST_APPLIED = 1 << 3

EPOCH_MASK = 0x3


@dataclass(frozen=True)
class Reg:
    addr: int
    name: str
    access: str  # RO, RW, WO, W1C
    reset: int
    mask: int  # bits that can read nonzero; for RW and W1C also the writable bits
    shadow: bool = False
    datapath: bool = False


def lead(p, n):
    return -(-(n - 10 * p) // p)


def latch_word(b, p, n):
    """Root word index of the latch point of block b."""
    return 10 * b - lead(p, n)


def register_table(p, n):
    log2n = n.bit_length() - 1
    full = n == 2048
    regs = [
        Reg(0x000, "ID", "RO", ID_VALUE, 0xFFFF_FFFF),
        Reg(0x004, "CONFIG", "RO", (log2n << 16) | p, 0x000F_FFFF),
        Reg(0x008, "CTRL", "RW", 0, 0x1),
        Reg(0x00C, "COMMIT", "WO", 0, 0x1),
        Reg(0x010, "STATUS", "RO", 0, 0xF),
        Reg(0x014, "COMMIT_BLOCK", "RO", 0, 0xFFFF_FFFF),
        Reg(0x018, "EPOCH", "RO", 0, EPOCH_MASK),
        Reg(0x01C, "HOP_COUNT", "RO", 0, 0xFFFF_FFFF, datapath=True),
        Reg(0x020, "IRQ_STATUS", "W1C", 0, EVENT_MASK),
        Reg(0x024, "IRQ_ENABLE", "RW", 0, EVENT_MASK),
    ]
    shadow = [
        (0x100, "FE_CTRL", 0x0008_0600, 0x000F_0F0F),
        (0x104, "FE_SKEW", 0, 0x3F3F_3F3F),
        (0x108, "FE_IQ_XA", 0x4000, 0xFFFF),
        (0x10C, "FE_IQ_XB", 0x4000, 0xFFFF),
        (0x110, "FE_IQ_XC", 0, 0xFFFF),
        (0x114, "FE_IQ_YA", 0x4000, 0xFFFF),
        (0x118, "FE_IQ_YB", 0x4000, 0xFFFF),
        (0x11C, "FE_IQ_YC", 0, 0xFFFF),
        (0x120, "FE_AGC_TARGET", 0x1000_1000, 0xFFFF_FFFF),
        (0x124, "FE_GAIN_X", 0x1000, 0xFFFF),
        (0x128, "FE_GAIN_Y", 0x1000, 0xFFFF),
        (0x12C, "FE_STAT_CTRL", 0x0A, 0x1F),
        (0x130, "TONE_CTRL", 0x0008_3308 if full else 0x0006_0601, 0x000F_3F3F),
        (0x134, "TIMING_CTRL", 0x0005_A600 if full else 0x0008_C500, 0x000F_FF01),
        (0x138, "TIMING_LOCK", 0x0010_1000 if full else 0x0010_4000, 0x00FF_FFFF),
        (0x13C, "CDEST_CTRL", 0x0907_7702 if full else 0x0605_7702, 0x1F1F_773F),
        (0x140, "CDEST_COARSE", 0x0005_1388 if full else 0x0002_09C4, 0x00FF_FFFF),
        (0x144, "CDEST_FINE", 0x000C_00FA, 0x00FF_FFFF),
        (0x148, "CDEST_CENTER", 0, 0x3_FFFF),
        (0x150, "MON_CTRL", 0xA, 0x1F),
        (0x154, "MON_LLR_GAIN", 0x00CD_0100, 0xFFFF_FFFF),
        (0x160, "SEQ_CTRL", 0, 0xF),
        (0x164, "SEQ_CD", 0, 0x3_FFFF),
        (0x168, "SEQ_TIMEOUT_A", 0x0064_0190, 0xFFFF_FFFF),
        (0x16C, "SEQ_TIMEOUT_B", 0x0578_3E80, 0xFFFF_FFFF),
        (0x170, "SEQ_TIMEOUT_C", 0x0640_0C80, 0xFFFF_FFFF),
        (0x174, "SEQ_TIMEOUT_D", 0x320, 0xFFFF),
        (0x178, "SEQ_DWELL", 0x0190_04B0, 0xFFFF_FFFF),
        (0x17C, "SEQ_LOCK", 0x0002_6000, 0xFFFF_FFFF),
        (0x180, "CD_VALUE", 0, 0x3_FFFF),
        (0x184, "CD_SCALE", CD_SCALE_2048 * (2048 // n) ** 2, 0xFFFF_FFFF),
        (0x188, "CD_DELTA", 0, 0xFFF),
        (0x18C, "SEQ_LOL", 0x0002_8000, 0xFF_FFFF),
        (0x1A0, "EQ_CTRL", 0x1, 0x7),
        (0x1A4, "EQ_STEP", 0x0010_0203, 0x001F_1F1F),
        (0x1A8, "EQ_CMA_RADIUS", 0, 0xFFFF),
        (0x1AC, "EQ_DD_LEVEL", 0, 0x1FF),
        (0x1B0, "EQ_SING", 0x0004_0400, 0xFF_FFFF),
        (0x1C0, "FOE_CTRL", 0x4903, 0xFF03),
        (0x1C4, "FOE_NCO", 0, 0xF_FFFF),
        (0x1D0, "CPR_CTRL", 0x203, 0x3FF),
        (0x1E0, "DEMAP_CTRL", 0, 0x3),
        (0x1E4, "DEMAP_SCALE", 0x0040_0040, 0x0FFF_0FFF),
        (0x1E8, "DEMAP_LEVEL", 0, 0x1FF),
    ]
    regs += [Reg(a, name, "RW", reset, mask, shadow=True) for a, name, reset, mask in shadow]
    status = [
        (0x200, "FE_STAT_XII", 0, 0xFFFF_FFFF),
        (0x204, "FE_STAT_XQQ", 0, 0xFFFF_FFFF),
        (0x208, "FE_STAT_XIQ", 0, 0xFFFF_FFFF),
        (0x20C, "FE_STAT_YII", 0, 0xFFFF_FFFF),
        (0x210, "FE_STAT_YQQ", 0, 0xFFFF_FFFF),
        (0x214, "FE_STAT_YIQ", 0, 0xFFFF_FFFF),
        (0x218, "FE_STAT_COUNT", 0, 0xFFFF),
        (0x21C, "FE_POWER", 0, 0xFFFF_FFFF),
        (0x220, "FE_GAIN", 0x1000_1000, 0xFFFF_FFFF),
        (0x240, "EQ_STATUS", 0, 0xF),
        (0x244, "EQ_REINIT_COUNT", 0, 0xFFFF),
        (0x248, "EQ_SING_METRIC", 0, 0x7FF_FFFF),
        (0x260, "FOE_ESTIMATE", 0, 0x800F_FFFF),
        (0x264, "FOE_FREQ", 0, 0xF_FFFF),
        (0x270, "CPR_SLIP_COUNT", 0, 0xFFFF_FFFF),
        (0x274, "CPR_PHASE", 0, 0x3FFF_3FFF),
        (0x280, "TONE_DELTA", 0, 0x8000_0FFF),
        (0x284, "TONE_POWER", 0, 0xFFFF_FFFF),
        (0x288, "TIMING_STATUS", 0, 0xFFFF_0003),
        (0x28C, "TIMING_FREQ", 0, 0xFFFF_FFFF),
        (0x290, "TIMING_STEPS", 0, 0xFFFF_FFFF),
        (0x294, "CDEST_STATUS", 0, 0x0000_FF0F),
        (0x298, "CDEST_RESULT", 0, 0x3_FFFF),
        (0x29C, "CDEST_COST", 0, 0xFFFF_FFFF),
        (0x2A0, "MON_SNR", 0, 0xFFFF_FFFF),
        (0x2A4, "MON_EVM", 0, 0xFFFF_FFFF),
        (0x2A8, "MON_SCALE", 0, 0x0FFF_0FFF),
        (0x2AC, "MON_FREQ", 0, 0x801F_FFFF),
        (0x2B0, "MON_CD", 0, 0x3_FFFF),
        (0x2B4, "MON_DGD", 0, 0xFFFF),
        (0x2B8, "MON_PDL", 0, 0xFFFF),
        (0x2BC, "MON_SLIP_COUNT", 0, 0xFFFF_FFFF),
        (0x2C0, "SEQ_STATE", 0, 0xFF),
        (0x2C4, "SEQ_TIMEOUT_COUNT", 0, 0xFFFF),
        (0x2C8, "SEQ_DELTA", 0, 0xFFF),
        (0x2CC, "SEQ_SWEEP_CD", 0, 0x8003_FFFF),
        (0x2D0, "SEQ_OWN_CD", 0, 0x3_FFFF),
        (0x2D4, "SEQ_LOCK_WORDS", 0, 0xFFFF_FFFF),
        (0x2E0, "MON_LOL_COUNT", 0, 0xFFFF),
        (0x2E4, "MON_TAP", 0, 0x3FFF_FFFF),
        (0x2E8, "MON_WINDOWS", 0, 0xFFFF),
    ]
    regs += [Reg(a, name, "RO", reset, mask, datapath=True) for a, name, reset, mask in status]
    direct = [
        (0x300, "EQ_TAP_ADDR", "RW", 0x3F),
        (0x304, "EQ_TAP_WRE", "RW", 0xFF_FFFF),
        (0x308, "EQ_TAP_WIM", "RW", 0xFF_FFFF),
        (0x30C, "EQ_TAP_CMD", "WO", 0x7),
        (0x310, "EQ_TAP_RRE", "RO", 0xFF_FFFF),
        (0x314, "EQ_TAP_RIM", "RO", 0xFF_FFFF),
    ]
    regs += [Reg(a, name, access, 0, mask, datapath=True) for a, name, access, mask in direct]
    return regs


# words the sequencer can own, in the order of its owned bus, with the owned bits
OWNED = (
    ("CD_VALUE", 0x3_FFFF),
    ("CD_DELTA", 0xFFF),
    ("EQ_CTRL", 0x7),
    ("FOE_CTRL", 0x2),
    ("FOE_NCO", 0xF_FFFF),
    ("DEMAP_SCALE", 0x0FFF_0FFF),
)


SCALE_OWNED = 1 << [name for name, _ in OWNED].index("DEMAP_SCALE")


def effective_own(committed, own_words, own_values):
    """Owned words and values as the register file commits them.

    A sequencer that is enabled in the committed set but still owns nothing
    (it leaves IDLE at its next step tick) is taken to own DEMAP_SCALE with the
    value 0, so the LLRs are zero from the block that enables it.
    """
    if committed["SEQ_CTRL"] & 1 and own_words == 0:
        values = list(own_values)
        values[-1] = 0
        return SCALE_OWNED, values
    return own_words, list(own_values)


# level of each format for a level word of 0 (interface.rst); any other value is used as written
LEVEL_16QAM = 57
FORMAT_LEVELS = {
    "EQ_CMA_RADIUS": (0x8000, int(13.2 * LEVEL_16QAM * LEVEL_16QAM)),
    "EQ_DD_LEVEL": (0x80, LEVEL_16QAM),
    "DEMAP_LEVEL": (0x40, LEVEL_16QAM),
}


def levels_in_use(committed):
    """Committed set with each level word of 0 replaced by the level of the committed format."""
    view = dict(committed)
    qam = view["DEMAP_CTRL"] & 1
    for name, levels in FORMAT_LEVELS.items():
        if view[name] == 0:
            view[name] = levels[qam]
    return view


def overlay(committed, own_words, own_values):
    """Committed set as the units see it, with the owned bits taken from the owned copy and the levels in use."""
    view = levels_in_use(committed)
    for index, (name, bits) in enumerate(OWNED):
        if own_words >> index & 1:
            view[name] = (view[name] & ~bits) | (own_values[index] & bits)
    return view


# registers whose value comes from outside the register file
EXTERNAL = ("EQ_TAP_RRE", "EQ_TAP_RIM")
# status registers that a read changes: counters cleared by a read, and the
# snapshot pointer of MON_TAP
READ_ACTION = ("SEQ_TIMEOUT_COUNT", "MON_SLIP_COUNT", "MON_LOL_COUNT", "MON_TAP")
TAP_BUSY = 1 << 3


def shadow_reset(n):
    """Reset values of the shadow registers at FFT size n, by name."""
    return {r.name: r.reset for r in register_table(16, n) if r.shadow}


RESET_VALUES = shadow_reset


class RegModel:
    """Cycle model of the register file as seen at APB and by the datapath.

    The testbench calls cycle() once per clock with what happened in that
    cycle, and hw_reset() in place of cycle() while rst is high.

    A commit latched on word 10b - lead stays in flight until the root tick of
    word 10b + chain_latency + 4. There BUSY clears and COMMIT_DONE is raised,
    and a commit that is pending by then can be latched in the same tick when
    it is a latch point. With chain_latency None the testbench reports the
    release through cycle(done=True).

    configs maps each block at which a commit took effect since the last
    reset to the committed set, in the form the chain model takes.
    """

    def __init__(self, p, n, chain_latency=None):
        self.p = p
        self.n = n
        self.lead = lead(p, n)
        self.table = register_table(p, n)
        self.by_addr = {r.addr: r for r in self.table}
        self.by_name = {r.name: r for r in self.table}
        self.chain_latency = chain_latency
        self.hw_reset()

    # state

    def hw_reset(self):
        self.in_hw_reset = True
        self.shadow = shadow_reset(self.n)
        self.pending = None
        self.committed = dict(self.shadow)
        self.ctrl = 0
        self.srst_applied = False
        self.irq_status = 0
        self.irq_enable = 0
        self.direct = {"EQ_TAP_ADDR": 0, "EQ_TAP_WRE": 0, "EQ_TAP_WIM": 0}
        self.tap_commands = []
        self.own_words_in = 0
        self.own_values_in = [0] * len(OWNED)
        self.tap_command = 0
        self.done_count = 0
        self.last_events = 0
        self._restart_datapath()

    def hw_release(self):
        self.in_hw_reset = False

    def _restart_datapath(self):
        self.words = 0
        self.arrived = False
        self.arrived_payload = None
        self.accepted = []
        self.busy = False
        self.busy_block = None
        self.epoch = 0
        self.commit_block = 0
        self.done_word = None
        # the sequencer restarts from IDLE, owning nothing
        self.own_words, self.own_values = effective_own(self.committed, 0, [0] * len(OWNED))
        self.view = overlay(self.committed, self.own_words, self.own_values)
        self.configs = {0: dict(self.view)}
        self.latches = []
        self.stat = {r.name: r.reset for r in self.table if r.addr >= 0x200 and r.addr < 0x300}
        self.stat.update({name: None for name in EXTERNAL})

    @property
    def srst(self):
        return bool(self.ctrl & 1)

    @property
    def status(self):
        value = 0
        if self.pending is not None:
            value |= STATUS_PENDING
        if self.busy:
            value |= STATUS_BUSY
        if self.srst:
            value |= STATUS_SRST_ACTIVE
        if self.srst_applied:
            value |= STATUS_SRST_APPLIED
        return value

    @property
    def irq(self):
        return bool(self.irq_status & self.irq_enable)

    @property
    def hop_count(self):
        return 0 if self.words == 0 else (self.words - 1) // 10

    def value(self, name):
        """Value a read of register name returns without error."""
        reg = self.by_name[name]
        if reg.shadow:
            return self.shadow[name]
        fixed = {
            "ID": ID_VALUE,
            "CONFIG": reg.reset,
            "CTRL": self.ctrl,
            "COMMIT": 0,
            "STATUS": self.status,
            "COMMIT_BLOCK": self.commit_block,
            "EPOCH": self.epoch,
            "HOP_COUNT": self.hop_count,
            "IRQ_STATUS": self.irq_status,
            "IRQ_ENABLE": self.irq_enable,
        }
        if name in fixed:
            return fixed[name]
        if name in self.direct:
            return self.direct[name]
        return self.stat.get(name)

    def read_view(self, addr):
        """Data a read of addr returns if it completes on the current state, ignoring errors."""
        reg = self.by_addr.get(addr)
        if reg is None or reg.access == "WO":
            return 0
        value = self.value(reg.name)
        return None if value is None else value & reg.mask

    # one cycle

    def cycle(self, access=None, adc_valid=False, done=False, events=0, payload=None):
        """Advance one clock.

        access is (addr, data) for a write or (addr, None) for a read whose
        access phase completes in this cycle; adc_valid is the ADC valid
        presented in this cycle, and payload its data, kept in accepted for
        every word that makes a root tick. Returns the expected (data, error)
        of the access, data being None for a write.

        Order within a cycle: reads see the state at its start, an APB write
        comes before the root tick of the same cycle, and the root tick before
        a commit-done. A word that arrives in a cycle in which either reset is
        in force is dropped. A write to CTRL.SRST takes effect from the next
        cycle, so a word arriving in the cycle of the write that clears it is
        still dropped and the next one is word 0.
        """
        if self.in_hw_reset:
            if access is not None:
                raise RuntimeError("no transfer completes during the hardware reset")
            self.arrived = False
            self.tap_command = 0
            return None

        result = None
        set_events = events & EVENT_MASK
        clear_events = 0
        commit_now = False
        tap_command = 0
        srst_before = self.srst
        srst_after = srst_before

        if access is not None:
            addr, data = access
            result, effect = self._access(addr, data)
            if effect:
                kind, arg = effect
                if kind == "shadow":
                    self.shadow[arg[0]] = arg[1]
                elif kind == "ctrl":
                    srst_after = bool(arg & 1)
                    self.ctrl = arg
                elif kind == "commit":
                    commit_now = True
                elif kind == "irq_clear":
                    clear_events = arg
                elif kind == "irq_enable":
                    self.irq_enable = arg
                elif kind == "direct":
                    self.direct[arg[0]] = arg[1]
                elif kind == "tap_command":
                    tap_command = arg
                    self.tap_commands.append(arg)

        if commit_now:
            self.pending = dict(self.shadow)
            self.srst_applied = False

        if self.arrived and not srst_before and self._root_tick():
            set_events |= 1 << EVT_COMMIT_DONE
        if done and self.busy:
            self._done()
            set_events |= 1 << EVT_COMMIT_DONE

        if srst_after and not srst_before:
            # tracker cleared, a pending commit applied at once
            if self.pending is not None:
                self.committed = self.pending
                self.pending = None
                self.srst_applied = True
            self._restart_datapath()
        elif srst_before and not srst_after:
            self._restart_datapath()

        self.arrived = bool(adc_valid) and not srst_before and not srst_after
        self.arrived_payload = payload
        self.irq_status = (self.irq_status & ~clear_events) | set_events
        self.last_events = set_events
        self.tap_command = tap_command
        return result

    def _access(self, addr, data):
        reg = self.by_addr.get(addr)
        write = data is not None
        error = (None if write else 0, True)
        if reg is None:
            return error, None
        if reg.datapath and self.srst:
            return error, None
        if not write:
            if reg.access == "WO":
                return (0, False), None
            return (self.read_view(addr), False), None
        data &= 0xFFFF_FFFF
        if reg.access == "RO":
            return error, None
        if reg.name == "COMMIT":
            if not data & 1:
                return (None, False), None
            if self.srst or self.pending is not None:
                return error, None
            return (None, False), ("commit", None)
        if reg.shadow:
            return (None, False), ("shadow", (reg.name, data & reg.mask))
        if reg.name == "CTRL":
            return (None, False), ("ctrl", data & reg.mask)
        if reg.name == "IRQ_STATUS":
            return (None, False), ("irq_clear", data & reg.mask)
        if reg.name == "IRQ_ENABLE":
            return (None, False), ("irq_enable", data & reg.mask)
        if reg.name == "EQ_TAP_CMD":
            if self.stat.get("EQ_STATUS", 0) & TAP_BUSY:
                return error, None
            if not data & reg.mask:
                return (None, False), None
            return (None, False), ("tap_command", data & reg.mask)
        if reg.name in self.direct:
            return (None, False), ("direct", (reg.name, data & reg.mask))
        raise AssertionError(reg.name)

    def own_differs(self):
        """The sequencer's owned words or values differ from the committed copy."""
        words, values = effective_own(self.committed, self.own_words_in, self.own_values_in)
        if words != self.own_words:
            return True
        return any(
            words >> index & 1 and (values[index] & bits) != self.own_values[index]
            for index, (_, bits) in enumerate(OWNED)
        )

    def _root_tick(self):
        """Count a root word; returns True when it completes the commit in flight."""
        word = self.words
        self.words += 1
        self.accepted.append(self.arrived_payload)
        done = self.busy and word == self.done_word
        if done:
            self._done()
        block = (word + self.lead) // 10
        at_latch = (word + self.lead) % 10 == 0 and block >= 1
        if at_latch and (self.pending is not None or self.own_differs()) and not self.busy:
            if self.pending is not None:
                self.committed = self.pending
                self.pending = None
            words, values = effective_own(self.committed, self.own_words_in, self.own_values_in)
            self.own_words = words
            self.own_values = [value & bits for value, (_, bits) in zip(values, OWNED)]
            self.view = overlay(self.committed, self.own_words, self.own_values)
            self.busy = True
            self.busy_block = block
            self.epoch = (self.epoch + 1) & EPOCH_MASK
            self.commit_block = block
            self.configs[block] = dict(self.view)
            self.latches.append((word, block))
            if self.chain_latency is not None:
                self.done_word = 10 * block + self.chain_latency + 4
        return done

    def _done(self):
        self.done_count += 1
        self.busy = False
        self.busy_block = None
        self.done_word = None
