"""Transaction-level model of Grenaa-SIC: registers, rings, jobs, errors and completions."""

from dataclasses import dataclass, field
import warnings

import numpy as np

ADDR_W = 40
BEAT_BYTES = 128
DESC_BYTES = 64
CPL_BYTES = 16
MAX_PRB = 273
MAX_LAYERS = 16
NUM_ANT = 64
ANT_CHOICES = (16, 32, 64)
RE_PER_PRB = 12
RING_MAX = 256

OP_SIC = 0
OP_MMSE = 1
OP_SOFT = 2
OP_NAMES = {OP_SIC: "SIC", OP_MMSE: "MMSE", OP_SOFT: "SOFT"}
QAM_QPSK, QAM_16, QAM_64, QAM_256 = 0, 1, 2, 3
QAM_BITS = (2, 4, 6, 8)

ST_OK = 0
ST_ERR_DESC = 1
ST_ERR_FETCH = 2
ST_ERR_RD = 3
ST_ERR_WR = 4
STATUS_NAMES = {ST_OK: "OK", ST_ERR_DESC: "ERR_DESC", ST_ERR_FETCH: "ERR_FETCH",
                ST_ERR_RD: "ERR_RD", ST_ERR_WR: "ERR_WR"}

RESP_OKAY, RESP_EXOKAY, RESP_SLVERR, RESP_DECERR = 0, 1, 2, 3
RESP_CODES = {"slverr": RESP_SLVERR, "decerr": RESP_DECERR}

# Register offsets
REG_ID = 0x000
REG_VERSION = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_IRQ_STATUS = 0x010
REG_IRQ_ENABLE = 0x014
REG_RD_LEAD = 0x018
REG_CAPS = 0x01C
REG_DESC_BASE_LO = 0x020
REG_DESC_BASE_HI = 0x024
REG_DESC_SIZE = 0x028
REG_DESC_TAIL = 0x02C
REG_DESC_HEAD = 0x030
REG_CPL_BASE_LO = 0x040
REG_CPL_BASE_HI = 0x044
REG_CPL_SIZE = 0x048
REG_CPL_HEAD = 0x04C
REG_CPL_TAIL = 0x050
REG_FAULT_INFO = 0x060
REG_FAULT_ADDR_LO = 0x064
REG_FAULT_ADDR_HI = 0x068
REG_JOB_COUNT = 0x070
REG_BUSY_CYCLES = 0x074

GSIC_ID = 0x47534943
RD_LEAD_DEFAULT = 160

# Release 1.1 adds op SOFT and release 1.2 its filter from the priors. The
# RTL and gsic_regs.h are release 1.1 today. The model runs release 1.0.1
# unless asked for another, and the case generator asks for 1.1. A release
# here sets VERSION, CAPS and the descriptor rules only: op SOFT always runs
# the numerics of release 1.2 and its estimate read.
RELEASE_1_0_1 = "1.0.1"
RELEASE_1_1 = "1.1"
RELEASE_1_2 = "1.2"
RELEASES = (RELEASE_1_0_1, RELEASE_1_1, RELEASE_1_2)
VERSIONS = {RELEASE_1_0_1: 0x00010001, RELEASE_1_1: 0x00010100, RELEASE_1_2: 0x00010200}
GSIC_VERSION = VERSIONS[RELEASE_1_2]
CAPS_SOFT = 1 << 16
PRIOR_EXP_MIN, PRIOR_EXP_MAX = -4, 3

CTRL_ENABLE = 1 << 0
CTRL_QRESET = 1 << 1
STATUS_BUSY = 1 << 0
STATUS_IDLE = 1 << 1
STATUS_HALTED = 1 << 2
STATUS_FAULT = 1 << 3
IRQ_CPL = 1 << 0
IRQ_FAULT = 1 << 1
IRQ_IDLE = 1 << 2
IRQ_MASK = 0x7
FAULT_CPL_WRITE = 1


class ModelError(Exception):
    """The firmware program asks for something the block cannot do (a hang or a bad case)."""


# Descriptor

