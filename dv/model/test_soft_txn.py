"""Op SOFT in the transaction model and the case generator."""

import os
import re
import struct
import sys

for _var in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_var, "1")

import numpy as np  # noqa: E402
import pytest  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from gsic_model import cases, numerics, txn  # noqa: E402
from gsic_model.txn import (BEAT_BYTES, OP_MMSE, OP_SIC, OP_SOFT, RELEASE_1_0_1, RELEASE_1_1, RELEASE_1_2,  # noqa: E402
                            Block, Descriptor, ErrorWindow, Memory, ST_ERR_DESC, ST_ERR_RD, ST_OK)
from test_txn import CPL_RING, DESC_RING, POISON, parse_case, round_up  # noqa: E402

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
INTERFACE_DOC = os.path.join(REPO, "doc", "interface.rst")
REVIEW_DOC = os.path.join(REPO, "doc", "design_review.rst")
TOP_TESTS = os.path.join(REPO, "dv", "tests", "top_tests.txt")

QPSK, Q16, Q64, Q256 = txn.QAM_QPSK, txn.QAM_16, txn.QAM_64, txn.QAM_256


def interface_text():
    with open(INTERFACE_DOC) as handle:
        return handle.read()


def soft_desc(**changes):
    desc = Descriptor(op=OP_SOFT, ant=64, layers=4, nsym=12, prb_first=5, prb_count=2,
                      qam=[Q256, Q256, Q64, QPSK] + [0] * 12, sigma2=1 << 25, y=0x100000, y_stride=0x40000,
                      h=0x200000, h_stride=0x400, llr=0x300000, tag=0x5EF7)
    desc.prior = 0x400000
    desc.prior_exp = 0
    for name, value in changes.items():
        setattr(desc, name, value)
    return desc


