"""Word-level model of the acquisition sequencer, from sequencer.rst.

The model is stepped once per tick of the unit and once per cycle without a
tick in which a status word is read, so the clear on read and the event
pulses can be compared cycle by cycle.
"""

from dataclasses import dataclass, field

IDLE, COARSE, CD_SET, SWEEP, CLOCK, CMA, DD, CARRIER, TRACK = range(9)
STATE_NAMES = ("IDLE", "COARSE", "CD_SET", "SWEEP", "CLOCK", "CMA", "DD", "CARRIER", "TRACK")

MODE_CMA = 1
MODE_DD = 2
MODE_RDE = 3

CTRL_ENABLE = 1 << 0
CTRL_CD_PROV = 1 << 1
CTRL_FALLBACK = 1 << 2
CTRL_SCALE_AUTO = 1 << 3

# owned words in the order of own_words
OWN_CD, OWN_DELTA, OWN_EQ, OWN_FOE_CTRL, OWN_NCO, OWN_SCALE = range(6)
OWN_ALL = 0x3F
OWN_NO_SCALE = 0x1F

# status word indices of the register map
STAT_TIMEOUT_COUNT = 49
TIMEOUT_MAX = 65535

CFG_DEFAULTS = dict(
    ctrl=0,
    cd=0,
    timeout_a=0x0064_0190,
    timeout_b=0x0578_3E80,
    timeout_c=0x0640_0C80,
    timeout_d=0x320,
    dwell=0x0190_04B0,
    lock=0x0002_6000,
    lol=0x0002_8000,
    demap_ctrl=0,
)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def lead_of(p, n):
    return -(-(n - 10 * p) // p)


def nco_of(delta, n):
    """NCO frequency in 2^-20 turn per symbol for an offset of delta FFT bins."""
    value = delta << (21 - (n.bit_length() - 1))
    return max(-(1 << 19), min((1 << 19) - 1, value))


def state_timeout(state, cfg):
    fields = {
        COARSE: cfg["timeout_a"] & 0xFFFF,
        CD_SET: cfg["timeout_a"] >> 16 & 0xFFFF,
        SWEEP: cfg["timeout_b"] & 0xFFFF,
        CLOCK: cfg["timeout_b"] >> 16 & 0xFFFF,
        CMA: cfg["timeout_c"] & 0xFFFF,
        DD: cfg["timeout_c"] >> 16 & 0xFFFF,
        CARRIER: cfg["timeout_d"] & 0xFFFF,
    }
    return fields[state]


@dataclass
class SeqInputs:
    """What the unit sees at one tick; None for a strobe that is low."""

    tone: int = None
    cand: int = None
    done: int = None
    mon: tuple = None  # (evm_x, evm_y, slips, scale)
    timing_lock: int = 0
    eq_reinit_count: int = 0
    own_in_force: int = 1


@dataclass
class SeqOutputs:
    own_words: int = 0
    own_value: list = field(default_factory=lambda: [0] * 6)
    timing_hold: int = 0
    timing_enable: int = 0
    sweep_start: int = 0
    cand_applied: int = 0
    cand_block: int = 0
    sweep_abort: int = 0
    lol: int = 0
    stat: list = field(default_factory=lambda: [0] * 6)
    evt_seq_timeout: int = 0
    evt_loss_of_lock: int = 0


class SeqModel:
    """The sequencer from the end of a reset, word by word.

    ``tick(cfg, inputs)`` takes the committed words on ``cfg_*`` and the
    inputs of one tick and returns the outputs as they are after that clock
    edge. ``idle()`` is a cycle without a tick. ``read_timeout_count`` set on
    either call is a read of ``SEQ_TIMEOUT_COUNT`` whose setup cycle is that
    cycle.
    """

    def __init__(self, P, N, timeout_max=TIMEOUT_MAX):
        self.P = P
        self.N = N
        self.lead = lead_of(P, N)
        self.step_position = 10 - self.lead
        self.timeout_max = timeout_max
        self.trace = []
        self.reset()

    def reset(self):
        self.word = 0
        self.state = IDLE
        self.age = 0
        self.settled = 0
        self.dwell = 0
        self.windows = 0
        self.fallback = 0
        self.delta = 0
        self.cd = 0
        self.eq_mode = 0
        self.scale = 0
        self.newest_scale = 0
        self.sweep_started = 0
        self.cand_wait = 0
        self.last_in_force = 0
        self.timeout_count = 0
        self.sweep_result = 0
        self.lock_words = 0
        self.acquire_start = 0
        self.previous_reinit = 0
        self.flags = {}
        self.out = SeqOutputs()
        self.out.stat = self._status()

    # collected inputs
    def _collect(self, inputs):
        if inputs.tone is not None:
            self.flags["tone"] = signed(inputs.tone, 12)
        if inputs.cand is not None:
            self.flags["cand"] = signed(inputs.cand, 18)
        if inputs.done is not None:
            self.flags["done"] = signed(inputs.done, 18)
        if inputs.mon is not None:
            self.flags["mon"] = inputs.mon
            self.newest_scale = inputs.mon[3]
        if (inputs.eq_reinit_count & 0xFFFF) != self.previous_reinit:
            self.flags["reseed"] = True
        self.previous_reinit = inputs.eq_reinit_count & 0xFFFF

    def _owned(self):
        if self.state == IDLE:
            return 0, [0] * 6
        own_words = OWN_ALL
        if self.state == TRACK and not self.cfg["ctrl"] & CTRL_SCALE_AUTO:
            own_words = OWN_NO_SCALE
        preload = 2 if self.state in (COARSE, CD_SET, SWEEP, CLOCK, CMA) else 0
        coarse = self.state == COARSE
        delta = 0 if coarse else self.delta
        nco = 0 if coarse else nco_of(self.delta, self.N)
        scale = self.scale if self.state == TRACK else 0
        # grid decisions from the entry into DD on, in 16QAM only
        qam_dd = int(self.eq_mode == MODE_RDE)
        values = [
            self.cd & 0x3_FFFF,
            delta & 0xFFF,
            self.eq_mode | qam_dd << 2,
            preload,
            nco & 0xF_FFFF,
            ((scale >> 12) & 0xFFF) << 16 | (scale & 0xFFF),
        ]
        return own_words, values

    def _status(self):
        hold = int(self.state in (COARSE, CD_SET, SWEEP))
        state_word = self.state | self.fallback << 4 | self.settled << 5 | hold << 6 | self.last_in_force << 7
        sweep = self.sweep_result
        return [
            state_word,
            self.timeout_count,
            self.delta & 0xFFF,
            sweep,
            self.cd & 0x3_FFFF,
            self.lock_words & 0xFFFF_FFFF,
        ]

    def _enter(self, state):
        self.state = state
        self.age = 0
        self.settled = 0
        self.dwell = 0
        self.windows = 0
        self.cand_wait = 0
        if state == CD_SET:
            self.cd = signed(self.cfg["cd"], 18)
        if state == SWEEP:
            self.sweep_started = 0
        if state in (COARSE, CD_SET, SWEEP, CLOCK):
            self.eq_mode = 0
        elif state == CMA:
            self.eq_mode = MODE_CMA
        elif state == DD:
            self.eq_mode = MODE_RDE if self.cfg["demap_ctrl"] & 1 else MODE_DD
        if state == TRACK:
            self.scale = self.newest_scale
        else:
            self.scale = 0

    def _step(self, inputs, out):
        cfg = self.cfg
        ctrl = cfg["ctrl"]
        in_force = inputs.own_in_force & 1
        self.last_in_force = in_force
        flags = self.flags
        state = self.state
        settled = bool(self.settled or in_force)
        nxt = None
        timeout = False
        lost = False
        abort = False

        if not ctrl & CTRL_ENABLE:
            if state != IDLE:
                nxt = IDLE
                abort = state == SWEEP
            self.fallback = 0
        elif state == IDLE:
            nxt = COARSE
            self.acquire_start = self.word
        elif state == COARSE:
            if settled and "tone" in flags:
                self.delta = flags["tone"]
                provisioned = ctrl & CTRL_CD_PROV and not self.fallback
                nxt = CD_SET if provisioned else SWEEP
        elif state == CD_SET:
            if settled:
                nxt = CLOCK
        elif state == SWEEP:
            if self.cand_wait and in_force:
                out.cand_applied = 1
                out.cand_block = (self.word + self.lead) // 10
                self.cand_wait = 0
            if settled and not self.sweep_started:
                out.sweep_start = 1
                self.sweep_started = 1
            elif self.sweep_started and settled and "done" in flags:
                self.cd = flags["done"]
                self.sweep_result = 0x8000_0000 | (self.cd & 0x3_FFFF)
                nxt = CLOCK
            elif self.sweep_started and "cand" in flags:
                self.cd = flags["cand"]
                self.cand_wait = 1
        elif state == CLOCK:
            if settled and inputs.timing_lock:
                nxt = CMA
        elif state == CMA:
            if settled:
                self.dwell += 1
                if self.dwell >= max(1, cfg["dwell"] & 0xFFFF):
                    nxt = DD
        elif state == DD:
            if "reseed" in flags:
                nxt = CMA
            elif settled:
                self.dwell += 1
                if self.dwell >= max(1, cfg["dwell"] >> 16 & 0xFFFF):
                    nxt = CARRIER
        elif state == CARRIER:
            if "reseed" in flags:
                nxt = CMA
            elif settled and "mon" in flags:
                evm_x, evm_y, slips, _ = flags["mon"]
                limit = cfg["lock"] & 0xFFFF
                good = evm_x <= limit and evm_y <= limit and slips <= (cfg["lock"] >> 24 & 0xFF)
                self.windows = self.windows + 1 if good else 0
                if self.windows >= max(1, cfg["lock"] >> 16 & 0xFF):
                    nxt = TRACK
        elif state == TRACK:
            # only the window count waits for the state to settle
            if settled and "mon" in flags:
                evm_x, evm_y, slips, _ = flags["mon"]
                limit = cfg["lol"] & 0xFFFF
                bad = evm_x > limit or evm_y > limit or slips > (cfg["lock"] >> 24 & 0xFF)
                self.windows = self.windows + 1 if bad else 0
            windows_lost = settled and self.windows >= max(1, cfg["lol"] >> 16 & 0xFF)
            if windows_lost or "reseed" in flags or not inputs.timing_lock:
                lost = True
                nxt = COARSE
                self.acquire_start = self.word
            if not lost and "mon" in flags:
                self.scale = self.newest_scale

        if nxt is None and state not in (IDLE, TRACK):
            self.age += 1
            limit = min(max(state_timeout(state, cfg), 1), self.timeout_max)
            if self.age >= limit:
                timeout = True
                nxt = COARSE
                abort = state == SWEEP
                if ctrl & CTRL_CD_PROV and ctrl & CTRL_FALLBACK:
                    self.fallback = 1

        if nxt is None:
            self.settled = int(settled)
        else:
            self._enter(nxt)
            if nxt == TRACK:
                self.lock_words = self.word - self.acquire_start

        if timeout:
            self.timeout_count = min(0xFFFF, self.timeout_count + 1)
        out.sweep_abort = int(abort)
        out.lol = int(lost)
        self.pulse_timeout = int(timeout)
        self.pulse_lost = int(lost)
        self.flags = {}
        if nxt is not None or timeout or lost:
            self.trace.append((self.word, self.state, timeout, lost))

    def tick(self, cfg, inputs, read_timeout_count=False):
        full = dict(CFG_DEFAULTS)
        full.update(cfg)
        previous = self.out
        out = SeqOutputs(cand_block=previous.cand_block)
        self.pulse_timeout = 0
        self.pulse_lost = 0
        if read_timeout_count:
            self.timeout_count = 0
        self._collect(inputs)
        if self.word % 10 == self.step_position:
            self.cfg = full
            self._step(inputs, out)
        self.word += 1
        self._finish(out)
        return out

    def idle(self, read_timeout_count=False):
        previous = self.out
        out = SeqOutputs(
            sweep_start=previous.sweep_start,
            cand_applied=previous.cand_applied,
            cand_block=previous.cand_block,
            sweep_abort=previous.sweep_abort,
            lol=previous.lol,
        )
        self.pulse_timeout = 0
        self.pulse_lost = 0
        if read_timeout_count:
            self.timeout_count = 0
        self._finish(out)
        return out

    def _finish(self, out):
        if not hasattr(self, "cfg"):
            self.cfg = dict(CFG_DEFAULTS)
        out.own_words, out.own_value = self._owned()
        out.timing_hold = int(self.state in (COARSE, CD_SET, SWEEP))
        out.timing_enable = int(self.state != IDLE)
        out.stat = self._status()
        out.evt_seq_timeout = self.pulse_timeout
        out.evt_loss_of_lock = self.pulse_lost
        self.out = out