@dataclass
class Descriptor:
    op: int = OP_SIC
    ant: int = 64
    layers: int = 4
    nsym: int = 12
    prb_first: int = 0
    prb_count: int = 1
    qam: list = field(default_factory=lambda: [0] * MAX_LAYERS)
    sigma2: int = 1
    y: int = 0
    y_stride: int = 0
    h: int = 0
    h_stride: int = 0
    llr: int = 0
    tag: int = 0
    rsv0: int = 0
    rsv1: int = 0
    rsv2: int = 0
    rsv3: int = 0

    # bit offset, width, attribute
    LAYOUT = (
        (0, 4, "op"), (4, 4, "rsv0"), (8, 8, "ant"), (16, 8, "layers"),
        (24, 8, "nsym"), (32, 9, "prb_first"), (41, 7, "rsv1"),
        (48, 9, "prb_count"), (57, 7, "rsv2"), (96, 32, "sigma2"),
        (128, 64, "y"), (192, 32, "y_stride"), (224, 64, "h"),
        (288, 32, "h_stride"), (320, 64, "llr"), (384, 32, "tag"),
        (416, 96, "rsv3"),
    )
    QAM_LSB = 64

    @property
    def qam_word(self):
        word = 0
        for layer, code in enumerate(list(self.qam)[:MAX_LAYERS]):
            word |= (code & 3) << (2 * layer)
        return word

    def layer_qam(self):
        """Modulation codes of the used layers."""
        return [int(q) for q in list(self.qam)[:self.layers]]

    # Release 1.1 splits bits 511:416 into prior (479:416), prior_exp
    # (482:480) and reserved (511:483). rsv3 keeps all 96 bits, as release
    # 1.0.1 reads them, and these views name its parts.
    PRIOR_BITS = 64
    PRIOR_EXP_BITS = 3

    @property
    def prior(self):
        return self.rsv3 & ((1 << self.PRIOR_BITS) - 1)

    @prior.setter
    def prior(self, value):
        if value < 0 or value >> self.PRIOR_BITS:
            raise ValueError(f"descriptor field prior={value:#x} does not fit {self.PRIOR_BITS} bits")
        self.rsv3 = (self.rsv3 & ~((1 << self.PRIOR_BITS) - 1)) | value

    @property
    def prior_exp_code(self):
        return (self.rsv3 >> self.PRIOR_BITS) & ((1 << self.PRIOR_EXP_BITS) - 1)

    @property
    def prior_exp(self):
        """prior_exp as a signed value, -4 to 3."""
        code = self.prior_exp_code
        return code - (1 << self.PRIOR_EXP_BITS) if code >> (self.PRIOR_EXP_BITS - 1) else code

    @prior_exp.setter
    def prior_exp(self, value):
        if not PRIOR_EXP_MIN <= value <= PRIOR_EXP_MAX:
            raise ValueError(f"prior_exp {value} outside {PRIOR_EXP_MIN} to {PRIOR_EXP_MAX}")
        mask = ((1 << self.PRIOR_EXP_BITS) - 1) << self.PRIOR_BITS
        code = value & ((1 << self.PRIOR_EXP_BITS) - 1)
        self.rsv3 = (self.rsv3 & ~mask) | (code << self.PRIOR_BITS)

    @property
    def rsv4(self):
        """Bits 511:483, reserved in release 1.1."""
        return self.rsv3 >> (self.PRIOR_BITS + self.PRIOR_EXP_BITS)

    @rsv4.setter
    def rsv4(self, value):
        shift = self.PRIOR_BITS + self.PRIOR_EXP_BITS
        if value < 0 or value >> (96 - shift):
            raise ValueError(f"descriptor bits 511:483 = {value:#x} do not fit {96 - shift} bits")
        self.rsv3 = (self.rsv3 & ((1 << shift) - 1)) | (value << shift)

    def to_int(self):
        value = self.qam_word << self.QAM_LSB
        for lsb, width, name in self.LAYOUT:
            field_value = getattr(self, name)
            if field_value < 0 or field_value >> width:
                raise ValueError(f"descriptor field {name}={field_value:#x} does not fit {width} bits")
            value |= field_value << lsb
        return value

    def pack(self):
        return self.to_int().to_bytes(DESC_BYTES, "little")

    @classmethod
    def unpack(cls, data):
        value = int.from_bytes(bytes(data[:DESC_BYTES]), "little")
        desc = cls()
        for lsb, width, name in cls.LAYOUT:
            setattr(desc, name, (value >> lsb) & ((1 << width) - 1))
        qam_word = (value >> cls.QAM_LSB) & 0xFFFFFFFF
        desc.qam = [(qam_word >> (2 * layer)) & 3 for layer in range(MAX_LAYERS)]
        return desc

    def llr_bytes_per_re(self):
        return sum(QAM_BITS[q] for q in self.layer_qam())

    def re_total(self):
        return RE_PER_PRB * self.nsym * self.prb_count

    def llr_bytes_total(self):
        return self.re_total() * self.llr_bytes_per_re()

    def prior_bytes_total(self):
        """Length of a SOFT job's prior stream, that of its LLR stream."""
        return self.llr_bytes_total()


def caps_value(num_ant=NUM_ANT, max_layers=MAX_LAYERS, release=RELEASE_1_0_1):
    """The CAPS register of a build."""
    return num_ant | (max_layers << 8) | (0 if release == RELEASE_1_0_1 else CAPS_SOFT)