def fill_slot(mem, desc, seed=1, amplitude=3000):
    """Random H and y of every PRB of desc."""
    rng = np.random.default_rng(seed)
    for prb in range(desc.prb_first, desc.prb_first + desc.prb_count):
        addr, size = txn.h_chunk(desc, prb)
        mem.write(addr, rng.integers(-amplitude, amplitude, size // 2, dtype=np.int16).tobytes())
        for symbol in range(desc.nsym):
            addr, size = txn.y_chunk(desc, prb, symbol)
            mem.write(addr, rng.integers(-2 * amplitude, 2 * amplitude, size // 2, dtype=np.int16).tobytes())


def fill_priors(mem, desc, codes):
    mem.write(desc.prior, np.asarray(codes, dtype=np.int8).tobytes())


def random_priors(desc, seed=2, spread=60):
    rng = np.random.default_rng(seed)
    return rng.integers(-spread, spread + 1, (desc.re_total(), desc.llr_bytes_per_re()))


def run_block(desc, mem, rd_errors=(), release=RELEASE_1_1, detect=None):
    """One job through a Block on `mem` (changed in place). Returns (block, completion)."""
    mem.write(DESC_RING, desc.pack())
    block = Block(mem, rd_errors, release=release, detect=detect)
    for offset, value in ((txn.REG_DESC_BASE_LO, DESC_RING), (txn.REG_DESC_SIZE, 16),
                          (txn.REG_CPL_BASE_LO, CPL_RING), (txn.REG_CPL_SIZE, 16),
                          (txn.REG_CTRL, txn.CTRL_ENABLE)):
        block.write_reg(offset, value)
    block.doorbell(1)
    (entry,) = block.take_completions(1)
    return block, entry


def slot_memory(desc, codes=None, seed=1):
    mem = Memory()
    fill_slot(mem, desc, seed)
    if codes is not None:
        fill_priors(mem, desc, codes)
    mem.fill_range(desc.llr, round_up(desc.llr_bytes_total()) + BEAT_BYTES, POISON)
    return mem


def direct_stream(desc, mem, codes, re_count=None):
    """The LLR stream by calling numerics.detect_prb PRB by PRB, SOFT with the
    priors of the whole PRB."""
    per_prb = desc.nsym * 12
    re_count = desc.re_total() if re_count is None else re_count
    out = b""
    for index in range(desc.prb_count):
        count = min(per_prb, re_count - index * per_prb)
        if count <= 0:
            break
        h, y = txn.job_inputs(desc, mem, desc.prb_first + index, count)
        first = index * per_prb
        if desc.op == OP_SOFT:
            llr, _ = numerics.detect_prb(h, y, desc.sigma2, "SOFT", desc.layer_qam(),
                                         priors=codes[first:first + per_prb], prior_exp=desc.prior_exp)
        else:
            llr, _ = numerics.detect_prb(h, y, desc.sigma2, txn.OP_NAMES[desc.op], desc.layer_qam())
        out += llr.tobytes()
    return out


# Descriptor fields

def header_table():
    """The names release 1.1 adds to gsic_regs.h, from the interface specification."""
    section = interface_text().split("Register header\n~~~~~~~~~~~~~~~")[1].split("Example\n~~~~~~~")[0]
    return dict(re.findall(r"\* - (GSIC_\w+)\n\s+- (\S+)", section))


def test_descriptor_fields_follow_the_specification():
    text = interface_text().split("Op SOFT\n---")[1]
    rows = re.findall(r"\* - (\d+):(\d+)\n\s+- (\w+)\n", text.split("So release 1.1 adds")[0])
    assert rows == [("3", "0", "op"), ("479", "416", "prior"), ("482", "480", "prior_exp"),
                    ("511", "483", "reserved")]
    header = header_table()
    assert int(header["GSIC_DESC_OFF_PRIOR"].rstrip("u")) * 8 == 416
    assert int(header["GSIC_DESC_OFF_PRIOR_CFG"].rstrip("u")) * 8 == 480
    assert int(header["GSIC_OP_SOFT"].rstrip("u")) == OP_SOFT
    assert int(header["GSIC_VERSION_VALUE"].rstrip("u"), 16) == txn.VERSIONS[RELEASE_1_2]
    assert header["GSIC_CAPS_SOFT"] == "(1u" and txn.CAPS_SOFT == 1 << 16
    assert int(header["GSIC_DESC_PRIOR_EXP_MASK"].rstrip("u"), 16) == 7

    desc = soft_desc(prior=0x12_3456_7880, tag=0xCAFE)
    desc.rsv4 = 0x1234567
    for prior_exp in range(txn.PRIOR_EXP_MIN, txn.PRIOR_EXP_MAX + 1):
        desc.prior_exp = prior_exp
        raw = desc.pack()
        assert struct.unpack_from("<Q", raw, 52)[0] == 0x12_3456_7880
        assert raw[60] & 7 == prior_exp & 7
        assert struct.unpack_from("<I", raw, 60)[0] >> 3 == 0x1234567
        again = Descriptor.unpack(raw)
        assert (again.prior, again.prior_exp, again.rsv4, again) == (desc.prior, prior_exp, desc.rsv4, desc)
    for name, value in (("prior_exp", 4), ("prior_exp", -5), ("prior", 1 << 64), ("rsv4", 1 << 29)):
        with pytest.raises(ValueError):
            setattr(desc, name, value)


SOFT_RULES = [
    ("op", dict(op=3)), ("op", dict(op=15)),
    ("prior_zero", dict(prior=0)),
    ("prior_align", dict(prior=0x400040)), ("prior_align", dict(prior=0x400001)),
    ("prior_range", dict(prior=0x400000 | (1 << 40))), ("prior_range", dict(prior=1 << 63)),
    ("prior_unused", dict(op=OP_SIC)), ("prior_unused", dict(op=OP_MMSE)),
    ("prior_unused", dict(op=OP_MMSE, prior=0, prior_exp=-4)), ("prior_unused", dict(op=OP_SIC, prior=0, prior_exp=1)),
    ("reserved", dict(rsv4=1)), ("reserved", dict(rsv4=1 << 28)), ("reserved", dict(rsv0=8)),
    ("reserved", dict(rsv1=1)), ("reserved", dict(rsv2=0x40)),
    ("sigma2", dict(sigma2=0)), ("nsym", dict(nsym=15)), ("ant", dict(ant=48)),
    ("layers", dict(layers=0, qam=[0] * 16)), ("qam_unused", dict(qam=[3, 3, 2, 0, 1] + [0] * 11)),
    ("prb_range", dict(prb_first=272, prb_count=2)), ("y_align", dict(y=0x100040)),
    ("h_range", dict(h=0x200000 | (1 << 41))), ("llr_align", dict(llr=0x300004)), ("y_stride", dict(y_stride=64)),
]


def test_valid_soft_descriptors_pass():
    assert txn.validate(soft_desc(), release=RELEASE_1_1) == []
    for changes in (dict(prior=(1 << 40) - 128), dict(prior=128), dict(prior_exp=-4), dict(prior_exp=3),
                    dict(llr=0x400000), dict(layers=16, qam=[3] * 16), dict(ant=16, nsym=1)):
        assert txn.validate(soft_desc(**changes), release=RELEASE_1_1) == [], changes


@pytest.mark.parametrize("rule,changes", SOFT_RULES)
def test_each_soft_rule_alone(rule, changes):
    assert txn.validate(soft_desc(**changes), release=RELEASE_1_1) == [rule]


def test_ops_3_to_15_break_only_the_op_rule():
    """An op of 3 to 15 is ERR_DESC whatever bits 482:416 (prior and prior_exp) hold."""
    for op in range(3, 16):
        for prior, prior_exp in ((0, 0), (0x400000, 0), (0x400040, -4), (1 << 41, 3), (128, -1)):
            desc = soft_desc(op=op, prior=prior, prior_exp=prior_exp)
            assert txn.validate(desc, release=RELEASE_1_1) == ["op"], (op, prior, prior_exp)


def test_reduced_build_refuses_soft_over_its_limits():
    desc = soft_desc(ant=32)
    assert txn.validate(desc, num_ant=16, max_layers=4, release=RELEASE_1_1) == ["ant_build"]
    assert txn.validate(desc, num_ant=32, max_layers=4, release=RELEASE_1_1) == []


@pytest.mark.parametrize("build", [(16, 4), (32, 8)])
def test_soft_over_limit_variants_break_only_the_build_rule(build):
    """The random SOFT sessions of a reduced build draw these variants of a
    valid SOFT descriptor, each of which that build alone refuses."""
    base = soft_desc(ant=build[0], layers=3, qam=[Q16] * 3 + [0] * 13)
    variants = cases.over_limit_descriptors(base, *build)
    assert variants
    for rule, desc in variants:
        assert desc.op == OP_SOFT and txn.validate(desc, release=RELEASE_1_1) == [], rule
        broken = txn.validate(desc, num_ant=build[0], max_layers=build[1], release=RELEASE_1_1)
        assert broken == ["ant_build" if rule.startswith("ant") else "layers_build"], rule


def test_releases_agree_except_on_a_valid_soft_descriptor():
    """Random descriptors, biased towards one broken field: release 1.0.1 and 1.1
    accept the same ones, apart from valid SOFT descriptors, which only 1.1 takes,
    and release 1.2 takes exactly those of 1.1."""
    rng = np.random.default_rng(700)
    soft_valid = 0
    for _ in range(4000):
        desc = soft_desc(op=int(rng.choice([0, 1, 2, 2, 2, 3, 15])))
        pick = rng.integers(0, 6)
        if pick == 0:
            desc.prior = int(rng.choice([0, 0x400000, 0x400040, 1 << 41]))
        elif pick == 1:
            desc.prior, desc.prior_exp = 0, int(rng.integers(-4, 4))
        elif pick == 2:
            desc.rsv4 = int(rng.choice([0, 1, 1 << 28]))
        elif pick == 3:
            desc.prior, desc.prior_exp = 0, 0
        elif pick == 4:
            desc.sigma2 = int(rng.choice([0, 1]))
        old = txn.validate(desc)
        new = txn.validate(desc, release=RELEASE_1_1)
        assert txn.validate(desc, release=RELEASE_1_2) == new
        if desc.op == OP_SOFT and not new:
            assert old == ["op", "reserved"]
            soft_valid += 1
        else:
            assert bool(old) == bool(new), (desc, old, new)
    assert soft_valid > 100


# CAPS and VERSION

def test_caps_and_version_of_each_release():
    text = " ".join(interface_text().split())
    assert ("CAPS reads 0x00011040 in the rated build. VERSION reads 0x00010200 (MAJOR 1, MINOR 2, PATCH 0) in "
            "release 1.2 and 0x00010100 in release 1.1.") in text
    assert "CAPS reads 0x00001040 in the rated build) and VERSION reads 0x00010001" in text
    for release, caps, version in ((RELEASE_1_0_1, 0x00001040, 0x00010001), (RELEASE_1_1, 0x00011040, 0x00010100),
                                   (RELEASE_1_2, 0x00011040, 0x00010200)):
        block = Block(Memory(), release=release)
        assert block.read_reg(txn.REG_CAPS) == (caps, 0xFFFFFFFF)
        assert block.read_reg(txn.REG_VERSION) == (version, 0xFFFFFFFF)
        for offset in (txn.REG_CAPS, txn.REG_VERSION):
            block.write_reg(offset, 0)
        block.reset()
        assert block.read_reg(txn.REG_CAPS)[0] == caps and block.read_reg(txn.REG_VERSION)[0] == version
    assert Block(Memory()).read_reg(txn.REG_VERSION)[0] == txn.VERSIONS[txn.RELEASE_1_0_1] == 0x00010001
    assert txn.GSIC_VERSION == 0x00010200
    for build in ((16, 4), (32, 8), (64, 4)):
        caps = Block(Memory(), num_ant=build[0], max_layers=build[1], release=RELEASE_1_1).read_reg(txn.REG_CAPS)[0]
        assert caps == build[0] | build[1] << 8 | 1 << 16
    with pytest.raises(ValueError):
        Block(Memory(), release="1.3")


# The prior stream

@pytest.mark.parametrize("prior", [0x400000, 0x400F80, 0x400E00, 0x7FFF_FFF80, (1 << 40) - 256])
def test_prior_bursts_follow_the_reads_of_a_soft_job(prior):
    desc = soft_desc(prior=prior, layers=3, qam=[Q64, Q16, QPSK] + [0] * 13, nsym=5, prb_count=3)
    total = desc.prior_bytes_total()
    assert total == 12 * 5 * 3 * 12 == desc.llr_bytes_total()
    beats = txn.prior_beats(desc)
    assert len(beats) == -(-total // BEAT_BYTES) and beats[0] == prior
    bursts = txn.prior_bursts(desc)
    mask = (1 << txn.ADDR_W) - 1
    address = prior
    for start, count in bursts:
        assert start == address and 1 <= count <= 4
        page_left = (4096 - start % 4096) // BEAT_BYTES
        left = len(beats) - sum(c for s, c in bursts[:bursts.index((start, count))])
        assert count == min(4, left, page_left)
        address = (address + count * BEAT_BYTES) & mask
    assert sum(count for _, count in bursts) == len(beats)
    if prior % 4096 == 0xF80:
        assert bursts[0][1] == 1


def test_first_re_of_a_prior_beat():
    desc = soft_desc()
    assert desc.llr_bytes_per_re() == 24
    # the interface specification's example: beat 7 holds bytes 896 to 1023
    assert txn.prior_beat_first_re(desc, 7) == 37
    for index in range(40):
        first = txn.prior_beat_first_re(desc, index)
        assert first * 24 <= 128 * index < (first + 1) * 24


def test_prior_bytes_reach_their_re_layer_and_bit():
    """Byte b of layer j of RE r is at prior + r B + (Qm below j) + b."""
    desc = soft_desc(nsym=2, prb_count=2, qam=[Q16, QPSK, Q256] + [0] * 13, layers=3)
    width = desc.llr_bytes_per_re()
    codes = np.arange(desc.re_total() * width).reshape(-1, width) % 251 - 125
    mem = slot_memory(desc, codes)
    seen = []

    def recording(h, y, sigma2, op, qam, priors=None, prior_exp=None):
        seen.append((op, prior_exp, np.array(priors)))
        return np.zeros((y.shape[0], width), dtype=np.int8)

    desc.prior_exp = -3
    _, entry = run_block(desc, mem, detect=recording)
    assert entry.status == ST_OK and len(seen) == 2
    got = np.concatenate([priors for _, _, priors in seen])
    assert all(op == OP_SOFT and exp == -3 for op, exp, _ in seen)
    layout = np.cumsum([0, 4, 2, 8])
    for r in (0, 5, 47):
        for j in range(3):
            for b in range(txn.QAM_BITS[desc.layer_qam()[j]]):
                offset = r * width + layout[j] + b
                assert got[r, layout[j] + b] == np.frombuffer(mem.read(desc.prior + offset, 1), np.int8)[0]


def test_soft_job_runs_numerics_per_prb():
    desc = soft_desc(nsym=5, prior_exp=-1)
    codes = random_priors(desc)
    mem = slot_memory(desc, codes)
    block, entry = run_block(desc, mem)
    assert (entry.status, entry.re_count, entry.tag) == (ST_OK, desc.re_total(), desc.tag)
    stream = direct_stream(desc, mem, codes)
    assert block.mem.read(desc.llr, len(stream)) == stream
    assert block.mem.read(desc.llr + len(stream), 16) == bytes([POISON]) * 16
    # the priors change the bytes
    mmse = direct_stream(soft_desc(op=OP_MMSE, nsym=5, prior=0), mem, None)
    assert mmse != stream


def test_release_101_refuses_a_valid_soft_descriptor():
    desc = soft_desc()
    codes = random_priors(desc)
    mem = slot_memory(desc, codes)
    before = mem.read(desc.llr, 256)
    block, entry = run_block(desc, mem, release=RELEASE_1_0_1)
    assert (entry.status, entry.re_count, entry.tag) == (ST_ERR_DESC, 0, desc.tag)
    assert block.mem.read(desc.llr, 256) == before


@pytest.mark.parametrize("rule,changes", SOFT_RULES[:12])
def test_rejected_soft_descriptor_completes_without_writing(rule, changes):
    desc = soft_desc(**changes)
    mem = slot_memory(soft_desc(), random_priors(soft_desc()))
    before = mem.read(0x300000, 4096)
    block, entry = run_block(desc, mem)
    assert (entry.status, entry.re_count, entry.fail_prb, entry.tag) == (ST_ERR_DESC, 0, 0, desc.tag)
    assert block.mem.read(0x300000, 4096) == before


# Prior read errors

def cut_job(**changes):
    """The interface specification's example job: B = 24, nsym 12, here 2 PRBs."""
    return soft_desc(**changes)


def sample_bytes(desc):
    """Byte ranges [start, stop) of the stream that each PRB's sample runs
    hold, from the runs written out for nsym 1 to 14: (job PRB, start, stop)."""
    width, per_prb = desc.llr_bytes_per_re(), desc.nsym * 12
    count = min(desc.nsym, 4)
    out = []
    for prb in range(desc.prb_count):
        for i in range(count):
            first = prb * per_prb + 12 * (i * desc.nsym // count) + i * (12 // count)
            out.append((prb, first * width, (first + 12 // count) * width))
    return out


def expected_prior_cut(desc, index):
    """The cut of an error on prior beat `index`, which the main stream and
    every sample run with a byte in it read: the lower of the beat's first
    RE and the first RE of the lowest PRB whose runs it holds."""
    cut = 128 * index // desc.llr_bytes_per_re()
    for prb, start, stop in sample_bytes(desc):
        if start < 128 * index + 128 and 128 * index < stop:
            return min(cut, prb * desc.nsym * 12)
    return cut


@pytest.mark.parametrize("resp", ["slverr", "decerr"])
def test_prior_error_cuts_at_the_first_re_of_the_bad_beat(resp):
    """Where the beat holds no byte of a sample run, the main stream alone
    cuts at the beat's first RE. Where it does, the estimate cuts at the
    first RE of its PRB."""
    desc = cut_job(nsym=3, prb_count=3)
    codes = random_priors(desc)
    mem = slot_memory(desc, codes)
    full = direct_stream(desc, mem, codes)
    beats = txn.prior_beats(desc)
    per_prb = desc.nsym * 12
    kinds = set()
    for index in range(0, len(beats), 2):
        block, entry = run_block(desc, mem.copy(), [ErrorWindow(beats[index], BEAT_BYTES, resp)])
        cut = expected_prior_cut(desc, index)
        kinds.add(cut == 128 * index // 24)
        assert (entry.status, entry.re_count, entry.fail_prb) == (ST_ERR_RD, cut, desc.prb_first + cut // per_prb)
        written = block.mem.read(desc.llr, cut * 24)
        assert written == direct_stream(desc, mem, codes, cut)
        assert block.mem.read(desc.llr + cut * 24, 8) == bytes([POISON]) * 8
        # REs of groups that close before the cut are those of the full job
        group_start = cut - (cut % per_prb) % 16
        assert written[:group_start * 24] == full[:group_start * 24]
    assert kinds == {True, False}


def stepped_prior_prbs(desc, count):
    """(PRB within the job, RE within the PRB) of the first RE of prior beats 0
    to count - 1, stepped per beat with Qp and Rp and one conditional
    subtraction as the design description's landing side does, no divide."""
    width, per_prb = desc.llr_bytes_per_re(), desc.nsym * 12
    q0, r0 = divmod(BEAT_BYTES, width)
    qp, rp = divmod(q0, per_prb)
    prb, re_in_prb, left = 0, 0, 0
    out = []
    for _ in range(count):
        out.append((prb, re_in_prb))
        left += r0
        extra = left >= width
        left -= width * extra
        prb += qp
        re_in_prb += rp + extra
        if re_in_prb >= per_prb:
            re_in_prb -= per_prb
            prb += 1
        assert re_in_prb < per_prb
    return out


def test_prior_cut_in_a_beat_that_spans_prbs():
    """One QPSK layer at nsym 1 (B = 2): a beat holds 64 REs, more than five
    PRBs. At nsym 1 a PRB's one sample run is the whole PRB, so the estimate
    of the PRB that holds the beat's first RE reads the beat too and the cut
    falls on that PRB's first RE: beat 1 (first RE 64) gives re_count 60
    and fail_prb prb_first + 5, beat 3 (first RE 192) re_count 192 and
    prb_first + 16."""
    desc = soft_desc(layers=1, qam=[QPSK] + [0] * 15, nsym=1, prb_count=20, prb_first=30)
    assert desc.llr_bytes_per_re() == 2
    codes = random_priors(desc)
    mem = slot_memory(desc, codes)
    beats = txn.prior_beats(desc)
    expected = {1: (60, desc.prb_first + 5), 3: (192, desc.prb_first + 16)}
    stepped = stepped_prior_prbs(desc, len(beats))
    assert stepped[:4] == [(0, 0), (5, 4), (10, 8), (16, 0)]
    for index in range(1, len(beats)):
        block, entry = run_block(desc, mem.copy(), [ErrorWindow(beats[index], BEAT_BYTES)])
        first = txn.prior_beat_first_re(desc, index)
        cut = 12 * (first // 12)
        assert cut == expected_prior_cut(desc, index)
        assert (entry.status, entry.re_count) == (ST_ERR_RD, cut)
        assert entry.fail_prb == desc.prb_first + cut // 12 == desc.prb_first + stepped[index][0]
        if index in expected:
            assert (entry.re_count, entry.fail_prb) == expected[index]
        assert block.mem.read(desc.llr, cut * 2) == direct_stream(desc, mem, codes, cut)


def test_prior_prb_stepping_needs_one_subtraction():
    """The stepping above against floor(F(i) / (12 nsym)) for every B and nsym."""
    for width in range(2, 129, 2):
        layers = -(-width // 8)
        qam = [Q256] * (width // 8) + ([{2: QPSK, 4: Q16, 6: Q64}[width % 8]] if width % 8 else [])
        for nsym in range(1, 15):
            desc = soft_desc(layers=layers, qam=qam + [0] * (16 - layers), nsym=nsym, prb_count=4)
            assert desc.llr_bytes_per_re() == width
            count = len(txn.prior_beats(desc))
            per_prb = nsym * 12
            wanted = [divmod(txn.prior_beat_first_re(desc, i), per_prb) for i in range(count)]
            assert stepped_prior_prbs(desc, count) == wanted, (width, nsym)


def test_prior_error_mid_group_with_zero_priors_gives_the_mmse_bytes():
    """DR-16: the group closed by the cut counts its missing slots as v = 1."""
    desc = cut_job(nsym=5, prb_count=2)
    zero = np.zeros((desc.re_total(), 24), dtype=np.int64)
    mem = slot_memory(desc, zero)
    mmse = direct_stream(soft_desc(op=OP_MMSE, prior=0, nsym=5, prb_count=2), mem, None)
    beat = 13   # RE 69, slot 9 of the second PRB's first group
    block, entry = run_block(desc, mem, [ErrorWindow(txn.prior_beats(desc)[beat], BEAT_BYTES)])
    cut = 128 * beat // 24
    assert (cut, (cut - 60) % 16) == (69, 9)
    assert (entry.status, entry.re_count, entry.fail_prb) == (ST_ERR_RD, cut, desc.prb_first + 1)
    assert block.mem.read(desc.llr, cut * 24) == mmse[:cut * 24]


def test_lowest_cut_wins_over_h_y_and_prior_errors():
    desc = cut_job()
    codes = random_priors(desc)
    mem = slot_memory(desc, codes)
    prior = txn.prior_beats(desc)
    h_second, _ = txn.h_chunk(desc, desc.prb_first + 1)
    y_first, _ = txn.y_chunk(desc, desc.prb_first, 3)
    y_second, _ = txn.y_chunk(desc, desc.prb_first + 1, 0)
    cases_ = [
        ([ErrorWindow(prior[6], BEAT_BYTES), ErrorWindow(h_second, BEAT_BYTES)], 32),
        ([ErrorWindow(h_second + BEAT_BYTES, BEAT_BYTES), ErrorWindow(prior[40], BEAT_BYTES)], 144),
        # beat 7 holds the second run of PRB 0 (REs 39 to 41) and beat 34 that of PRB 1
        ([ErrorWindow(prior[7], BEAT_BYTES), ErrorWindow(h_second, BEAT_BYTES)], 0),
        ([ErrorWindow(prior[34], BEAT_BYTES), ErrorWindow(y_second + 6 * 256, BEAT_BYTES)], 144),
        ([ErrorWindow(prior[34], BEAT_BYTES), ErrorWindow(prior[20], BEAT_BYTES)], 106),
        ([ErrorWindow(prior[20], BEAT_BYTES), ErrorWindow(y_first + 5 * 256, BEAT_BYTES)], 36 + 5),
        ([ErrorWindow(y_first + 11 * 256 + BEAT_BYTES, BEAT_BYTES), ErrorWindow(prior[12], BEAT_BYTES)], 47),
    ]
    for windows, cut in cases_:
        for order in (windows, windows[::-1]):
            block, entry = run_block(desc, mem.copy(), order)
            assert (entry.status, entry.re_count) == (ST_ERR_RD, cut)
            assert block.jobs[0].result.llr == direct_stream(desc, mem, codes, cut)


# The estimate read

ESTIMATE_JOBS = [dict(), dict(nsym=1), dict(nsym=2, prior=0x400F80), dict(nsym=3, layers=1, qam=[QPSK] + [0] * 15),
                 dict(nsym=14, prior=0x400E00, prb_count=3), dict(nsym=5, layers=16, qam=[Q256] * 16),
                 dict(nsym=7, layers=3, qam=[Q64, Q16, QPSK] + [0] * 13, prior=0x7FFF_FFF80, prb_count=4)]


@pytest.mark.parametrize("changes", ESTIMATE_JOBS)
def test_estimate_reads_the_whole_beats_of_each_run(changes):
    """Run i of PRB p reads beats floor(R_i B / 128) to
    floor(((R_i + RUN) B - 1) / 128) of the stream, cut into bursts of
    min(4, beats left in the run, beats left before the next 4 KB boundary),
    and every beat lies inside the prior stream."""
    desc = soft_desc(**changes)
    width, per_prb = desc.llr_bytes_per_re(), desc.nsym * 12
    stream = txn.prior_beats(desc)
    mask = (1 << txn.ADDR_W) - 1
    for prb in range(desc.prb_count):
        runs = [(start // width, (stop - start) // width) for index, start, stop in sample_bytes(desc)
                if index == prb]
        assert txn.estimate_runs(desc, prb) == runs
        assert sum(count for _, count in runs) == 12 and all(first // per_prb == prb for first, _ in runs)
        wanted = []
        for first, count in runs:
            low, high = first * width // 128, ((first + count) * width - 1) // 128
            beats = stream[low:high + 1]
            assert len(beats) == high - low + 1
            address, left = beats[0], len(beats)
            while left:
                take = min(4, left, (4096 - address % 4096) // 128)
                wanted.append((address, take))
                address, left = (address + take * 128) & mask, left - take
        assert txn.estimate_bursts(desc, prb) == wanted
    reads = txn.estimate_reads(desc)
    assert set(reads) <= set(stream)
    assert sum(reads.values()) == sum(count for _, count in
                                      [burst for prb in range(desc.prb_count) for burst in txn.estimate_bursts(desc, prb)])


def test_estimate_runs_are_the_models_sample_runs():
    for nsym in range(1, 15):
        desc = soft_desc(nsym=nsym, prb_count=3)
        for prb in range(3):
            runs = [(first - prb * nsym * 12, count) for first, count in txn.estimate_runs(desc, prb)]
            assert runs == numerics.sample_runs(nsym)


def test_two_runs_in_one_beat_read_it_twice():
    """One QPSK layer at nsym 12 (B = 2): the four runs of a PRB are 6 bytes
    each within 288 bytes, so runs share beats and a beat can hold runs of
    two PRBs."""
    desc = soft_desc(layers=1, qam=[QPSK] + [0] * 15, nsym=12, prb_count=3)
    stream = txn.prior_beats(desc)
    reads = txn.estimate_reads(desc)
    # runs at REs 0, 39, 78 and 117 of each PRB: bytes 0, 78, 156 and 234 from 288 p
    assert [reads.get(beat, 0) for beat in stream] == [2, 2, 2, 1, 2, 2, 1]
    assert [txn.estimate_bursts(desc, 0)[i][0] for i in range(4)] == [stream[0], stream[0], stream[1], stream[1]]
    # beat 4 holds the last run of PRB 1 (bytes 522 to 527) and the first of PRB 2 (576 to 581)
    assert [burst[0] for burst in txn.estimate_bursts(desc, 1)][-1] == txn.estimate_bursts(desc, 2)[0][0] == stream[4]


@pytest.mark.parametrize("resp", ["slverr", "decerr"])
def test_estimate_error_cuts_at_the_first_re_of_its_prb(resp):
    """An error on a beat that only an estimate run reads cannot exist (every
    estimate beat is a prior beat), so we check every beat of a job whose
    sample runs cover a few beats: the cut is the lower of the main stream's
    and the estimate's, LLRs are written for exactly the REs before it and
    fail_prb is its PRB."""
    desc = cut_job(nsym=12, prb_count=3, layers=16, qam=[Q256] * 16)
    codes = random_priors(desc)
    mem = slot_memory(desc, codes)
    beats = txn.prior_beats(desc)
    per_prb = 144
    estimated = txn.estimate_reads(desc)
    seen = set()
    for index in range(0, len(beats), 7):
        block, entry = run_block(desc, mem.copy(), [ErrorWindow(beats[index], BEAT_BYTES, resp)])
        cut = expected_prior_cut(desc, index)
        assert (entry.status, entry.re_count, entry.fail_prb) == (ST_ERR_RD, cut, desc.prb_first + cut // per_prb)
        assert block.jobs[0].result.llr == direct_stream(desc, mem, codes, cut)
        seen.add((beats[index] in estimated, cut % per_prb == 0))
    assert (True, True) in seen and (False, False) in seen


def test_estimate_error_of_a_prb_past_the_cut_is_not_seen():
    """An H error on the second PRB cuts at RE 144, and an error on a beat of
    the third PRB's sample runs changes nothing. One on a beat of the second
    PRB's runs cuts there too."""
    desc = cut_job(nsym=12, prb_count=3)
    codes = random_priors(desc)
    mem = slot_memory(desc, codes)
    prior = txn.prior_beats(desc)
    h_second, _ = txn.h_chunk(desc, desc.prb_first + 1)
    third = sorted(set(txn.estimate_reads(desc, 2, 3)) - set(txn.estimate_reads(desc, 0, 2)))
    second = sorted(set(txn.estimate_reads(desc, 1, 2)) - set(txn.estimate_reads(desc, 0, 1)))
    for extra in (third[0], second[-1]):
        for windows in ([ErrorWindow(h_second, BEAT_BYTES), ErrorWindow(extra, BEAT_BYTES)],
                        [ErrorWindow(extra, BEAT_BYTES), ErrorWindow(h_second, BEAT_BYTES)]):
            _, entry = run_block(desc, mem.copy(), windows)
            assert (entry.status, entry.re_count, entry.fail_prb) == (ST_ERR_RD, 144, desc.prb_first + 1)
    assert prior.index(third[0]) * 128 >= 288 * 24


@pytest.mark.parametrize("nsym", [1, 2, 3, 4, 12, 14])
def test_cut_of_a_beat_both_reads_take_is_the_lower_one(nsym):
    """Every prior beat of jobs at several B and nsym: the model's cut is the
    lower of floor(128 i / B) and the first RE of the lowest PRB with a
    sample run in the beat, whatever else the window covers."""
    for qam in ([QPSK], [Q16, QPSK], [Q256] * 3, [Q64] * 16):
        desc = soft_desc(nsym=nsym, prb_count=4, layers=len(qam), qam=qam + [0] * (16 - len(qam)), prior=0x8000000)
        for index, beat in enumerate(txn.prior_beats(desc)):
            cut = txn.read_cut(desc, [ErrorWindow(beat, BEAT_BYTES)])
            wanted = expected_prior_cut(desc, index)
            assert cut == (wanted, desc.prb_first + wanted // (12 * nsym)), (qam, nsym, index)


def test_errors_past_the_prior_stream_are_not_seen():
    desc = cut_job(nsym=1, prb_count=1)
    mem = slot_memory(desc, random_priors(desc))
    last = txn.prior_beats(desc)[-1]
    windows = [ErrorWindow(last + BEAT_BYTES, BEAT_BYTES), ErrorWindow(desc.prior - BEAT_BYTES, BEAT_BYTES)]
    _, entry = run_block(desc, mem, windows)
    assert entry.status == ST_OK
    # an MMSE job never reads priors
    mmse = cut_job(op=OP_MMSE, prior=0, nsym=1, prb_count=1)
    _, entry = run_block(mmse, mem, [ErrorWindow(desc.prior, BEAT_BYTES)])
    assert entry.status == ST_OK


# In place

@pytest.mark.parametrize("errors", [False, True])
def test_in_place_gives_the_llrs_of_a_separate_prior_buffer(errors):
    separate = cut_job(nsym=4, llr=0x600F80 - 0x80 * 7, prior=0x500F80)
    in_place = cut_job(nsym=4, llr=0x500F80, prior=0x500F80)
    codes = random_priors(separate)
    mem = slot_memory(separate, codes)
    fill_priors(mem, in_place, codes)
    tail = mem.read(in_place.prior + separate.prior_bytes_total(), 2 * BEAT_BYTES)
    windows = [ErrorWindow(txn.prior_beats(separate)[9], BEAT_BYTES)] if errors else []
    windows_in_place = [ErrorWindow(txn.prior_beats(in_place)[9], BEAT_BYTES)] if errors else []
    first, entry_separate = run_block(separate, mem.copy(), windows)
    second, entry_in_place = run_block(in_place, mem.copy(), windows_in_place)
    assert entry_separate.to_int() & ~0xFFFFFFFF == entry_in_place.to_int() & ~0xFFFFFFFF
    count = entry_in_place.re_count * 24
    assert count == (48 * 24 if errors else separate.llr_bytes_total())
    stream = first.mem.read(separate.llr, count)
    assert second.mem.read(in_place.llr, count) == stream
    # past the LLRs the priors stay
    rest = separate.prior_bytes_total() - count
    assert second.mem.read(in_place.prior + count, rest) == np.asarray(codes, np.int8).tobytes()[count:]
    assert second.mem.read(in_place.prior + separate.prior_bytes_total(), 2 * BEAT_BYTES) == tail


# Cases of the case generator

def case_streams(folder):
    """The LLR bytes of every job of a built case, from expect.txt, by tag."""
    memory, fw, expect, setup = parse_case(folder)
    image = {}
    for words in expect:
        if words[0] == "llr":
            image[int(words[1], 16)] = int(words[2], 16).to_bytes(BEAT_BYTES, "little")
    return image, expect, setup


def stream_at(image, base, size):
    out = b""
    address = base
    while len(out) < size:
        beat = address & ~(BEAT_BYTES - 1)
        out += image[beat][address - beat:]
        address = beat + BEAT_BYTES
    return out[:size]


def completions(expect):
    return [txn.Completion.unpack(int(words[2], 16).to_bytes(16, "little")) for words in expect if words[0] == "cpl"]


@pytest.mark.parametrize("nsym", [1, 5, 14])
def test_zero_prior_cases_write_the_mmse_bytes(nsym, tmp_path):
    name = f"soft_zero_nsym{nsym}"
    built = cases.build(name, str(tmp_path / name))
    image, expect, setup = case_streams(str(tmp_path / name))
    assert ["release", "1.2"] in setup
    first, second = [job.desc for job in built.block.jobs]
    assert (first.op, second.op, second.prior_exp) == (OP_MMSE, OP_SOFT, 0)
    assert second.nsym == nsym and [c.status for c in completions(expect)] == [ST_OK, ST_OK]
    size = first.llr_bytes_total()
    mmse = stream_at(image, first.llr, size)
    assert stream_at(image, second.llr, size) == mmse
    assert len(set(mmse)) > 10


def test_midgroup_case_cuts_both_soft_jobs_at_re_83(tmp_path):
    built = cases.build("soft_err_prior_midgroup", str(tmp_path / "case"))
    image, expect, _ = case_streams(str(tmp_path / "case"))
    entries = completions(expect)
    assert [(c.status, c.re_count) for c in entries] == [(ST_OK, 240), (ST_ERR_RD, 83), (ST_ERR_RD, 83), (ST_OK, 144)]
    mmse, zero, confident, _ = [job.desc for job in built.block.jobs]
    assert (83 - 60) % 16 == 7
    assert stream_at(image, zero.llr, 83 * 20) == stream_at(image, mmse.llr, 83 * 20)
    assert stream_at(image, confident.llr, 83 * 20) != stream_at(image, mmse.llr, 83 * 20)
    assert stream_at(image, zero.llr + 83 * 20, 40) == bytes([POISON]) * 40


def test_in_place_case_replaces_its_priors(tmp_path):
    built = cases.build("soft_in_place", str(tmp_path / "case"))
    image, expect, _ = case_streams(str(tmp_path / "case"))
    sic, soft = [job.desc for job in built.block.jobs]
    assert soft.llr == soft.prior and soft.llr % 4096 == 4096 - BEAT_BYTES
    assert [c.tag for c in completions(expect)] == [7, soft.tag]
    # the same job with its priors in a buffer of their own
    mem = built.init.copy()
    moved = cases.descriptor_variant(soft, llr=0x7000_0000)
    result = txn.run_job(moved, mem)
    assert result.status == ST_OK
    assert stream_at(image, soft.llr, soft.llr_bytes_total()) == result.llr
    assert mem.read(soft.prior, 64) == built.init.read(soft.prior, 64)


def test_zero_priors_in_place_are_loaded_not_poisoned(tmp_path):
    """An all-zero prior beat under an LLR buffer still goes into memory.hex,
    because the testbench fills a missing rw beat with the poison byte."""
    case = cases.Case("zero_in_place", 9, release=RELEASE_1_1)
    case.declare_rings()
    desc = case.add_job(cases.Job(op=OP_SOFT, layers=2, prb_count=1, nsym=2, prior_info=0.0, in_place=True))
    case.start()
    case.setup()
    case.run([desc])
    case.write_files(str(tmp_path / "case"))
    memory, _, expect, setup = parse_case(str(tmp_path / "case"))
    beats = txn.beats_of(desc.llr, desc.llr_bytes_total())
    assert all(memory[beat] == bytes(BEAT_BYTES) for beat in beats)
    assert ["region", f"{desc.llr:x}", f"{round_up(desc.llr_bytes_total()):x}", "rw"] in setup
    assert completions(expect)[0].status == ST_OK


def test_case_priors_follow_information_and_prior_exp():
    case = cases.Case("priors", 3, release=RELEASE_1_1)
    sizes = {}
    for information, prior_exp in ((0.0, 0), (0.5, 0), (0.9, -2), (1.0, 0), (1.0, 3)):
        desc = case.add_job(cases.Job(op=OP_SOFT, layers=4, qam=[Q16] * 4, prb_count=2, nsym=4,
                                      prior_info=information, prior_exp=prior_exp))
        codes = np.frombuffer(case.init.read(desc.prior, desc.prior_bytes_total()), np.int8).astype(int)
        bits = case.bits[id(desc)].ravel()
        assert desc.prior_exp == prior_exp and desc.prior % BEAT_BYTES == 0 and desc.prior
        if information == 0.0:
            assert np.all(codes == 0)
        elif information == 1.0:
            assert np.array_equal(codes, 127 * (1 - 2 * bits))
        else:
            llr = codes * 2.0 ** prior_exp / 4
            measured = 1 - np.mean(np.logaddexp(0, -llr * (1 - 2 * bits))) / np.log(2)
            assert abs(measured - information) < 0.05
            sizes[information] = np.abs(codes).mean()
    assert sizes[0.9] > sizes[0.5]


def review_rows():
    """The rows of the design review table, each a list of its columns."""
    with open(REVIEW_DOC) as handle:
        table = handle.read().split(".. list-table::")[1]
    rows = [re.split(r"\n     - ", row) for row in re.split(r"\n   \* - ", table)[1:]]
    assert all(len(row) == len(rows[0]) for row in rows)
    return rows[1:]


# Runs a descriptor that release 1.1 takes as SOFT against release 1.0.1, so
# only the model can run it
MODEL_ONLY = {"soft_on_release_101"}


def test_soft_cases_of_the_design_review_exist_and_run_at_the_top_level():
    """Every soft_ name in the last column, where the review names its cases
    and runs. The other columns also name signals such as soft_idle."""
    rows = review_rows()
    ids = [row[0] for row in rows]
    first = ids.index("DR-17")
    assert ids[first:first + 11] == [f"DR-{number}" for number in range(17, 28)]
    columns = [row[-1] for row in rows]
    named = set(re.findall(r"\b(soft_[a-z0-9_]+)\b", " ".join(columns)))
    assert len(named) >= 19
    missing = named - set(cases.CASES)
    assert not missing, missing
    with open(TOP_TESTS) as handle:
        listed = set(re.sub(r"#.*", "", handle.read()).split())
    release_12 = {name for name, (_, _, _, options) in cases.CASES.items()
                  if options.get("release") == RELEASE_1_2}
    assert named <= release_12
    assert named - MODEL_ONLY <= listed, sorted(named - MODEL_ONLY - listed)
    assert not listed & MODEL_ONLY


def test_model_tests_of_the_design_review_exist():
    columns = " ".join(row[-1] for row in review_rows())
    named = set(re.findall(r"\b(test_soft_[a-z0-9_]+)\b", columns))
    assert named >= {"test_soft_extrinsic", "test_soft_d_bound"}
    defined = set()
    for name in os.listdir(os.path.dirname(os.path.abspath(__file__))):
        if name.startswith("test_") and name.endswith(".py"):
            with open(os.path.join(os.path.dirname(os.path.abspath(__file__)), name)) as handle:
                defined |= set(re.findall(r"^def (test_\w+)\(", handle.read(), re.M))
    assert named <= defined, named - defined


def job_alone(built, desc):
    """The LLR stream of desc run on its own on the case's initial memory."""
    result = txn.run_job(desc, built.init.copy())
    assert result.status == ST_OK
    return result.llr


@pytest.mark.parametrize("name", ["soft_err_y_then_soft", "soft_err_h_then_soft", "soft_b6_twice"])
def test_a_soft_job_after_a_cut_or_a_short_stream_sees_only_its_own_priors(name, tmp_path):
    """The job behind a cut SOFT job, or behind a one-beat stream that leaves 56
    bytes unused, writes the LLRs it writes alone."""
    built = cases.build(name, str(tmp_path / name))
    image, _, _ = case_streams(str(tmp_path / name))
    descs = [job.desc for job in built.block.jobs]
    later = descs[1]
    assert stream_at(image, later.llr, later.llr_bytes_total()) == job_alone(built, later)
    if name == "soft_b6_twice":
        first = descs[0]
        assert stream_at(image, first.llr, 72) == job_alone(built, first)
        for desc in descs:
            assert desc.prior_bytes_total() == 72
            assert all(built.init.read(desc.prior + 72, BEAT_BYTES - 72))


def test_in_place_repost_after_restoring_the_priors(tmp_path):
    """After ERR_RD the first 27,648 bytes hold the pass's LLRs and the rest the
    priors. Restored and posted again, the job writes the LLRs of the full job
    on the original priors. Posted again without the restore it still
    completes with OK, with other LLRs."""
    built = cases.build("soft_inplace_err_repost", str(tmp_path / "case"))
    image, expect, _ = case_streams(str(tmp_path / "case"))
    _, cut, again = [job.desc for job in built.block.jobs]
    assert cut.llr == cut.prior and again.llr == again.prior == cut.prior
    size = cut.llr_bytes_total()
    moved = cases.descriptor_variant(again, llr=0x7000_0000)
    wanted = txn.run_job(moved, built.init.copy())
    assert wanted.status == ST_OK
    assert stream_at(image, again.llr, size) == wanted.llr

    mem = built.init.copy()
    first_try = txn.run_job(cut, mem, rd_errors=built.rd_errors)
    assert (first_try.status, first_try.re_count) == (ST_ERR_RD, 432)
    assert mem.read(cut.prior, 27648) == first_try.llr[:27648]
    assert mem.read(cut.prior + 27648, size - 27648) == built.init.read(cut.prior + 27648, size - 27648)
    stale = txn.run_job(again, mem)
    assert stale.status == ST_OK and stale.llr != wanted.llr


@pytest.mark.parametrize("name,statuses", [
    # beat 5 of these streams holds no sample and cuts at RE 26, which began in beat 4
    ("soft_err_prior_straddle", [(ST_ERR_RD, 26, 30), (ST_OK, 144, 0)]),
    ("soft_err_prior_and_h", [(ST_ERR_RD, 26, 30), (ST_ERR_RD, 144, 61), (ST_OK, 144, 0)]),
    ("soft_desc_rules", [(ST_OK, 144, 0)] + [(ST_ERR_DESC, 0, 0)] * 6 + [(ST_OK, 144, 0)] + [(ST_ERR_DESC, 0, 0)] * 6),
    ("soft_on_release_101", [(ST_OK, 144, 0), (ST_ERR_DESC, 0, 0), (ST_OK, 144, 0)]),
    ("soft_err_y_then_soft", [(ST_ERR_RD, 1000, 26), (ST_OK, 1152, 0), (ST_OK, 144, 0)]),
    ("soft_err_h_then_soft", [(ST_ERR_RD, 1008, 27), (ST_OK, 1152, 0), (ST_OK, 144, 0)]),
    ("soft_b6_twice", [(ST_OK, 12, 0), (ST_OK, 12, 0)]),
    # nsym 1: the sample run of PRB 5 is the whole PRB, REs 60 to 71
    ("soft_err_prior_b2", [(ST_ERR_RD, 60, 15), (ST_ERR_RD, 192, 56), (ST_OK, 72, 0)]),
    ("soft_inplace_err_repost", [(ST_OK, 864, 0), (ST_ERR_RD, 432, 3), (ST_OK, 864, 0)]),
])
def test_soft_case_completions(name, statuses, tmp_path):
    cases.build(name, str(tmp_path / name))
    _, expect, setup = case_streams(str(tmp_path / name))
    assert [(c.status, c.re_count, c.fail_prb) for c in completions(expect)] == statuses
    assert (["release", "1.2"] in setup) == (name != "soft_on_release_101")


def beat_reads_of_case(built):
    """(least, most) reads of every prior beat over a built case, worked out
    from each SOFT job's stream and sample runs (sample_bytes): the stream
    reads each beat once, each run once more, exactly where the REs (or the
    PRB of the run) lie before the job's cut and at most once elsewhere."""
    bounds = {}
    for job in built.soft_jobs():
        desc = job.desc
        width, per_prb = desc.llr_bytes_per_re(), desc.nsym * 12
        done = 0 if job.cut_by_reset else job.result.re_count
        stream = txn.prior_beats(desc)
        reads = [(128 * index, 128 * index + 128, 128 * index < done * width) for index in range(len(stream))]
        reads += [(start, stop, prb * per_prb < done) for prb, start, stop in sample_bytes(desc)]
        for start, stop, needed in reads:
            for index in range(start // 128, (stop - 1) // 128 + 1):
                least, most = bounds.get(stream[index], (0, 0))
                bounds[stream[index]] = (least + needed, most + 1)
    return bounds


@pytest.mark.parametrize("name", ["soft_err_prior_b2", "soft_err_prior_midgroup", "soft_qreset_mid_job",
                                  "soft_inplace_err_repost", "soft_err_prior_and_h"])
def test_read_counts_of_a_case_include_the_estimate(name, tmp_path):
    built = cases.build(name, str(tmp_path / name))
    _, _, _, setup = parse_case(str(tmp_path / name))
    windows = {}
    for words in setup:
        if words[0] == "rd_count":
            base, size = int(words[1], 16), int(words[2], 16)
            for beat in range(base, base + size, BEAT_BYTES):
                assert beat not in windows
                windows[beat] = (int(words[3]), int(words[4]))
    wanted = beat_reads_of_case(built)
    assert windows == wanted
    assert any(most - least > 0 for least, most in wanted.values()) and max(most for _, most in wanted.values()) > 1


@pytest.mark.parametrize("name", ["soft_err_prior_straddle", "soft_err_prior_decerr", "r16x4_soft_err_prior",
                                  "r32x8_soft_err_prior"])
def test_fences_leave_the_runs_of_prbs_before_the_cut(name, tmp_path):
    """A beat that a sample run of a PRB starting before the cut reads may be
    read after the error, so no rd_fence covers it, while the stream's
    beats wholly past the cut that no such run reads are fenced."""
    built = cases.build(name, str(tmp_path / name))
    _, _, _, setup = parse_case(str(tmp_path / name))
    fenced = set()
    for words in setup:
        if words[0] == "rd_fence":
            base, size = int(words[1], 16), int(words[2], 16)
            fenced |= set(range(base & ~(BEAT_BYTES - 1), base + size, BEAT_BYTES))
    checked = 0
    for job in built.soft_jobs():
        desc = job.desc
        if job.result.status != ST_ERR_RD:
            continue
        width, per_prb, cut = desc.llr_bytes_per_re(), desc.nsym * 12, job.result.re_count
        stream = txn.prior_beats(desc)
        runs = set()
        for prb, start, stop in sample_bytes(desc):
            if prb * per_prb < cut:
                runs |= set(stream[start // 128:(stop - 1) // 128 + 1])
        assert not runs & fenced
        past = {beat for index, beat in enumerate(stream) if 128 * index >= cut * width} - runs
        assert past <= fenced
        checked += 1
    assert checked
