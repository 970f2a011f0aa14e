"""Self-checks of the transaction-level model (run with pytest from dv/model)."""

import os
import re
import struct

import numpy as np
import pytest

from gsic_model import txn
from gsic_model.txn import (BEAT_BYTES, Block, Completion, Descriptor, ErrorWindow, Memory,
                            ST_ERR_DESC, ST_ERR_FETCH, ST_ERR_RD, ST_ERR_WR, ST_OK)

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
DEFS = os.path.join(REPO, "rtl", "gsic_defs.vh")
HEADER = os.path.join(REPO, "doc", "gsic_regs.h")

POISON = 0x80
DESC_RING = 0x10000
CPL_RING = 0x20000


def localparams():
    values = {}
    pattern = re.compile(r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    with open(DEFS) as handle:
        for name, expr in pattern.findall(handle.read()):
            expr = expr.strip()
            match = re.fullmatch(r"(\d+)?'([dhb])([0-9a-fA-F_]+)", expr)
            if match:
                values[name] = int(match.group(3).replace("_", ""), {"d": 10, "h": 16, "b": 2}[match.group(2)])
            elif re.fullmatch(r"\d+", expr):
                values[name] = int(expr)
    return values


def header_defines():
    values = {}
    with open(HEADER) as handle:
        for name, number in re.findall(r"#define\s+(GSIC_\w+)\s+\(?(0x[0-9A-Fa-f]+|\d+)u?\)?\s*$",
                                       handle.read(), re.M):
            values[name] = int(number, 0)
    return values


def stub_detect(h, y, sigma2, op, qam):
    """Bytes that identify the RE (antenna 0 I word) and the byte position."""
    width = sum(txn.QAM_BITS[q] for q in qam)
    tag = y[:, 0, 0].astype(np.int64)
    out = (tag[:, None] * 3 + np.arange(width)[None, :]) % 255 - 127
    return out.astype(np.int8)


def valid_desc(**changes):
    desc = Descriptor(op=txn.OP_SIC, ant=64, layers=4, nsym=2, prb_first=5, prb_count=3,
                      qam=[1, 0, 3, 2] + [0] * 12, sigma2=1000, y=0x100000, y_stride=0x10000,
                      h=0x200000, h_stride=0x400, llr=0x300000, tag=0x1234)
    for name, value in changes.items():
        setattr(desc, name, value)
    return desc


def fill_job(mem, desc):
    """Write y with the job RE index in antenna 0 (I) and random other words."""
    rng = np.random.default_rng(1)
    per_prb = desc.nsym * 12
    for index in range(desc.prb_count):
        prb = desc.prb_first + index
        addr, size = txn.h_chunk(desc, prb)
        mem.write(addr, rng.integers(-2000, 2000, size // 2, dtype=np.int16).tobytes())
        for symbol in range(desc.nsym):
            addr, size = txn.y_chunk(desc, prb, symbol)
            words = rng.integers(-2000, 2000, (12, desc.ant, 2), dtype=np.int16)
            words[:, 0, 0] = index * per_prb + symbol * 12 + np.arange(12)
            mem.write(addr, words.tobytes())


def expected_stream(desc, re_count):
    qam = desc.layer_qam()
    width = sum(txn.QAM_BITS[q] for q in qam)
    tags = np.arange(re_count)
    out = (tags[:, None] * 3 + np.arange(width)[None, :]) % 255 - 127
    return out.astype(np.int8).tobytes()


def make_block(descs, desc_size=16, cpl_size=16, rd_errors=(), wr_errors=(), llr_size=None):
    mem = Memory()
    for index, desc in enumerate(descs):
        if isinstance(desc, Descriptor):
            mem.write(DESC_RING + index * 64, desc.pack())
            if not txn.validate(desc):
                fill_job(mem, desc)
                mem.fill_range(desc.llr, llr_size or round_up(desc.llr_bytes_total() + 256), POISON)
    block = Block(mem, rd_errors, wr_errors, detect=stub_detect)
    for offset, value in ((txn.REG_DESC_BASE_LO, DESC_RING), (txn.REG_DESC_SIZE, desc_size),
                          (txn.REG_CPL_BASE_LO, CPL_RING), (txn.REG_CPL_SIZE, cpl_size),
                          (txn.REG_CTRL, txn.CTRL_ENABLE)):
        block.write_reg(offset, value)
    return block


def round_up(value, step=BEAT_BYTES):
    return (value + step - 1) // step * step


# Constants against the shared definitions

def test_constants_match_defs():
    lp = localparams()
    for name in ("REG_ID", "REG_VERSION", "REG_CTRL", "REG_STATUS", "REG_IRQ_STATUS", "REG_IRQ_ENABLE",
                 "REG_RD_LEAD", "REG_DESC_BASE_LO", "REG_DESC_BASE_HI", "REG_DESC_SIZE", "REG_DESC_TAIL",
                 "REG_DESC_HEAD", "REG_CPL_BASE_LO", "REG_CPL_BASE_HI", "REG_CPL_SIZE", "REG_CPL_HEAD",
                 "REG_CPL_TAIL", "REG_FAULT_INFO", "REG_FAULT_ADDR_LO", "REG_FAULT_ADDR_HI",
                 "REG_JOB_COUNT", "REG_BUSY_CYCLES", "ST_OK", "ST_ERR_DESC", "ST_ERR_FETCH",
                 "ST_ERR_RD", "ST_ERR_WR", "OP_SIC", "OP_MMSE", "QAM_QPSK", "QAM_16", "QAM_64",
                 "QAM_256", "GSIC_ID", "GSIC_VERSION", "RD_LEAD_DEFAULT", "FAULT_CPL_WRITE",
                 "MAX_PRB", "RING_MAX", "DESC_BYTES", "CPL_BYTES"):
        assert getattr(txn, name) == lp[name], name
    for name, bit in (("CTRL_ENABLE", "CTRL_ENABLE_BIT"), ("CTRL_QRESET", "CTRL_QRESET_BIT"),
                      ("STATUS_BUSY", "STATUS_BUSY_BIT"), ("STATUS_IDLE", "STATUS_IDLE_BIT"),
                      ("STATUS_HALTED", "STATUS_HALTED_BIT"), ("STATUS_FAULT", "STATUS_FAULT_BIT"),
                      ("IRQ_CPL", "IRQ_CPL_BIT"), ("IRQ_FAULT", "IRQ_FAULT_BIT"), ("IRQ_IDLE", "IRQ_IDLE_BIT")):
        assert getattr(txn, name) == 1 << lp[bit], name


def test_descriptor_layout_matches_defs():
    lp = localparams()
    lsb = {name: bit for bit, _, name in Descriptor.LAYOUT}
    for field, param in (("op", "DESC_OP_LSB"), ("rsv0", "DESC_RSV0_LSB"), ("ant", "DESC_ANT_LSB"),
                         ("layers", "DESC_LAYERS_LSB"), ("nsym", "DESC_NSYM_LSB"),
                         ("prb_first", "DESC_PRB_FIRST_LSB"), ("rsv1", "DESC_RSV1_LSB"),
                         ("prb_count", "DESC_PRB_COUNT_LSB"), ("rsv2", "DESC_RSV2_LSB"),
                         ("sigma2", "DESC_SIGMA2_LSB"), ("y", "DESC_Y_LSB"),
                         ("y_stride", "DESC_Y_STRIDE_LSB"), ("h", "DESC_H_LSB"),
                         ("h_stride", "DESC_H_STRIDE_LSB"), ("llr", "DESC_LLR_LSB"),
                         ("tag", "DESC_TAG_LSB"), ("rsv3", "DESC_RSV3_LSB")):
        assert lsb[field] == lp[param], field
    assert Descriptor.QAM_LSB == lp["DESC_QAM_LSB"]
    entry = Completion(slot=0, tag=0xA5A5A5A5, status=3, index=0x7E, phase=1, re_count=0xBEEF, fail_prb=0x155)
    value = entry.to_int()
    assert value >> lp["CPL_TAG_LSB"] & 0xFFFFFFFF == 0xA5A5A5A5
    assert value >> lp["CPL_STATUS_LSB"] & 0xF == 3
    assert value >> lp["CPL_INDEX_LSB"] & 0xFF == 0x7E
    assert value >> lp["CPL_PHASE_LSB"] & 1 == 1
    assert value >> lp["CPL_RE_COUNT_LSB"] & 0xFFFF == 0xBEEF
    assert value >> lp["CPL_FAIL_PRB_LSB"] & 0x1FF == 0x155
    assert value >> lp["CPL_CYCLES_LSB"] == 0
    assert Completion.unpack(entry.pack()).to_int() == value


def test_header_matches_model():
    defines = header_defines()
    for name in ("ID", "VERSION", "CTRL", "STATUS", "IRQ_STATUS", "IRQ_ENABLE", "RD_LEAD", "DESC_BASE_LO",
                 "DESC_BASE_HI", "DESC_SIZE", "DESC_TAIL", "DESC_HEAD", "CPL_BASE_LO", "CPL_BASE_HI",
                 "CPL_SIZE", "CPL_HEAD", "CPL_TAIL", "FAULT_INFO", "FAULT_ADDR_LO", "FAULT_ADDR_HI",
                 "JOB_COUNT", "BUSY_CYCLES"):
        assert defines["GSIC_REG_" + name] == getattr(txn, "REG_" + name), name
    for name in ("OK", "ERR_DESC", "ERR_FETCH", "ERR_RD", "ERR_WR"):
        assert defines["GSIC_ST_" + name] == getattr(txn, "ST_" + name)
    assert defines["GSIC_ID_VALUE"] == txn.GSIC_ID
    assert defines["GSIC_VERSION_VALUE"] == txn.GSIC_VERSION
    assert defines["GSIC_RD_LEAD_RESET"] == txn.RD_LEAD_DEFAULT
    # byte offsets of the C structs against the bit layout
    lsb = {name: bit for bit, _, name in Descriptor.LAYOUT}
    for field, macro in (("ant", "ANT"), ("layers", "LAYERS"), ("nsym", "NSYM"), ("prb_first", "PRB_FIRST"),
                         ("prb_count", "PRB_COUNT"), ("sigma2", "SIGMA2"), ("y", "Y"), ("y_stride", "Y_STRIDE"),
                         ("h", "H"), ("h_stride", "H_STRIDE"), ("llr", "LLR"), ("tag", "TAG"),
                         ("rsv3", "PRIOR")):
        assert defines["GSIC_DESC_OFF_" + macro] * 8 == lsb[field], field
    assert defines["GSIC_DESC_OFF_PRIOR_CFG"] * 8 == lsb["rsv3"] + Descriptor.PRIOR_BITS
    assert "GSIC_DESC_OFF_RESERVED" not in defines


def test_descriptor_round_trip():
    desc = valid_desc(rsv3=5, tag=0xFFFFFFFF, qam=[3] * 16, layers=16)
    again = Descriptor.unpack(desc.pack())
    assert again == desc
    raw = desc.pack()
    assert raw[1] == 64 and raw[2] == 16 and raw[3] == 2
    assert struct.unpack_from("<Q", raw, 16)[0] == desc.y
    assert struct.unpack_from("<Q", raw, 28)[0] == desc.h
    assert struct.unpack_from("<Q", raw, 40)[0] == desc.llr
    assert struct.unpack_from("<I", raw, 48)[0] == 0xFFFFFFFF


# Validation, rule by rule

RULES = [
    ("op", dict(op=2)), ("op", dict(op=15)),
    ("reserved", dict(rsv0=8)), ("reserved", dict(rsv1=1)), ("reserved", dict(rsv2=0x40)),
    ("reserved", dict(rsv3=1)), ("reserved", dict(rsv3=1 << 95)),
    ("ant", dict(ant=48)), ("ant", dict(ant=8)), ("ant", dict(ant=0)), ("ant", dict(ant=255)),
    ("layers", dict(layers=0, qam=[0] * 16)), ("layers", dict(layers=17, qam=[0] * 16)),
    ("nsym", dict(nsym=0)), ("nsym", dict(nsym=15)), ("nsym", dict(nsym=255)),
    ("prb_count", dict(prb_count=0)),
    ("prb_range", dict(prb_first=271, prb_count=3)), ("prb_range", dict(prb_first=273, prb_count=1)),
    ("prb_range", dict(prb_first=511, prb_count=1)),
    ("qam_unused", dict(qam=[1, 0, 3, 2, 1] + [0] * 11)), ("qam_unused", dict(qam=[1, 0, 3, 2] + [0] * 11 + [3])),
    ("sigma2", dict(sigma2=0)),
    ("y_align", dict(y=0x100040)), ("y_align", dict(y=0x100001)), ("y_range", dict(y=1 << 40)),
    ("y_range", dict(y=(1 << 63) | 0x100000)),
    ("y_stride", dict(y_stride=0x10040)), ("y_stride", dict(y_stride=1)),
    ("h_align", dict(h=0x200010)), ("h_range", dict(h=0x200000 | (1 << 41))),
    ("h_stride", dict(h_stride=0x440)),
    ("llr_align", dict(llr=0x300004)), ("llr_range", dict(llr=0x300000 | (1 << 50))),
]


def test_valid_descriptor_passes():
    assert txn.validate(valid_desc()) == []


@pytest.mark.parametrize("rule,changes", RULES)
def test_each_rule_alone(rule, changes):
    assert txn.validate(valid_desc(**changes)) == [rule]


def test_prb_count_above_limit_breaks_two_rules():
    assert txn.validate(valid_desc(prb_first=0, prb_count=274)) == ["prb_count", "prb_range"]


@pytest.mark.parametrize("changes", [
    dict(prb_first=0, prb_count=273), dict(prb_first=272, prb_count=1), dict(nsym=1), dict(nsym=14),
    dict(ant=16), dict(ant=32), dict(layers=1, qam=[3] + [0] * 15), dict(layers=16, qam=[3] * 16),
    dict(op=txn.OP_MMSE), dict(sigma2=0xFFFFFFFF), dict(y=(1 << 40) - 128), dict(y_stride=0),
    dict(h_stride=0), dict(y_stride=0xFFFFFF80), dict(tag=0xFFFFFFFF), dict(llr=0),
])
def test_boundaries_accepted(changes):
    assert txn.validate(valid_desc(**changes)) == []


@pytest.mark.parametrize("rule,changes", [
    ("ant_build", dict(ant=32)), ("ant_build", dict(ant=64)),
    ("layers_build", dict(layers=5, qam=[1, 0, 3, 2, 1] + [0] * 11)),
    ("layers_build", dict(layers=16, qam=[2] * 16)),
])
def test_reduced_build_limits(rule, changes):
    desc = valid_desc(**{"ant": 16, **changes})
    assert txn.validate(desc) == []
    assert txn.validate(desc, num_ant=16, max_layers=4) == [rule]


@pytest.mark.parametrize("changes", [dict(layers=4), dict(layers=1, qam=[3] + [0] * 15)])
def test_reduced_build_takes_its_own_limits(changes):
    assert txn.validate(valid_desc(ant=16, **changes), num_ant=16, max_layers=4) == []


def test_reduced_build_names_no_second_rule():
    for changes, rule in ((dict(ant=48), "ant"), (dict(ant=128), "ant"),
                          (dict(ant=16, layers=17, qam=[0] * 16), "layers")):
        assert txn.validate(valid_desc(**changes), num_ant=16, max_layers=4) == [rule]


def test_caps_register():
    for build, value in (((64, 16), 0x1040), ((16, 4), 0x0410), ((32, 8), 0x0820)):
        block = Block(Memory(), detect=stub_detect, num_ant=build[0], max_layers=build[1])
        assert block.read_reg(txn.REG_CAPS) == (value, 0xFFFFFFFF)
        block.write_reg(txn.REG_CAPS, 0xFFFFFFFF)
        block.reset()
        assert block.read_reg(txn.REG_CAPS) == (value, 0xFFFFFFFF)
    assert Block(Memory(), detect=stub_detect).read_reg(txn.REG_CAPS)[0] == 0x1040


def test_over_limit_descriptor_completes_in_ring_order_on_a_reduced_build():
    running = valid_desc(ant=16)
    wide = valid_desc(ant=32, tag=0x32)
    deep = valid_desc(ant=16, layers=5, qam=[1] * 5 + [0] * 11, tag=0x5)
    last = valid_desc(ant=16, tag=0x77, llr=0x380000)
    mem = Memory()
    for index, desc in enumerate((running, wide, deep, last)):
        mem.write(DESC_RING + index * 64, desc.pack())
    for desc in (running, last):
        fill_job(mem, desc)
        mem.fill_range(desc.llr, round_up(desc.llr_bytes_total() + 256), POISON)
    block = Block(mem, detect=stub_detect, num_ant=16, max_layers=4)
    for offset, value in ((txn.REG_DESC_BASE_LO, DESC_RING), (txn.REG_DESC_SIZE, 16),
                          (txn.REG_CPL_BASE_LO, CPL_RING), (txn.REG_CPL_SIZE, 16),
                          (txn.REG_CTRL, txn.CTRL_ENABLE)):
        block.write_reg(offset, value)
    block.doorbell(4)
    entries = block.take_completions(4)
    assert [(e.index, e.status, e.tag) for e in entries] == [
        (0, ST_OK, 0x1234), (1, ST_ERR_DESC, 0x32), (2, ST_ERR_DESC, 0x5), (3, ST_OK, 0x77)]
    assert entries[1].re_count == entries[2].re_count == 0
    assert block.jobs[1].result is None and block.jobs[2].result is None


def test_rejected_descriptor_completes_in_ring_order_without_data_access():
    running = valid_desc()
    rejected = valid_desc(ant=48, tag=0x48)
    block = make_block([running, rejected])
    block.doorbell(2)
    first, second = block.take_completions(2)
    assert (first.status, first.tag, first.index, first.re_count) == (ST_OK, 0x1234, 0, running.re_total())
    assert (second.status, second.tag, second.index, second.re_count, second.fail_prb) == (ST_ERR_DESC, 0x48, 1, 0, 0)
    assert block.jobs[1].result is None and block.jobs[1].writes[0][1] == 16


# LLR stream

@pytest.mark.parametrize("ant,layers,nsym,prbs,qam", [
    (64, 4, 2, 3, [1, 0, 3, 2]), (16, 1, 1, 1, [3]), (32, 16, 14, 1, [q % 4 for q in range(16)]),
    (64, 8, 12, 2, [0] * 8), (16, 3, 5, 4, [2, 2, 1]),
])
def test_llr_byte_count_and_order(ant, layers, nsym, prbs, qam):
    desc = valid_desc(ant=ant, layers=layers, nsym=nsym, prb_count=prbs, qam=qam + [0] * (16 - layers),
                      h_stride=round_up(layers * ant * 4), y_stride=round_up(12 * 300 * ant * 4))
    expected_bytes = 12 * nsym * prbs * sum(txn.QAM_BITS[q] for q in qam)
    assert desc.llr_bytes_total() == expected_bytes
    block = make_block([desc])
    block.doorbell(1)
    (entry,) = block.take_completions(1)
    assert entry.status == ST_OK and entry.re_count == 12 * nsym * prbs
    assert block.jobs[0].result.llr == expected_stream(desc, 12 * nsym * prbs)
    assert block.mem.read(desc.llr, expected_bytes) == expected_stream(desc, 12 * nsym * prbs)
    assert block.mem.read(desc.llr + expected_bytes, 64) == bytes([POISON]) * 64


def test_memory_formats():
    """y and H words are read in the documented byte layout."""
    desc = valid_desc(ant=16, layers=3, nsym=2, prb_first=7, prb_count=1, h_stride=256, y_stride=0x4000)
    mem = Memory()
    for layer in range(3):
        for antenna in range(16):
            addr = desc.h + 7 * desc.h_stride + layer * 16 * 4 + antenna * 4
            mem.write(addr, struct.pack("<hh", 100 * layer + antenna, -(100 * layer + antenna)))
    for symbol in range(2):
        for sub in range(12):
            for antenna in range(16):
                addr = desc.y + symbol * desc.y_stride + (12 * 7 + sub) * 16 * 4 + antenna * 4
                mem.write(addr, struct.pack("<hh", 1000 * symbol + 10 * sub + antenna, -antenna))
    h, y = txn.job_inputs(desc, mem, 7, 24)
    assert h.shape == (16, 3, 2) and y.shape == (24, 16, 2)
    assert h[5, 2, 0] == 205 and h[5, 2, 1] == -205
    assert y[12 + 3, 9, 0] == 1000 + 30 + 9 and y[12 + 3, 9, 1] == -9


def test_model_calls_numerics_detect_prb():
    from gsic_model import numerics
    desc = valid_desc(ant=32, layers=2, nsym=1, prb_count=2, qam=[1, 3] + [0] * 14, h_stride=256)
    mem = Memory()
    rng = np.random.default_rng(7)
    for prb in (5, 6):
        addr, size = txn.h_chunk(desc, prb)
        mem.write(addr, rng.integers(-6000, 6000, size // 2, dtype=np.int16).tobytes())
        addr, size = txn.y_chunk(desc, prb, 0)
        mem.write(addr, rng.integers(-6000, 6000, size // 2, dtype=np.int16).tobytes())
    result = txn.run_job(desc, mem)
    direct = []
    for prb in (5, 6):
        h, y = txn.job_inputs(desc, mem, prb, 12)
        direct.append(numerics.detect_prb(h, y, desc.sigma2, "SIC", [1, 3])[0].tobytes())
    assert result.llr == b"".join(direct)
    assert len(result.llr) == 24 * 12


# Read-error cut

def run_with_errors(desc, rd_errors=(), wr_errors=()):
    block = make_block([desc], rd_errors=rd_errors, wr_errors=wr_errors)
    block.doorbell(1)
    (entry,) = block.take_completions(1)
    return block, entry


def test_h_error_cuts_at_prb_start():
    desc = valid_desc()
    addr, _ = txn.h_chunk(desc, 6)
    block, entry = run_with_errors(desc, [ErrorWindow(addr + 3 * BEAT_BYTES, BEAT_BYTES)])
    assert (entry.status, entry.re_count, entry.fail_prb) == (ST_ERR_RD, 24, 6)
    written = 24 * desc.llr_bytes_per_re()
    assert block.mem.read(desc.llr, written) == expected_stream(desc, 24)
    assert block.mem.read(desc.llr + written, 32) == bytes([POISON]) * 32


def test_h_error_on_first_prb_writes_nothing():
    desc = valid_desc()
    addr, _ = txn.h_chunk(desc, 5)
    block, entry = run_with_errors(desc, [ErrorWindow(addr, BEAT_BYTES)])
    assert (entry.status, entry.re_count, entry.fail_prb) == (ST_ERR_RD, 0, 5)
    assert block.mem.read(desc.llr, 16) == bytes([POISON]) * 16


def test_y_error_cuts_at_first_re_of_beat_ant16():
    desc = valid_desc(ant=16, h_stride=256)
    addr, _ = txn.y_chunk(desc, 6, 1)
    # beat 3 of the chunk holds REs 6 and 7
    block, entry = run_with_errors(desc, [ErrorWindow(addr + 3 * BEAT_BYTES, BEAT_BYTES, "decerr")])
    assert (entry.status, entry.re_count, entry.fail_prb) == (ST_ERR_RD, 24 + 12 + 6, 6)


def test_y_error_in_second_beat_of_re_ant64():
    desc = valid_desc()
    addr, _ = txn.y_chunk(desc, 7, 0)
    block, entry = run_with_errors(desc, [ErrorWindow(addr + 2 * 5 * BEAT_BYTES + BEAT_BYTES, BEAT_BYTES)])
    assert (entry.re_count, entry.fail_prb) == (48 + 5, 7)


def test_lowest_cut_wins_dr11():
    desc = valid_desc()
    h_addr, _ = txn.h_chunk(desc, 7)
    y_addr, _ = txn.y_chunk(desc, 6, 1)
    windows = [ErrorWindow(h_addr, BEAT_BYTES), ErrorWindow(y_addr + 9 * 2 * BEAT_BYTES, BEAT_BYTES)]
    for order in (windows, windows[::-1]):
        block, entry = run_with_errors(desc, order)
        assert (entry.status, entry.re_count, entry.fail_prb) == (ST_ERR_RD, 24 + 12 + 9, 6)
        assert block.jobs[0].result.llr == expected_stream(desc, 45)


def test_errors_outside_footprint_are_not_seen():
    desc = valid_desc(h_stride=0x1000)
    h_addr, size = txn.h_chunk(desc, 6)
    y_addr, chunk = txn.y_chunk(desc, 7, 1)
    windows = [ErrorWindow(h_addr + size, BEAT_BYTES),          # an unread H column
               ErrorWindow(y_addr + chunk, BEAT_BYTES),          # the PRB after the job
               ErrorWindow(txn.y_chunk(desc, 4, 0)[0], BEAT_BYTES)]  # the PRB before it
    _, entry = run_with_errors(desc, windows)
    assert entry.status == ST_OK and entry.re_count == desc.re_total()


# Write errors

def test_write_error_runs_to_end():
    desc = valid_desc()
    bad = desc.llr + 4 * BEAT_BYTES
    block, entry = run_with_errors(desc, wr_errors=[ErrorWindow(bad, BEAT_BYTES)])
    assert (entry.status, entry.re_count, entry.fail_prb) == (ST_ERR_WR, desc.re_total(), 0)
    stream = expected_stream(desc, desc.re_total())
    assert block.mem.read(bad, BEAT_BYTES) == bytes([POISON]) * BEAT_BYTES
    assert block.mem.read(desc.llr, 4 * BEAT_BYTES) == stream[:4 * BEAT_BYTES]
    assert block.mem.read(bad + BEAT_BYTES, len(stream) - 5 * BEAT_BYTES) == stream[5 * BEAT_BYTES:]


def test_read_error_wins_over_write_error():
    desc = valid_desc()
    y_addr, _ = txn.y_chunk(desc, 7, 0)
    _, entry = run_with_errors(desc, [ErrorWindow(y_addr, BEAT_BYTES)], [ErrorWindow(desc.llr, BEAT_BYTES)])
    assert (entry.status, entry.re_count, entry.fail_prb) == (ST_ERR_RD, 48, 7)


def test_write_error_past_the_cut_is_not_seen():
    desc = valid_desc()
    h_addr, _ = txn.h_chunk(desc, 6)
    late = desc.llr + round_up(24 * desc.llr_bytes_per_re())
    _, entry = run_with_errors(desc, [ErrorWindow(h_addr, BEAT_BYTES)], [ErrorWindow(late, BEAT_BYTES)])
    assert entry.status == ST_ERR_RD and entry.re_count == 24
    _, entry = run_with_errors(valid_desc(), [], [ErrorWindow(late, BEAT_BYTES)])
    assert entry.status == ST_ERR_WR


# Fetch errors, rings, phase

def test_fetch_error_completes_with_tag_zero():
    descs = [valid_desc(tag=10 + n, llr=0x300000 + n * 0x10000) for n in range(4)]
    block = make_block(descs, rd_errors=[ErrorWindow(DESC_RING + BEAT_BYTES, BEAT_BYTES, "decerr")])
    block.doorbell(4)
    entries = block.take_completions(4)
    assert [(e.index, e.status, e.tag) for e in entries] == [
        (0, ST_OK, 10), (1, ST_OK, 11), (2, ST_ERR_FETCH, 0), (3, ST_ERR_FETCH, 0)]
    assert block.desc_head == 4


def test_ring_wrap_phase_and_flow_control():
    descs = [valid_desc(tag=n, nsym=1, prb_count=1, llr=0x300000 + n * 0x1000) for n in range(4)]
    block = make_block(descs, desc_size=4, cpl_size=3)
    seen = []
    index = 0
    for round_number in range(5):
        # the ring holds three pending descriptors; rewrite them in place
        for n in range(3):
            block.mem.write(DESC_RING + ((index + n) % 4) * 64, valid_desc(
                tag=100 * round_number + n, nsym=1, prb_count=1, llr=0x300000).pack())
        index = (index + 3) % 4
        block.doorbell(index)
        # two free completion slots: the third job waits for CPL_TAIL
        assert len(block.posted) == 2
        assert block.desc_head == (index - 1) % 4
        seen += block.take_completions(2)
        seen += block.take_completions(1)
    slots = [e.slot for e in seen]
    phases = [e.phase for e in seen]
    assert slots == [n % 3 for n in range(15)]
    assert phases == [1 - (n // 3) % 2 for n in range(15)]
    assert [e.index for e in seen] == [n % 4 for n in range(15)]
    assert block.job_count == 15 and block.cpl_head == 0 and block.cpl_tail == 0


def test_no_start_without_free_slot():
    descs = [valid_desc(tag=n, nsym=1, prb_count=1) for n in range(3)]
    block = make_block(descs, cpl_size=2)
    block.doorbell(3)
    assert len(block.posted) == 1 and block.desc_head == 1
    with pytest.raises(txn.ModelError):
        block.take_completions(2)


def test_enable_gates_job_start():
    descs = [valid_desc(tag=n, nsym=1, prb_count=1) for n in range(2)]
    block = make_block(descs)
    block.write_reg(txn.REG_CTRL, 0)
    block.doorbell(2)
    assert block.desc_head == 0 and not block.posted
    block.write_reg(txn.REG_CTRL, txn.CTRL_ENABLE)
    assert block.desc_head == 2 and len(block.posted) == 2


# Completion write error, queue reset, reset

def test_completion_write_error_halts_until_queue_reset():
    descs = [valid_desc(tag=n, nsym=1, prb_count=1) for n in range(3)]
    block = make_block(descs, wr_errors=[ErrorWindow(CPL_RING, BEAT_BYTES)])
    block.doorbell(3)
    assert block.halted and block.fault and not block.posted
    assert block.fault_info == txn.FAULT_CPL_WRITE | (0 << 8) | (txn.RESP_SLVERR << 16)
    assert block.fault_addr == CPL_RING and block.cpl_head == 0 and block.desc_head == 1
    assert block.read_reg(txn.REG_STATUS)[0] & (txn.STATUS_HALTED | txn.STATUS_FAULT) == 0xC
    assert block.irq_status & txn.IRQ_FAULT and not block.irq()
    block.write_reg(txn.REG_IRQ_ENABLE, txn.IRQ_FAULT)
    assert block.irq()
    block.write_reg(txn.REG_IRQ_STATUS, txn.IRQ_FAULT)
    assert not block.irq()
    block.write_reg(txn.REG_CTRL, txn.CTRL_ENABLE | txn.CTRL_QRESET)
    block.doorbell(3)                      # ignored while the queue reset runs
    block.write_reg(txn.REG_RD_LEAD, 77)   # accepted
    block.qreset_finish()
    assert block.desc_tail == 0 and block.desc_head == 0 and block.cpl_head == 0
    assert not block.halted and not block.fault and block.phase == 1 and block.job_count == 0
    assert block.rd_lead == 77 and block.irq_status & txn.IRQ_IDLE and block.enable


def test_reset_forgets_unseen_work():
    desc = valid_desc()
    block = make_block([desc])
    block.doorbell(1)
    length = desc.llr_bytes_total()
    assert all(block.mem.read_known(desc.llr, length))
    block.reset()
    assert not any(block.mem.read_known(desc.llr, length))
    assert block.mem.read_known(desc.llr + length, 1) == b"\x01"
    assert block.desc_size == 256 and block.rd_lead == txn.RD_LEAD_DEFAULT and not block.enable


def test_seen_work_survives_reset():
    desc = valid_desc()
    block = make_block([desc])
    block.doorbell(1)
    block.take_completions(1)
    block.reset()
    assert all(block.mem.read_known(desc.llr, desc.llr_bytes_total()))


def test_register_masks():
    block = Block(Memory(), detect=stub_detect)
    for offset, written, read_back in ((txn.REG_DESC_BASE_LO, 0xFFFFFFFF, 0xFFFFFFC0),
                                       (txn.REG_CPL_BASE_LO, 0xFFFFFFFF, 0xFFFFFFF0),
                                       (txn.REG_DESC_BASE_HI, 0xFFFFFFFF, 0xFF),
                                       (txn.REG_RD_LEAD, 0x12345678, 0x5678),
                                       (txn.REG_IRQ_ENABLE, 0xFF, 0x7),
                                       (txn.REG_DESC_TAIL, 0x1FF, 0xFF)):
        block.write_reg(offset, written)
        assert block.read_reg(offset)[0] == read_back
    for value, kept in ((1, 256), (257, 256), (0, 256), (2, 2), (256, 256), (0x1FF, 256)):
        block.write_reg(txn.REG_DESC_SIZE, value)
        assert block.desc_size == kept
    block.write_reg(txn.REG_ID, 0)
    assert block.read_reg(txn.REG_ID)[0] == txn.GSIC_ID
    assert block.read_reg(0x07C) == (0, 0xFFFFFFFF)


# Case files, read back the way the testbench reads them

def parse_case(folder):
    memory = {}
    with open(os.path.join(folder, "memory.hex")) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            addr, data = line.split()
            assert len(data) == 256 and int(addr, 16) % BEAT_BYTES == 0
            memory[int(addr, 16)] = int(data, 16).to_bytes(BEAT_BYTES, "little")
    fw = [line.split() for line in open(os.path.join(folder, "fw.txt")) if not line.startswith("#")]
    expect = [line.split() for line in open(os.path.join(folder, "expect.txt")) if not line.startswith("#")]
    setup = [line.split() for line in open(os.path.join(folder, "setup.txt")) if not line.startswith("#")]
    return memory, fw, expect, setup


def test_case_files_round_trip(tmp_path):
    """Rebuild the expected LLR bytes of a case from its own files with detect_prb."""
    from gsic_model import cases, numerics
    folder = str(tmp_path / "small_smoke")
    cases.build("small_smoke", folder)
    memory, fw, expect, setup = parse_case(folder)
    keys = {words[0]: words[1:] for words in setup}
    assert keys["poison"] == ["80"] and int(keys["watchdog"][0]) > 0

    mem = Memory()
    for addr, data in memory.items():
        mem.write(addr, data)
    descs = [w for w in fw if w[0] == "write_desc"]
    assert len(descs) == 1 and len(descs[0][2]) == 128
    mem.write(int(descs[0][1], 16), int(descs[0][2], 16).to_bytes(64, "little"))
    desc = Descriptor.unpack(mem.read(int(descs[0][1], 16), 64))
    assert txn.validate(desc) == []

    stream = b""
    for prb in range(desc.prb_first, desc.prb_first + desc.prb_count):
        addr = desc.h + prb * desc.h_stride
        raw = np.frombuffer(mem.read(addr, desc.layers * desc.ant * 4), "<i2").reshape(desc.layers, desc.ant, 2)
        h = raw.transpose(1, 0, 2)
        y = []
        for symbol in range(desc.nsym):
            for sub in range(12):
                addr = desc.y + symbol * desc.y_stride + (12 * prb + sub) * desc.ant * 4
                y.append(np.frombuffer(mem.read(addr, desc.ant * 4), "<i2").reshape(desc.ant, 2))
        llr, _ = numerics.detect_prb(h, np.array(y), desc.sigma2, "SIC", desc.layer_qam())
        stream += llr.tobytes()
    assert len(stream) == desc.llr_bytes_total()

    image = {}
    for words in expect:
        if words[0] == "llr":
            data = int(words[2], 16).to_bytes(BEAT_BYTES, "little")
            mask = int(words[3], 16)
            image[int(words[1], 16)] = (data, mask)
    for offset in range(0, round_up(len(stream)), BEAT_BYTES):
        data, mask = image[desc.llr + offset]
        for byte in range(BEAT_BYTES):
            assert mask >> byte & 1
            wanted = stream[offset + byte] if offset + byte < len(stream) else POISON
            assert data[byte] == wanted

    (cpl,) = [w for w in expect if w[0] == "cpl"]
    entry = Completion.unpack(int(cpl[2], 16).to_bytes(16, "little"))
    assert (entry.status, entry.tag, entry.phase, entry.re_count) == (ST_OK, desc.tag, 1, desc.re_total())


@pytest.mark.parametrize("name, size, statuses, rejected", [
    ("r16x4_limits", (16, 4), "OEOEEOOEO", {(32, 3), (64, 3), (16, 5), (16, 16)}),
    ("r32x8_limits", (32, 8), "OEOEOOEO", {(64, 7), (32, 9), (32, 16)}),
])
def test_reduced_case_names_its_build(tmp_path, name, size, statuses, rejected):
    """A reduced case carries its build line, a full-size case none, and the
    reduced model rejects what the full one would run."""
    from gsic_model import cases
    full = cases.build("caps_64x16", str(tmp_path / "full"))
    reduced = cases.build(name, str(tmp_path / "reduced"))
    _, _, _, setup = parse_case(str(tmp_path / "full"))
    assert not [words for words in setup if words[0] == "build"]
    _, fw, expect, setup = parse_case(str(tmp_path / "reduced"))
    assert [words for words in setup if words[0] == "build"] == [["build", f"{size[0]}x{size[1]}"]]
    assert (full.block.num_ant, full.block.max_layers) == (64, 16)
    assert (reduced.block.num_ant, reduced.block.max_layers) == size
    found = [Completion.unpack(int(words[2], 16).to_bytes(16, "little")).status
             for words in expect if words[0] == "cpl"]
    assert found == [{"O": ST_OK, "E": ST_ERR_DESC}[letter] for letter in statuses]
    shapes = {(job.desc.ant, job.desc.layers) for job in reduced.block.jobs if job.status == ST_ERR_DESC}
    assert shapes == rejected


def test_caps_of_each_build():
    """CAPS is NUM_ANT in bits 7:0 and MAX_LAYERS in bits 15:8."""
    assert [txn.caps_value(*size) for size in ((64, 16), (32, 8), (16, 4))] == [0x1040, 0x0820, 0x0410]


def test_every_case_is_listed_with_a_summary():
    from gsic_model import cases
    assert len(cases.CASES) >= 50
    for name, (function, seed, summary, options) in cases.CASES.items():
        assert re.fullmatch(r"[a-z0-9_]+", name) and summary and isinstance(seed, int)


@pytest.mark.parametrize("name", ["order_change_l4", "order_change_l8"])
def test_order_change_cases_reorder(name, tmp_path):
    """Every PRB of these cases has a downdate that changes the order (DR-2)."""
    from gsic_model import cases, numerics
    built = cases.build(name, str(tmp_path / name))
    desc = built.block.jobs[0].desc
    for prb in range(desc.prb_first, desc.prb_first + desc.prb_count):
        h, y = txn.job_inputs(desc, built.init, prb, 12)
        _, trace = numerics.detect_prb(h, y, desc.sigma2, "SIC", desc.layer_qam(), trace=True)
        order = [int(stage["layer"]) for stage in trace["stages"]]
        channel = h[..., 0].astype(float) + 1j * h[..., 1]
        a_matrix = channel.conj().T @ channel + desc.sigma2 * np.eye(desc.layers)
        first = np.real(np.diag(np.linalg.inv(a_matrix)))
        naive = sorted(range(desc.layers), key=lambda layer: (first[layer], layer))
        assert order != naive, prb


def test_halting_wait_covers_serial_reads():
    """At RD_LEAD 0 every y burst of the halting job is a round trip of its
    own. SIC 64x10 over 2 PRBs of 11 symbols at 262 cycles and 52%: 24-beat
    y chunks of 7 bursts at most, 154 in all, plus 2 H round trips and the
    fetch, each 262 + 5 * 100 // 48 = 272 cycles."""
    from types import SimpleNamespace
    from gsic_model import random_jobs
    memory = SimpleNamespace(rd_latency=262, backpressure=52)
    desc = Descriptor(ant=64, layers=10, nsym=11, prb_count=2)
    assert random_jobs.read_stall_cycles(memory, desc, 0) == 157 * 272
    # a lead of 160 opens a 32-beat window, 8 bursts at once
    assert random_jobs.read_stall_cycles(memory, desc, None) == (20 + 2 + 1) * 272
    assert random_jobs.read_stall_cycles(memory, desc, 272) == 0
    assert random_jobs.read_stall_cycles(memory, desc, 0xFFFF) == 0


def test_halting_wait_covers_job_behind(tmp_path):
    """In rand_a_s60012 the completion write of a rejected descriptor fails.
    The MMSE 64x2 job behind it, 3 PRBs of 4 symbols at RD_LEAD 1, was
    submitted with it, starts while the write waits for its response and runs
    to its end, so the wait before STATUS is read must cover that job."""
    from types import SimpleNamespace
    from gsic_model import cases, random_jobs
    cases.build("rand_a_s60012", str(tmp_path / "case"))
    lines = (tmp_path / "case" / "fw.txt").read_text().splitlines()
    first = lines.index("# completion write failed: queue reset and submit again")
    assert lines[first + 1].split()[0] == "delay"
    memory = SimpleNamespace(rd_latency=132, backpressure=6)
    behind = Descriptor(ant=64, layers=2, nsym=4, prb_count=3)
    margin = 10 * (132 + 264) + 5000
    needed = 4 * cases.Case.job_cycles(behind) + random_jobs.read_stall_cycles(memory, behind, 1)
    assert int(lines[first + 1].split()[1]) >= margin + needed


class CountingRng:
    """A generator that counts its scalar uniform draws, the first draw of
    every attempt of a PairDraw PRB."""

    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.attempts = 0

    def uniform(self, low, high, size=None):
        self.attempts += size is None
        return self.rng.uniform(low, high, size)

    def __getattr__(self, name):
        return getattr(self.rng, name)


def test_pair_draw_follows_its_plan():
    """The first pair of PRB n of a PairDraw job takes the shift and index
    order of PAIR_PLAN entry n, also in a PRB drawn again because a channel
    code or a sample would pass full scale."""
    from gsic_model import cases
    draw = cases.PairDraw(64, 16)
    rng = CountingRng(204)
    for index in range(40):
        draw(rng, index)
        weak, strong, shift = draw.pairs[index][0]
        assert (shift, weak < strong) == cases.PAIR_PLAN[index % len(cases.PAIR_PLAN)], index
    assert rng.attempts > 40