def validate(desc, addr_w=ADDR_W, num_ant=NUM_ANT, max_layers=MAX_LAYERS, release=RELEASE_1_0_1):
    """Return the list of violated rules (empty when the descriptor is valid).

    A reduced build also rejects an ant or a layer count above its own. We
    name that rule only for values the full build takes, so that every other
    value keeps breaking exactly one rule at any build.
    """
    bad = []
    if release == RELEASE_1_0_1:
        if desc.op not in (OP_SIC, OP_MMSE):
            bad.append("op")
        if desc.rsv0 or desc.rsv1 or desc.rsv2 or desc.rsv3:
            bad.append("reserved")
    else:
        if desc.op not in (OP_SIC, OP_MMSE, OP_SOFT):
            bad.append("op")
        if desc.rsv0 or desc.rsv1 or desc.rsv2 or desc.rsv4:
            bad.append("reserved")
        # An unknown op is refused on its own, and its prior fields name no
        # second rule.
        if desc.op == OP_SOFT:
            if desc.prior == 0:
                bad.append("prior_zero")
            elif desc.prior % BEAT_BYTES:
                bad.append("prior_align")
            if desc.prior >> addr_w:
                bad.append("prior_range")
        elif desc.op in (OP_SIC, OP_MMSE) and (desc.prior or desc.prior_exp_code):
            bad.append("prior_unused")
    if desc.ant not in ANT_CHOICES:
        bad.append("ant")
    elif desc.ant > num_ant:
        bad.append("ant_build")
    if not 1 <= desc.layers <= MAX_LAYERS:
        bad.append("layers")
    elif desc.layers > max_layers:
        bad.append("layers_build")
    if not 1 <= desc.nsym <= 14:
        bad.append("nsym")
    if not 1 <= desc.prb_count <= MAX_PRB:
        bad.append("prb_count")
    if desc.prb_first + desc.prb_count > MAX_PRB:
        bad.append("prb_range")
    if desc.qam_word >> (2 * min(desc.layers, MAX_LAYERS)):
        bad.append("qam_unused")
    if desc.sigma2 == 0:
        bad.append("sigma2")
    for name in ("y", "h", "llr"):
        address = getattr(desc, name)
        if address % BEAT_BYTES:
            bad.append(name + "_align")
        if address >> addr_w:
            bad.append(name + "_range")
    for name in ("y_stride", "h_stride"):
        if getattr(desc, name) % BEAT_BYTES:
            bad.append(name)
    return bad


# Completion entry

@dataclass
class Completion:
    slot: int
    tag: int
    status: int
    index: int
    phase: int
    re_count: int = 0
    fail_prb: int = 0
    job: object = None

    def to_int(self):
        return (self.tag
                | (self.status << 32)
                | (self.index << 40)
                | (self.phase << 48)
                | (self.re_count << 64)
                | (self.fail_prb << 80))

    def pack(self):
        return self.to_int().to_bytes(CPL_BYTES, "little")

    @classmethod
    def unpack(cls, data, slot=0):
        value = int.from_bytes(bytes(data[:CPL_BYTES]), "little")
        return cls(slot=slot, tag=value & 0xFFFFFFFF, status=(value >> 32) & 0xF,
                   index=(value >> 40) & 0xFF, phase=(value >> 48) & 1,
                   re_count=(value >> 64) & 0xFFFF, fail_prb=(value >> 80) & 0x1FF)


# Memory

class Memory:
    """Sparse byte memory in 128-byte beats, with a known flag per byte.

    Unwritten beats read as `fill` (zero unless set). A byte whose value the
    model cannot predict (a job cut by a reset) is kept with known = 0.
    """

    def __init__(self, addr_w=ADDR_W, fill=0):
        self.addr_w = addr_w
        self.fill = fill
        self.data = {}
        self.known = {}

    def copy(self):
        other = Memory(self.addr_w, self.fill)
        other.data = {beat: bytearray(buf) for beat, buf in self.data.items()}
        other.known = {beat: bytearray(buf) for beat, buf in self.known.items()}
        return other

    def _beat(self, beat):
        buf = self.data.get(beat)
        if buf is None:
            buf = bytearray([self.fill]) * BEAT_BYTES
            self.data[beat] = buf
            self.known[beat] = bytearray([1]) * BEAT_BYTES
        return buf

    def _spans(self, addr, size):
        mask = (1 << self.addr_w) - 1
        addr &= mask
        while size > 0:
            beat = addr & ~(BEAT_BYTES - 1)
            offset = addr - beat
            take = min(size, BEAT_BYTES - offset)
            yield beat, offset, take
            addr = (addr + take) & mask
            size -= take

    def write(self, addr, data, known=True):
        data = bytes(data)
        pos = 0
        for beat, offset, take in self._spans(addr, len(data)):
            self._beat(beat)[offset:offset + take] = data[pos:pos + take]
            self.known[beat][offset:offset + take] = bytes([1 if known else 0]) * take
            pos += take

    def forget(self, addr, size):
        """Mark bytes as not predictable, keeping their last value."""
        for beat, offset, take in self._spans(addr, size):
            self._beat(beat)
            self.known[beat][offset:offset + take] = bytes(take)

    def fill_range(self, addr, size, value):
        for beat, offset, take in self._spans(addr, size):
            self._beat(beat)[offset:offset + take] = bytes([value]) * take
            self.known[beat][offset:offset + take] = bytes([1]) * take

    def read(self, addr, size):
        out = bytearray()
        for beat, offset, take in self._spans(addr, size):
            buf = self.data.get(beat)
            if buf is None:
                out += bytes([self.fill]) * take
            else:
                out += buf[offset:offset + take]
        return bytes(out)

    def read_known(self, addr, size):
        out = bytearray()
        for beat, offset, take in self._spans(addr, size):
            buf = self.known.get(beat)
            out += bytes([1]) * take if buf is None else buf[offset:offset + take]
        return bytes(out)

    def beats(self):
        return sorted(self.data)


@dataclass
class ErrorWindow:
    base: int
    size: int
    resp: str = "slverr"

    def hits(self, beat_addr):
        return self.base <= beat_addr < self.base + self.size


def _first_error(windows, beat_addr):
    for window in windows:
        if window.hits(beat_addr):
            return window
    return None


