import fcntl
import re
import time
from pathlib import Path

import pytest

from dsc_model import regs
from dsc_tb.runner import run
from dsc_tb.scripts import load_script
from dsc_tb.seeds import seeds


def _model(p=16, n=256, chain_latency=None):
    model = regs.RegModel(p, n, chain_latency)
    model.hw_release()
    return model


def test_table():
    for p, n in ((16, 256), (160, 2048)):
        table = regs.register_table(p, n)
        addrs = [r.addr for r in table]
        assert len(set(addrs)) == len(addrs)
        assert all(a % 4 == 0 and a < 0x1000 for a in addrs)
        assert all(r.reset & ~r.mask == 0 for r in table)
        by_name = {r.name: r for r in table}
        assert by_name["CONFIG"].reset == (n.bit_length() - 1) << 16 | p
        assert by_name["CD_SCALE"].reset == 17_622_703 * (2048 // n) ** 2
    assert regs.lead(160, 2048) == 3 and regs.lead(16, 256) == 6


def _interface_map():
    """Rows of the register map tables of interface.rst as (address, name, access, reset, description).

    The tables are simple tables. A table without an access column takes the
    access that the sentence "Every ... register is XX *yy*" before it gives.
    """
    text = (Path(__file__).resolve().parents[2] / "doc" / "interface.rst").read_text()
    lines = text[text.index("\nRegister map\n") :].splitlines()
    rows, default = [], None
    for index, line in enumerate(lines):
        sentence = re.search(r"Every \w+ register is (\w+) \*(\w+)\*", line)
        if sentence:
            default = f"{sentence.group(1)} {sentence.group(2)}"
        if not (line.startswith("Addr ") and index and lines[index - 1].startswith("=")):
            continue
        starts = [m.start() for m in re.finditer(r"=+", lines[index - 1])]
        header = [line[a:b].strip() for a, b in zip(starts, starts[1:] + [None])]
        table = []
        for row in lines[index + 2 :]:
            if row.startswith("="):
                break
            cells = [row[a:b].strip() for a, b in zip(starts, starts[1:] + [None])]
            if cells[0]:
                table.append(cells)
            elif table:
                table[-1] = [f"{old} {new}".strip() for old, new in zip(table[-1], cells)]
        for cells in table:
            entry = dict(zip(header, cells))
            access = entry.get("Access", default)
            assert access, f"no access for {entry['Name']}"
            rows.append((entry["Addr"], entry["Name"], access, entry["Reset"], entry["Fields"]))
        default = None
    return rows


def test_table_matches_interface():
    rows = _interface_map()
    assert len(rows) > 30, "register map tables not found in interface.rst"
    table = {r.addr: r for r in regs.register_table(16, 256)}
    seen = set()
    for addr_text, name, access, reset, description in rows:
        addr = int(addr_text, 16)
        seen.add(addr)
        reg = table.get(addr)
        assert reg is not None, f"{name} at {addr_text} is not in the register model"
        assert reg.name == name.strip("`"), (addr_text, name)
        kind = access.split()
        assert reg.access == kind[0], reg.name
        assert reg.shadow == ("sh" in kind) and reg.datapath == ("dp" in kind), reg.name
        if re.fullmatch(r"(0x[0-9A-Fa-f_]+|\d+)", reset):
            assert reg.reset == int(reset.replace("_", ""), 0), reg.name
        fields = re.findall(r"\[(\d+)(?::(\d+))?\]", description)
        if fields and reg.name not in ("IRQ_STATUS", "IRQ_ENABLE"):
            mask = 0
            for high, low in fields:
                low = int(low or high)
                mask |= ((1 << (int(high) - low + 1)) - 1) << low
            assert reg.mask == mask, f"{reg.name} mask 0x{reg.mask:x}, fields give 0x{mask:x}"
    assert seen == set(table), f"model registers missing from interface.rst: {sorted(set(table) - seen)}"


def test_c_header_matches_table():
    text = (Path(__file__).resolve().parents[2] / "sw" / "include" / "dsc_regs.h").read_text()
    defines = dict(re.findall(r"#define\s+DSC_(\w+)\s+UINT32_C\((0x[0-9A-Fa-f]+|\d+)\)", text))
    for reg in regs.register_table(16, 256):
        assert int(defines.get(reg.name, "-1"), 0) == reg.addr, f"DSC_{reg.name} in dsc_regs.h"
        reset = defines.get(f"{reg.name}_RESET")
        if reset is not None:
            assert int(reset, 0) == reg.reset, f"DSC_{reg.name}_RESET in dsc_regs.h"


def test_id_value_in_rtl_include():
    text = (Path(__file__).resolve().parents[2] / "rtl" / "include" / "dsc_regs.vh").read_text()
    value = re.search(r"`define\s+DSC_ID_VALUE\s+32'h([0-9A-Fa-f_]+)", text)
    assert value is not None, "DSC_ID_VALUE not found in dsc_regs.vh"
    assert int(value.group(1).replace("_", ""), 16) == regs.ID_VALUE == 0x4453_4302


def _params_vh(p, n):
    """Evaluate the localparams of dsc_params.vh at one size."""
    text = (Path(__file__).resolve().parents[2] / "rtl" / "include" / "dsc_params.vh").read_text()
    values = {"P": p, "N": n}
    for name, expr in re.findall(r"localparam\s+(\w+)\s*=\s*([^;]+);", text):
        expr = re.sub(r"\$clog2\(([^()]*)\)", r"clog2(\1)", expr).replace("/", "//")
        values[name] = eval(expr, {"clog2": lambda x: (int(x) - 1).bit_length()}, dict(values))
    return values


def test_chain_latency_matches_params():
    # the bench types CHAIN_LATENCY from the latency table of architecture.rst
    from tb_regs import CHAIN_LATENCY_TABLE

    for (p, n), latency in CHAIN_LATENCY_TABLE.items():
        values = _params_vh(p, n)
        assert values["CHAIN_LATENCY"] == latency, (p, n)
        assert values["COMMIT_HOLD"] == regs.lead(p, n) + latency + 4
        assert values["LEAD"] == regs.lead(p, n)


@pytest.mark.parametrize("p,n", [(16, 256), (160, 2048)])
def test_model_commit_block(p, n):
    lead = regs.lead(p, n)
    for word in range(0, 45):
        model = _model(p, n)
        for _ in range(word):
            model.cycle(adc_valid=True)
        model.cycle()
        # the commit comes one cycle after the tick of word - 1, before that of word
        model.cycle(access=(0x00C, 1), adc_valid=True)
        for _ in range(40):
            model.cycle(adc_valid=True)
        b = max(1, -(-(word + lead) // 10))
        assert model.latches == [(10 * b - lead, b)], (word, model.latches)
        assert model.commit_block == b and model.epoch == 1


def test_model_commit_in_latch_cycle():
    model = _model()
    lead = regs.lead(16, 256)
    for _ in range(10 - lead + 1):
        model.cycle(adc_valid=True)
    # word 10 - lead arrived in the previous cycle, so its root tick is in the cycle of the write
    model.cycle(access=(0x00C, 1))
    assert model.latches == [(10 - lead, 1)]


def test_model_pending_and_refused():
    model = _model(chain_latency=11)
    model.cycle(access=(0x100, 0x1))
    model.cycle(access=(0x00C, 1))
    for _ in range(6):
        model.cycle(adc_valid=True)
    assert model.busy and model.latches == [(4, 1)]
    model.cycle(access=(0x100, 0x2))
    assert model.cycle(access=(0x00C, 1)) == (None, False)
    assert model.cycle(access=(0x00C, 1)) == (None, True)
    assert model.status & 3 == 3
    model.cycle(access=(0x100, 0x4))
    for _ in range(80):
        model.cycle(adc_valid=True)
    # released at word 10 + 11 + 4 = 25, so the waiting commit takes the latch point of word 34
    assert [b for _, b in model.latches] == [1, 4]
    assert model.configs[1]["FE_CTRL"] == 1 and model.configs[4]["FE_CTRL"] == 2
    assert model.shadow["FE_CTRL"] == 4
    assert model.irq_status & 1


def _two_commits(chain_latency):
    model = _model(chain_latency=chain_latency)
    model.cycle(access=(0x00C, 1))
    for _ in range(6):
        model.cycle(adc_valid=True)
    model.cycle(access=(0x00C, 1))
    for _ in range(60):
        model.cycle(adc_valid=True)
    return [b for _, b in model.latches]


def test_model_release_word():
    # release at word 14 + L: a latch point at or after it takes the waiting commit
    assert _two_commits(11) == [1, 4]
    assert _two_commits(10) == [1, 3]
    assert _two_commits(0) == [1, 2]


def test_model_soft_reset():
    model = _model()
    model.cycle(access=(0x180, 0x55))
    model.cycle(access=(0x00C, 1))
    assert model.cycle(access=(0x008, 1)) == (None, False)
    assert model.status == regs.STATUS_SRST_ACTIVE | regs.STATUS_SRST_APPLIED
    assert model.committed["CD_VALUE"] == 0x55
    assert model.cycle(access=(0x01C, None)) == (0, True)
    assert model.cycle(access=(0x00C, 1)) == (None, True)
    model.cycle(access=(0x008, 0), adc_valid=True)
    assert model.words == 0
    model.cycle(access=(0x00C, 1), adc_valid=True)
    assert model.status == regs.STATUS_PENDING
    assert model.configs == {0: model.configs[0]} and model.configs[0]["CD_VALUE"] == 0x55


# levels in use of interface.rst: (EQ_CMA_RADIUS, EQ_DD_LEVEL, DEMAP_LEVEL) by format
LEVELS_QPSK = (0x8000, 0x80, 0x40)
LEVELS_16QAM = (42_886, 57, 57)


def _levels(view):
    return tuple(view[name] for name in ("EQ_CMA_RADIUS", "EQ_DD_LEVEL", "DEMAP_LEVEL"))


@pytest.mark.parametrize("n", [256, 2048])
def test_model_levels_follow_format(n):
    reset = regs.shadow_reset(n)
    assert _levels(reset) == (0, 0, 0)
    assert _levels(regs.levels_in_use(reset)) == LEVELS_QPSK
    assert _levels(regs.levels_in_use({**reset, "DEMAP_CTRL": 1})) == LEVELS_16QAM
    assert _levels(regs.levels_in_use({**reset, "DEMAP_CTRL": 3, "DEMAP_LEVEL": 80})) == LEVELS_16QAM[:2] + (80,)
    assert _levels(regs.levels_in_use({**reset, "EQ_DD_LEVEL": 1})) == (0x8000, 1, 0x40)
    # the sequencer's owned words leave the levels alone
    assert _levels(regs.overlay({**reset, "DEMAP_CTRL": 1}, 0x3F, [1, 2, 3, 0, 4, 5])) == LEVELS_16QAM


@pytest.mark.parametrize("n", [256, 2048])
@pytest.mark.parametrize("modulation, levels", [("qpsk", LEVELS_QPSK), ("16qam", LEVELS_16QAM)])
def test_targets_firmware_commits_format_alone(n, modulation, levels):
    from dsc_model.chain import Schedule, Sizes

    targets = load_script("targets_acq")
    committed = targets.firmware_set(n, modulation, "provisioned", 5_300)
    changed = {name for name, value in committed.items() if value != regs.shadow_reset(n)[name]}
    assert changed <= {"SEQ_CTRL", "SEQ_CD", "DEMAP_CTRL"}, changed
    words, values = regs.effective_own(committed, 0, [0] * len(regs.OWNED))
    assert _levels(regs.overlay(committed, words, values)) == levels
    assert _levels(Schedule(Sizes(16 if n == 256 else 160, n), {0: committed}).for_block(0)) == levels


TESTS = [
    "reset_values",
    "access_types",
    "unmapped_and_unaligned",
    "pready_during_reset",
    "interrupt",
    "commit_positions",
    "commit_pending_and_refused",
    "shadow_write_after_commit",
    "soft_reset_access_rules",
    "soft_reset_commit_in_flight",
    "resets_in_mid_traffic",
    "read_held_across_reset",
    "soft_reset_wait_states",
    "id_register",
    "format_levels",
    "hw_reset_wait_states",
]
TOP_TESTS = TESTS + [
    "tap_snapshot_reset",
    "datapath_after_commits",
    "tap_busy_after_command",
    "tap_command_at_reset_end",
    "stat_read_after_short_reset",
]
FULL_TESTS = ["reset_values", "commit_positions", "commit_pending_and_refused", "frontend_commit_word"]

CTRL_KNOWN = {}
TOP_KNOWN = {}


def _run(build, mode, p, n, testcase=None, seed=1):
    toplevel = "dsc_ctrl" if mode == "ctrl" else "dsc_top"
    lock_path = Path(__file__).resolve().parents[2] / "build" / f"{build}.lock"
    lock_path.parent.mkdir(exist_ok=True)
    start = time.monotonic()
    # runs that share a test folder wait for each other, so xdist workers never write one results file at once
    with open(lock_path, "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        run(
            toplevel=toplevel,
            filelist=toplevel,
            test_module="tb_regs",
            build_name=build,
            parameters={"P": p, "N": n},
            extra_env={"DSC_P": str(p), "DSC_N": str(n), "DSC_REGS_MODE": mode, "DSC_SEED": str(seed)},
            testcase=testcase,
            seed=seed,
        )
    return time.monotonic() - start


# known failures run apart in the same folder, so that the rest keep a plain pass or fail


CTRL_TESTS = TESTS + ["owned_fields"]


@pytest.mark.parametrize("seed", seeds())
def test_regs_ctrl(seed):
    name = "regs_ctrl_16" if seed == 1 else f"regs_ctrl_16_seed{seed}"
    _run(name, "ctrl", 16, 256, [t for t in CTRL_TESTS if t not in CTRL_KNOWN], seed)


if CTRL_KNOWN:

    @pytest.mark.parametrize(
        "testcase", [pytest.param(t, marks=pytest.mark.xfail(strict=True, reason=r)) for t, r in CTRL_KNOWN.items()]
    )
    def test_regs_ctrl_known(testcase):
        _run("regs_ctrl_16", "ctrl", 16, 256, testcase)


@pytest.mark.parametrize("seed", seeds(test=(1,), slow=(2, 3)))
def test_regs_top(seed):
    name = "regs_top_16" if seed == 1 else f"regs_top_16_seed{seed}"
    _run(name, "top", 16, 256, [t for t in TOP_TESTS if t not in TOP_KNOWN], seed)


if TOP_KNOWN:

    @pytest.mark.parametrize(
        "testcase", [pytest.param(t, marks=pytest.mark.xfail(strict=True, reason=r)) for t, r in TOP_KNOWN.items()]
    )
    def test_regs_top_known(testcase):
        _run("regs_top_16", "top", 16, 256, testcase)


@pytest.mark.slow
def test_regs_top_full():
    elapsed = _run("regs_top_160", "top", 160, 2048, FULL_TESTS)
    print(f"full-size register tests took {elapsed:.0f} s")