def beats_of(addr, size, addr_w=ADDR_W):
    """128-byte beat addresses touched by [addr, addr+size)."""
    if size <= 0:
        return []
    mask = (1 << addr_w) - 1
    first = (addr & mask) & ~(BEAT_BYTES - 1)
    last = ((addr + size - 1) & mask) & ~(BEAT_BYTES - 1)
    count = ((last - first) & mask) // BEAT_BYTES + 1
    return [(first + BEAT_BYTES * i) & mask for i in range(count)]


# Job footprint and the read-error cut

def re_bytes(desc):
    return desc.ant * 4


def h_chunk(desc, prb):
    """(address, bytes) of the H columns of absolute PRB prb that the block reads."""
    mask = (1 << ADDR_W) - 1
    return (desc.h + prb * desc.h_stride) & mask, desc.layers * desc.ant * 4


def y_chunk(desc, prb, symbol):
    """(address, bytes) of the 12 REs of absolute PRB prb in data symbol `symbol`."""
    mask = (1 << ADDR_W) - 1
    addr = desc.y + symbol * desc.y_stride + RE_PER_PRB * prb * re_bytes(desc)
    return addr & mask, RE_PER_PRB * re_bytes(desc)


def read_footprint(desc):
    """Every chunk a full job reads, as (kind, prb, symbol, addr, bytes)."""
    chunks = []
    for prb in range(desc.prb_first, desc.prb_first + desc.prb_count):
        addr, size = h_chunk(desc, prb)
        chunks.append(("h", prb, None, addr, size))
        for symbol in range(desc.nsym):
            addr, size = y_chunk(desc, prb, symbol)
            chunks.append(("y", prb, symbol, addr, size))
    return chunks


PAGE_BYTES = 4096
BURST_BEATS = 4


def bursts(addr, beats, addr_w=ADDR_W):
    """Cut a run of beats from addr into bursts of min(4, beats left, beats
    left before the next 4 KB boundary). Returns [(address, beats)]."""
    mask = (1 << addr_w) - 1
    out = []
    addr &= mask
    while beats > 0:
        take = min(BURST_BEATS, beats, (PAGE_BYTES - addr % PAGE_BYTES) // BEAT_BYTES)
        out.append((addr, take))
        addr = (addr + take * BEAT_BYTES) & mask
        beats -= take
    return out


def prior_beats(desc, addr_w=ADDR_W):
    """Beat addresses of a SOFT job's prior stream, beat i of the stream at index i."""
    return beats_of(desc.prior, desc.prior_bytes_total(), addr_w)


def prior_bursts(desc, addr_w=ADDR_W):
    """The prior read bursts of a full SOFT job, in address order."""
    return bursts(desc.prior, len(prior_beats(desc, addr_w)), addr_w)


def prior_beat_first_re(desc, beat_index):
    """The first RE with a byte in beat i of the prior stream, floor(128 i / B)."""
    return beat_index * BEAT_BYTES // desc.llr_bytes_per_re()


# The estimate read of op SOFT: the sample runs of each PRB

EST_RUNS_MAX = 4
SAMPLE_RES = 12


def estimate_runs(desc, index):
    """(first job RE, RE count) of the sample runs of the job's PRB `index`:
    min(nsym, 4) runs of 12 / n_s REs, run i from data symbol
    floor(i nsym / n_s) at subcarrier i 12 / n_s."""
    count = min(desc.nsym, EST_RUNS_MAX)
    length = SAMPLE_RES // count
    base = RE_PER_PRB * desc.nsym * index
    return [(base + RE_PER_PRB * (i * desc.nsym // count) + i * length, length) for i in range(count)]


def estimate_run_beats(desc, index, addr_w=ADDR_W):
    """Beat addresses of each sample run of the job's PRB `index`, run by run:
    every whole beat that holds a byte of the run."""
    width = desc.llr_bytes_per_re()
    return [beats_of(desc.prior + first * width, count * width, addr_w) for first, count in estimate_runs(desc, index)]


def estimate_bursts(desc, index, addr_w=ADDR_W):
    """The estimate read of the job's PRB `index` in issue order: each run
    cut into bursts of min(4, beats left in the run, beats left before the
    next 4 KB boundary). A beat that two runs share is read by both."""
    return [burst for beats in estimate_run_beats(desc, index, addr_w) for burst in bursts(beats[0], len(beats), addr_w)]


def estimate_reads(desc, first_prb=0, stop_prb=None, addr_w=ADDR_W):
    """How many times the estimate reads of PRBs first_prb to stop_prb - 1
    (job-relative, the whole job by default) read each beat: {beat: reads}."""
    stop_prb = desc.prb_count if stop_prb is None else stop_prb
    reads = {}
    for index in range(first_prb, stop_prb):
        for beats in estimate_run_beats(desc, index, addr_w):
            for beat in beats:
                reads[beat] = reads.get(beat, 0) + 1
    return reads


def estimate_cut(desc, rd_errors, addr_w=ADDR_W):
    """The cut of the lowest PRB whose estimate read has an erroring beat: its
    first RE, or None. The memory answers by address, so a prior beat that
    the main stream and an estimate run both read errs for both."""
    for index in range(desc.prb_count):
        for beats in estimate_run_beats(desc, index, addr_w):
            if any(_first_error(rd_errors, beat) is not None for beat in beats):
                return RE_PER_PRB * desc.nsym * index
    return None


def read_cut(desc, rd_errors, addr_w=ADDR_W):
    """Lowest cut over every erroring beat of the job: (RE index, absolute PRB) or None.

    An H error cuts at the PRB's first RE, a y error at the first RE that the
    bad beat holds, a prior error (op SOFT) at the first RE with a byte in
    the bad beat and an estimate error (op SOFT) at the first RE of its PRB.
    Every read whose error would cut below the final cut belongs to REs
    before it, so the block issues it whatever the order of the errors, and
    the lowest candidate over the whole job's reads is the cut.
    """
    if not rd_errors:
        return None
    per_prb = desc.nsym * RE_PER_PRB
    cut = None
    if desc.op == OP_SOFT:
        for index, beat in enumerate(prior_beats(desc, addr_w)):
            if _first_error(rd_errors, beat) is not None:
                cut = prior_beat_first_re(desc, index)
                break
        estimate = estimate_cut(desc, rd_errors, addr_w)
        if estimate is not None and (cut is None or estimate < cut):
            cut = estimate
    for kind, prb, symbol, addr, size in read_footprint(desc):
        base_re = (prb - desc.prb_first) * per_prb
        if cut is not None and base_re >= cut:
            continue
        for beat in beats_of(addr, size, addr_w):
            if _first_error(rd_errors, beat) is None:
                continue
            if kind == "h":
                candidate = base_re
            else:
                offset = max(0, (beat - addr) % (1 << addr_w))
                if offset >= size:
                    offset = 0
                candidate = base_re + symbol * RE_PER_PRB + offset // re_bytes(desc)
            if cut is None or candidate < cut:
                cut = candidate
            break
    if cut is None:
        return None
    return cut, desc.prb_first + cut // per_prb


# Detection

def _placeholder_detect(h, y, sigma2, op, qam, **soft):
    """Stand-in until numerics.detect_prb exists: all-zero LLRs. Never a valid expectation."""
    width = sum(QAM_BITS[q] for q in qam)
    return np.zeros((y.shape[0], width), dtype=np.int8)


def load_detector():
    """Return (detect function, is_placeholder)."""
    try:
        from gsic_model import numerics
        detect_prb = numerics.detect_prb
    except (ImportError, AttributeError) as exc:
        warnings.warn(f"numerics.detect_prb not available ({exc}); LLRs are PLACEHOLDERS")
        return _placeholder_detect, True

    def detect(h, y, sigma2, op, qam, **soft):
        result = detect_prb(h, y, sigma2, OP_NAMES[op], list(qam), trace=False, **soft)
        llr = result[0] if isinstance(result, tuple) else result
        return np.asarray(llr, dtype=np.int8)

    return detect, False


def samples(raw, count):
    """32-bit sample words (I low, Q high) to an int16 array [count, 2]."""
    words = np.frombuffer(raw, dtype="<i2").reshape(count, 2)
    return words


def job_inputs(desc, mem, prb, n_re):
    """H [ant, layers, 2] and y [n_re, ant, 2] of one PRB read from memory."""
    h_addr, _ = h_chunk(desc, prb)
    column = desc.ant * 4
    h = np.empty((desc.ant, desc.layers, 2), dtype=np.int16)
    for layer in range(desc.layers):
        h[:, layer, :] = samples(mem.read(h_addr + layer * column, column), desc.ant)
    y = np.empty((desc.nsym * RE_PER_PRB, desc.ant, 2), dtype=np.int16)
    for symbol in range(desc.nsym):
        addr, size = y_chunk(desc, prb, symbol)
        raw = samples(mem.read(addr, size), RE_PER_PRB * desc.ant)
        y[symbol * RE_PER_PRB:(symbol + 1) * RE_PER_PRB] = raw.reshape(RE_PER_PRB, desc.ant, 2)
    return h, y[:n_re]


def job_priors(desc, mem, first_re, n_re):
    """Prior codes [n_re, B] of REs first_re onwards, read from the prior stream."""
    width = desc.llr_bytes_per_re()
    raw = mem.read(desc.prior + first_re * width, n_re * width)
    return np.frombuffer(raw, dtype=np.int8).reshape(n_re, width).astype(np.int64)


@dataclass
class JobResult:
    status: int
    re_count: int = 0
    fail_prb: int = 0
    llr: bytes = b""
    wr_error_beats: list = field(default_factory=list)


def run_job(desc, mem, rd_errors=(), wr_errors=(), detect=None, addr_w=ADDR_W):
    """Run one valid job against `mem` (reads y and H, writes the LLRs)."""
    if detect is None:
        detect, _ = load_detector()
    cut = read_cut(desc, rd_errors, addr_w)
    re_count = cut[0] if cut else desc.re_total()
    per_prb = desc.nsym * RE_PER_PRB
    qam = desc.layer_qam()
    pieces = []
    for index in range(desc.prb_count):
        n_re = min(per_prb, re_count - index * per_prb)
        if n_re <= 0:
            break
        prb = desc.prb_first + index
        h, y = job_inputs(desc, mem, prb, n_re)
        if desc.op == OP_SOFT:
            # the whole PRB: the main stream of its REs and the estimate's sample runs
            priors = job_priors(desc, mem, index * per_prb, per_prb)
            llr = detect(h, y, desc.sigma2, desc.op, qam, priors=priors, prior_exp=desc.prior_exp)
        else:
            llr = detect(h, y, desc.sigma2, desc.op, qam)
        if llr.shape != (n_re, desc.llr_bytes_per_re()):
            raise ModelError(f"detect_prb returned shape {llr.shape}, expected {(n_re, desc.llr_bytes_per_re())}")
        pieces.append(llr.astype(np.int8).tobytes())
    stream = b"".join(pieces)

    # LLR writes, beat by beat
    failed = []
    mask = (1 << addr_w) - 1
    addr = desc.llr & mask
    pos = 0
    while pos < len(stream):
        beat = addr & ~(BEAT_BYTES - 1)
        take = min(len(stream) - pos, BEAT_BYTES - (addr - beat))
        if _first_error(wr_errors, beat) is not None:
            failed.append(beat)
        else:
            mem.write(addr, stream[pos:pos + take])
        pos += take
        addr = (addr + take) & mask

    if cut:
        status = ST_ERR_RD
    elif failed:
        status = ST_ERR_WR
    else:
        status = ST_OK
    return JobResult(status=status, re_count=re_count, fail_prb=cut[1] if cut else 0,
                     llr=stream, wr_error_beats=failed)


# The block

@dataclass
class JobRecord:
    """One started job (valid, rejected or failed fetch) as the model ran it."""
    seq: int
    index: int
    slot: int
    desc: object
    status: int
    result: object = None
    completion: object = None
    posted: bool = False
    synced: bool = False
    cut_by_reset: bool = False
    writes: list = field(default_factory=list)
    before_post: dict = None


class Block:
    """Register-level model of the block and its rings on one memory.

    We run every job the moment it can start, so after each firmware step
    the model holds the state the block settles to. Firmware must give the
    block that time (wait_cpl, wait_idle or a long enough delay). Work that
    firmware has not yet seen finish when a reset or queue reset arrives may
    or may not have happened, so its memory writes are marked unknown.
    """

    def __init__(self, mem, rd_errors=(), wr_errors=(), addr_w=ADDR_W, detect=None,
                 num_ant=NUM_ANT, max_layers=MAX_LAYERS, release=RELEASE_1_0_1):
        if release not in RELEASES:
            raise ValueError(f"unknown release {release}")
        self.release = release
        self.mem = mem
        self.rd_errors = list(rd_errors)
        self.wr_errors = list(wr_errors)
        self.addr_w = addr_w
        self.num_ant = num_ant
        self.max_layers = max_layers
        if detect is None:
            detect, self.placeholder = load_detector()
        else:
            self.placeholder = False
        self.detect = detect
        self.jobs = []
        self.posted = []
        self.reset()

    # Reset and queue reset

    def _forget_unsynced(self):
        for job in self.jobs:
            if not job.synced:
                job.cut_by_reset = True
                for addr, size in job.writes:
                    self.mem.forget(addr, size)
                job.synced = True
        self.posted = []

    def reset(self):
        """rst_n: every register to its reset value, outstanding work lost."""
        self._forget_unsynced()
        self.enable = 0
        self.qreset_busy = False
        self.irq_status = 0
        self.irq_cpl_known = True
        self.busy_cycles_known = True
        self.irq_enable = 0
        self.rd_lead = RD_LEAD_DEFAULT
        self.desc_base_lo = 0
        self.desc_base_hi = 0
        self.desc_size = RING_MAX
        self.desc_tail = 0
        self.desc_head = 0
        self.cpl_base_lo = 0
        self.cpl_base_hi = 0
        self.cpl_size = RING_MAX
        self.cpl_head = 0
        self.cpl_tail = 0
        self.phase = 1
        self.halted = False
        self.fault = False
        self.fault_info = 0
        self.fault_addr = 0
        self.job_count = 0

    def qreset_start(self):
        """CTRL.QRESET written 1: running, prefetched and waiting jobs are discarded."""
        if self.qreset_busy:
            return
        self._forget_unsynced()
        self.qreset_busy = True

    def qreset_finish(self):
        if not self.qreset_busy:
            return
        self.qreset_busy = False
        self.desc_head = self.desc_tail = 0
        self.cpl_head = self.cpl_tail = 0
        self.phase = 1
        self.halted = False
        self.fault = False
        self.fault_info = 0
        self.fault_addr = 0
        self.job_count = 0
        self.irq_status |= IRQ_IDLE
        self._advance()

    POST_STATE = ("cpl_head", "phase", "job_count", "irq_status", "irq_cpl_known", "halted",
                  "fault", "fault_info", "fault_addr")

    def qreset_at_completion(self):
        """CTRL.QRESET written while the newest job's completion write is outstanding.

        The queue reset waits for the response, and the entry is not posted
        whatever the response, so CPL_HEAD, JOB_COUNT and IRQ_STATUS stay as
        they were and a failing response neither halts the queue nor sets
        FAULT. The job's LLR writes all had their responses before the
        completion write was issued, so they stay known. The entry itself
        may or may not have landed.
        """
        job = self.jobs[-1] if self.jobs else None
        if job is None or job.synced or job.before_post is None:
            raise ModelError("qreset_at_cpl: no completion write can be outstanding")
        for name in self.POST_STATE:
            setattr(self, name, job.before_post[name])
        if job.posted:
            self.posted.remove(job.completion)
            job.posted = False
        mask = (1 << self.addr_w) - 1
        cpl_addr = (self.cpl_base + job.slot * CPL_BYTES) & mask
        self.mem.forget(cpl_addr, CPL_BYTES)
        job.writes = [write for write in job.writes if write != (cpl_addr, CPL_BYTES)]
        job.synced = True
        self.qreset_start()

    def sync(self):
        """Firmware has seen the block settle: every job run so far is certain."""
        for job in self.jobs:
            job.synced = True

    # Register access

    @property
    def desc_base(self):
        return ((self.desc_base_hi << 32) | self.desc_base_lo) & ((1 << self.addr_w) - 1)

    @property
    def cpl_base(self):
        return ((self.cpl_base_hi << 32) | self.cpl_base_lo) & ((1 << self.addr_w) - 1)

    def _hi_mask(self):
        return (1 << (self.addr_w - 32)) - 1

    def write_reg(self, offset, value, strobe=0xF):
        offset &= ~0x3
        byte_mask = 0
        for lane in range(4):
            if strobe >> lane & 1:
                byte_mask |= 0xFF << (8 * lane)

        def merge(old):
            return (old & ~byte_mask) | (value & byte_mask)

        if offset == REG_CTRL:
            new = merge(self.enable)
            self.enable = new & CTRL_ENABLE
            if new & CTRL_QRESET:
                self.qreset_start()
        elif offset == REG_IRQ_STATUS:
            self.irq_status &= ~(value & byte_mask) & IRQ_MASK
            if value & byte_mask & IRQ_CPL:
                self.irq_cpl_known = True
        elif offset == REG_IRQ_ENABLE:
            self.irq_enable = merge(self.irq_enable) & IRQ_MASK
        elif offset == REG_RD_LEAD:
            self.rd_lead = merge(self.rd_lead) & 0xFFFF
        elif offset == REG_DESC_BASE_LO:
            self.desc_base_lo = merge(self.desc_base_lo) & 0xFFFFFFC0
        elif offset == REG_DESC_BASE_HI:
            self.desc_base_hi = merge(self.desc_base_hi) & self._hi_mask()
        elif offset == REG_DESC_SIZE:
            size = merge(self.desc_size) & 0x1FF
            if 2 <= size <= RING_MAX:
                self.desc_size = size
        elif offset == REG_DESC_TAIL:
            if not self.qreset_busy:
                self.desc_tail = merge(self.desc_tail) & 0xFF
        elif offset == REG_CPL_BASE_LO:
            self.cpl_base_lo = merge(self.cpl_base_lo) & 0xFFFFFFF0
        elif offset == REG_CPL_BASE_HI:
            self.cpl_base_hi = merge(self.cpl_base_hi) & self._hi_mask()
        elif offset == REG_CPL_SIZE:
            size = merge(self.cpl_size) & 0x1FF
            if 2 <= size <= RING_MAX:
                self.cpl_size = size
        elif offset == REG_CPL_TAIL:
            if not self.qreset_busy:
                self.cpl_tail = merge(self.cpl_tail) & 0xFF
        self._advance()

    def read_reg(self, offset):
        """(value, mask): the bits of the register the model can predict now."""
        offset &= ~0x3
        full = 0xFFFFFFFF
        if offset == REG_ID:
            return GSIC_ID, full
        if offset == REG_VERSION:
            return VERSIONS[self.release], full
        if offset == REG_CTRL:
            return self.enable | (CTRL_QRESET if self.qreset_busy else 0), full
        if offset == REG_STATUS:
            status = STATUS_IDLE if not self.qreset_busy else 0
            status |= (STATUS_HALTED if self.halted else 0) | (STATUS_FAULT if self.fault else 0)
            return status, full
        if offset == REG_IRQ_STATUS:
            # CPL is unknown once a completion was posted: the firmware model may clear it
            if self.irq_cpl_known:
                return self.irq_status, full
            return self.irq_status & ~IRQ_CPL, full & ~IRQ_CPL
        if offset == REG_IRQ_ENABLE:
            return self.irq_enable, full
        if offset == REG_RD_LEAD:
            return self.rd_lead, full
        if offset == REG_CAPS:
            return caps_value(self.num_ant, self.max_layers, self.release), full
        if offset == REG_DESC_BASE_LO:
            return self.desc_base_lo, full
        if offset == REG_DESC_BASE_HI:
            return self.desc_base_hi, full
        if offset == REG_DESC_SIZE:
            return self.desc_size, full
        if offset == REG_DESC_TAIL:
            return self.desc_tail, full
        if offset == REG_DESC_HEAD:
            return self.desc_head, full
        if offset == REG_CPL_BASE_LO:
            return self.cpl_base_lo, full
        if offset == REG_CPL_BASE_HI:
            return self.cpl_base_hi, full
        if offset == REG_CPL_SIZE:
            return self.cpl_size, full
        if offset == REG_CPL_HEAD:
            return self.cpl_head, full
        if offset == REG_CPL_TAIL:
            return self.cpl_tail, full
        if offset == REG_FAULT_INFO:
            return self.fault_info, full
        if offset == REG_FAULT_ADDR_LO:
            return self.fault_addr & full, full
        if offset == REG_FAULT_ADDR_HI:
            return self.fault_addr >> 32, full
        if offset == REG_JOB_COUNT:
            return self.job_count, full
        if offset == REG_BUSY_CYCLES:
            return 0, (full if self.busy_cycles_known else 0)
        return 0, full

    def irq(self):
        return int(bool(self.irq_status & self.irq_enable))

    def rejects(self, desc):
        """The rules `desc` breaks on this build."""
        return validate(desc, self.addr_w, self.num_ant, self.max_layers, self.release)

    def doorbell(self, tail):
        self.write_reg(REG_DESC_TAIL, tail)

    # Firmware memory access

    def fw_zero(self, base, size):
        self.mem.fill_range(base, size, 0)

    def fw_write(self, base, data):
        self.mem.write(base, data)

    # Completions seen by firmware

    def take_completions(self, count):
        """Firmware waits for `count` new entries, reads them and moves CPL_TAIL past each."""
        if len(self.posted) < count:
            raise ModelError(f"wait_cpl {count} would hang: only {len(self.posted)} completion(s) can be posted")
        taken = []
        for _ in range(count):
            completion = self.posted.pop(0)
            taken.append(completion)
            for job in self.jobs:
                if job.seq <= completion.job.seq:
                    job.synced = True
            self.write_reg(REG_CPL_TAIL, (completion.slot + 1) % self.cpl_size)
        return taken

    # Job flow

    def pending(self):
        return (self.desc_tail - self.desc_head) % self.desc_size

    def _slot_free(self):
        return (self.cpl_head + 1) % self.cpl_size != self.cpl_tail

    def can_start(self):
        return (self.enable and not self.qreset_busy and not self.halted
                and self.pending() and self._slot_free())

    def _advance(self):
        while self.can_start():
            self._start_one()

    def _overlapped_start(self):
        """The next job may start while a completion write is still waiting for
        its response, so a failing write can leave that job running. Its LLR
        bytes become unknown, and DESC_HEAD may or may not count it."""
        if not (self.enable and self.pending() and (self.cpl_head + 2) % self.cpl_size != self.cpl_tail):
            return
        mask = (1 << self.addr_w) - 1
        desc_addr = (self.desc_base + self.desc_head * DESC_BYTES) & mask
        if _first_error(self.rd_errors, desc_addr & ~(BEAT_BYTES - 1)) is not None:
            return
        desc = Descriptor.unpack(self.mem.read(desc_addr, DESC_BYTES))
        if self.rejects(desc):
            return
        result = run_job(desc, self.mem, self.rd_errors, self.wr_errors, self.detect, self.addr_w)
        written = result.re_count * desc.llr_bytes_per_re()
        if written:
            self.mem.forget(desc.llr, written)

    def _start_one(self):
        mask = (1 << self.addr_w) - 1
        index = self.desc_head
        slot = self.cpl_head
        desc_addr = (self.desc_base + index * DESC_BYTES) & mask
        fetch_beat = desc_addr & ~(BEAT_BYTES - 1)
        job = JobRecord(seq=len(self.jobs), index=index, slot=slot, desc=None, status=ST_OK)
        self.jobs.append(job)
        self.busy_cycles_known = False
        self.desc_head = (index + 1) % self.desc_size

        if _first_error(self.rd_errors, fetch_beat) is not None:
            job.status = ST_ERR_FETCH
            tag = 0
        else:
            desc = Descriptor.unpack(self.mem.read(desc_addr, DESC_BYTES))
            job.desc = desc
            tag = desc.tag
            if self.rejects(desc):
                job.status = ST_ERR_DESC
            else:
                job.result = run_job(desc, self.mem, self.rd_errors, self.wr_errors,
                                     self.detect, self.addr_w)
                job.status = job.result.status
                written = job.result.re_count * desc.llr_bytes_per_re()
                if written:
                    job.writes.append((desc.llr, written))

        result = job.result
        completion = Completion(slot=slot, tag=tag, status=job.status, index=index,
                                phase=self.phase,
                                re_count=result.re_count if result else 0,
                                fail_prb=result.fail_prb if result and result.status == ST_ERR_RD else 0,
                                job=job)
        job.completion = completion
        job.before_post = {name: getattr(self, name) for name in self.POST_STATE}
        cpl_addr = (self.cpl_base + slot * CPL_BYTES) & mask
        window = _first_error(self.wr_errors, cpl_addr & ~(BEAT_BYTES - 1))
        if window is not None:
            self.halted = True
            self.fault = True
            self.fault_info = FAULT_CPL_WRITE | (slot << 8) | (RESP_CODES[window.resp] << 16)
            self.fault_addr = cpl_addr
            self.irq_status |= IRQ_FAULT
            self._overlapped_start()
            return
        image = completion.pack()
        self.mem.write(cpl_addr, image[:12])
        self.mem.write(cpl_addr + 12, image[12:], known=False)
        job.writes.append((cpl_addr, CPL_BYTES))
        job.posted = True
        self.posted.append(completion)
        self.cpl_head = (slot + 1) % self.cpl_size
        if self.cpl_head == 0:
            self.phase ^= 1
        self.job_count += 1
        self.irq_status |= IRQ_CPL
        self.irq_cpl_known = False
