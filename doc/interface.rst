Grenaa-SIC interface specification
==================================

Grenaa-SIC is driven entirely through memory. Firmware writes 64-byte job
descriptors into a ring in shared SRAM and moves the ring's tail register
(the doorbell). The block fetches each descriptor over its AXI4 master,
reads the slot's samples and channel matrices, writes one byte per LLR
back to memory and then writes a 16-byte completion entry into a second
ring. Firmware learns about completions from the completion head register
or from the interrupt. The registers sit behind an AXI4-Lite slave.

Everything here is seen at the ports, in the registers or in memory, and
the testbench and the transaction model are written from it. The word
lengths and roundings behind each LLR value are in the numerics
specification. The document describes release 1.2, the RTL it ships
with. The second pass with soft-symbol cancellation (op SOFT) came in
release 1.1 and is described in section Op SOFT, whose subsections
Release 1.1 and Release 1.0.1 say what the RTL of those releases does
with the same descriptors.

Ports and parameters
--------------------

.. list-table:: Parameters of gsic_top
   :header-rows: 1
   :widths: 20 12 68

   * - Parameter
     - Default
     - Meaning
   * - NUM_ANT
     - 64
     - Antenna lanes of the array: 16, 32 or 64. The rated build has 64.
   * - MAX_LAYERS
     - 16
     - Largest layer count: 4, 8 or 16. The rated build has 16.
   * - AXI_ADDR_W
     - 40
     - Width of the AXI4 master's addresses, 33 to 63. Every byte address
       the block forms wraps modulo 2\ :sup:`AXI_ADDR_W`.

The rated build uses the defaults, and any other pair of the values above
is a legal reduced build. A value of NUM_ANT or MAX_LAYERS outside
the lists above stops elaboration, and an AXI_ADDR_W outside 33 to 63 is
not checked. Firmware reads the size of the build it
drives from the CAPS register, and a descriptor that asks for more antennas
or layers than the build has is rejected with ERR_DESC (section
Descriptor).

.. list-table:: Ports of gsic_top
   :header-rows: 1
   :widths: 24 8 14 54

   * - Port
     - Dir
     - Width
     - Function
   * - clk
     - in
     - 1
     - The only clock. Every port is synchronous to its rising edge.
   * - rst_n
     - in
     - 1
     - Synchronous active-low reset, and ARESETn of both AXI ports.
   * - s_axil_aw*, s_axil_w*, s_axil_b*
     - 
     - 
     - AXI4-Lite write channels: awvalid, awready, awaddr (12), awprot (3),
       wvalid, wready, wdata (32), wstrb (4), bvalid, bready, bresp (2).
   * - s_axil_ar*, s_axil_r*
     - 
     - 
     - AXI4-Lite read channels: arvalid, arready, araddr (12), arprot (3),
       rvalid, rready, rdata (32), rresp (2).
   * - m_axi_ar*
     - out
     - 
     - AXI4 read address: arvalid, arready (in), arid (4), araddr
       (AXI_ADDR_W), arlen (8), arsize (3), arburst (2), arcache (4),
       arprot (3).
   * - m_axi_r*
     - in
     - 
     - AXI4 read data: rvalid, rready (out), rid (4), rdata (1024),
       rresp (2), rlast.
   * - m_axi_aw*
     - out
     - 
     - AXI4 write address: awvalid, awready (in), awid (4), awaddr
       (AXI_ADDR_W), awlen (8), awsize (3), awburst (2), awcache (4),
       awprot (3).
   * - m_axi_w*
     - out
     - 
     - AXI4 write data: wvalid, wready (in), wdata (1024), wstrb (128),
       wlast.
   * - m_axi_b*
     - in
     - 
     - AXI4 write response: bvalid, bready (out), bid (4), bresp (2).
   * - irq
     - out
     - 1
     - Interrupt, active high, a level.

The register slave ignores s_axil_awprot, s_axil_arprot and bits 1:0 of
both addresses, and answers every access with OKAY. The master ignores
m_axi_rid, m_axi_bid and m_axi_rlast, because it uses one ID and counts
beats from its own ARLEN. An RRESP or BRESP of SLVERR or DECERR is an
error, and OKAY and EXOKAY are both success.

Clock and reset
---------------

The block has one clock and one reset, so no part of it is ever reset
alone. rst_n is sampled on the rising edge of clk and is the ARESETn of
the AXI4-Lite slave and of the AXI4 master, so the interconnect and the
memory are reset together with the block. While rst_n is low every valid
and ready output of both AXI ports is low, so no port accepts or starts a
transfer, and irq is low. The register slave accepts an access in the
first cycle after rst_n rises, on any channel (AW and W together, or AR),
and the access behaves as it would at any later time.

A reset returns every register to the reset value in the register map,
which leaves the queue disabled with every ring index at 0 and the
completion phase at 1. The rings in memory are not touched. Every
outstanding AXI transaction is abandoned, and the block never accepts an R
beat or B response of a transaction issued before the reset. A job cut by
the reset posts no completion and may have written any part of its LLR
stream. Firmware restarts by programming the rings as after power-on,
zeroing the completion ring and enabling the queue.

Register map
------------

The registers are 32 bits wide in a 4 KB space. Unmapped offsets read 0
and ignore writes. Byte strobes are honoured on RW registers, on the W1C
bits of IRQ_STATUS and on CTRL.QRESET, so a byte whose strobe is low is
not changed. Writes to RO registers are ignored. Reads have no side
effects. A write takes effect in the cycle after the later of its AW and
W handshakes, and every rule of this document that names a write counts
from that cycle. A write has taken effect by the time its B response is
given, so a read whose AR handshake follows that B handshake returns the
new value.
A read and a write that are in flight together may be served in either
order. The base and size registers may only be changed while CTRL.ENABLE
is 0 and STATUS.IDLE is 1. Otherwise the outcome is undefined and the
block does not check it.

.. list-table::
   :header-rows: 1
   :widths: 9 18 9 16 48

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x47534943
     - "GSIC"
   * - 0x004
     - VERSION
     - RO
     - 0x00010200
     - Interface version, release 1.2
   * - 0x008
     - CTRL
     - RW
     - 0
     - Queue enable and queue reset
   * - 0x00C
     - STATUS
     - RO
     - 0x2
     - Busy, idle, halted and fault state
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - Interrupt causes
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - Interrupt enables, same bits as IRQ_STATUS
   * - 0x018
     - RD_LEAD
     - RW
     - 160
     - Read lead in cycles, bits 15:0
   * - 0x01C
     - CAPS
     - RO
     - 0x00011040
     - NUM_ANT, MAX_LAYERS and SOFT (0x00010410 at 16 x 4 and
       0x00010820 at 32 x 8)
   * - 0x020
     - DESC_BASE_LO
     - RW
     - 0
     - Descriptor ring address bits 31:6, bits 5:0 read 0
   * - 0x024
     - DESC_BASE_HI
     - RW
     - 0
     - Descriptor ring address bits AXI_ADDR_W-1:32
   * - 0x028
     - DESC_SIZE
     - RW
     - 256
     - Descriptor ring entries, bits 8:0
   * - 0x02C
     - DESC_TAIL
     - RW
     - 0
     - Doorbell, the producer index, bits 7:0
   * - 0x030
     - DESC_HEAD
     - RO
     - 0
     - Next descriptor to start as a job, bits 7:0
   * - 0x040
     - CPL_BASE_LO
     - RW
     - 0
     - Completion ring address bits 31:4, bits 3:0 read 0
   * - 0x044
     - CPL_BASE_HI
     - RW
     - 0
     - Completion ring address bits AXI_ADDR_W-1:32
   * - 0x048
     - CPL_SIZE
     - RW
     - 256
     - Completion ring entries, bits 8:0
   * - 0x04C
     - CPL_HEAD
     - RO
     - 0
     - Next completion slot the block writes, bits 7:0
   * - 0x050
     - CPL_TAIL
     - RW
     - 0
     - Firmware's consumer index, bits 7:0
   * - 0x060
     - FAULT_INFO
     - RO
     - 0
     - Cause, slot and response of a failed completion write
   * - 0x064
     - FAULT_ADDR_LO
     - RO
     - 0
     - Address bits 31:0 of the failed completion write
   * - 0x068
     - FAULT_ADDR_HI
     - RO
     - 0
     - Address bits AXI_ADDR_W-1:32 of the failed completion write
   * - 0x070
     - JOB_COUNT
     - RO
     - 0
     - Completions posted since reset or queue reset, wraps at 2\ :sup:`32`
   * - 0x074
     - BUSY_CYCLES
     - RO
     - 0
     - Cycles with STATUS.BUSY set, saturates at 2\ :sup:`32` - 1,
       cleared only by rst_n

Unused bits of every register read 0.

.. list-table:: Register fields
   :header-rows: 1
   :widths: 18 8 9 65

   * - Field
     - Bits
     - Access
     - Meaning
   * - VERSION.PATCH
     - 7:0
     - RO
     - Patch release number, 0.
   * - VERSION.MINOR
     - 15:8
     - RO
     - Minor release number, 2.
   * - VERSION.MAJOR
     - 31:16
     - RO
     - Major release number, 1.
   * - CAPS.NUM_ANT
     - 7:0
     - RO
     - The build's NUM_ANT, the largest ant a descriptor may ask for.
   * - CAPS.MAX_LAYERS
     - 15:8
     - RO
     - The build's MAX_LAYERS, the largest layers a descriptor may ask for.
   * - CAPS.SOFT
     - 16
     - RO
     - 1 when the build runs op SOFT, which is every build.
   * - CTRL.ENABLE
     - 0
     - RW
     - Jobs start and descriptors are fetched only while this bit is 1.
   * - CTRL.QRESET
     - 1
     - W1S
     - Writing 1 starts a queue reset. It reads 1 until the queue reset has
       finished. Writing 0 has no effect.
   * - STATUS.BUSY
     - 0
     - RO
     - A job, a descriptor fetch or a completion write is in progress.
   * - STATUS.IDLE
     - 1
     - RO
     - BUSY is 0, no AXI transaction is outstanding, no queue reset is
       running, and no job can start (ENABLE is 0, the queue is halted, no
       descriptor is pending, or no completion slot is free). A job that
       ends while the queue is halted is never posted and does not count as
       busy, so STATUS reads 0xE on a halted queue once nothing is in flight,
       with or without descriptors pending.
   * - STATUS.HALTED
     - 2
     - RO
     - A completion write failed and the queue is halted until a queue
       reset.
   * - STATUS.FAULT
     - 3
     - RO
     - FAULT_INFO and FAULT_ADDR hold a fault.
   * - IRQ_STATUS.CPL
     - 0
     - W1C
     - Set when a completion is posted.
   * - IRQ_STATUS.FAULT
     - 1
     - W1C
     - Set when a completion write fails and the queue halts.
   * - IRQ_STATUS.IDLE
     - 2
     - W1C
     - Set when a queue reset finishes.
   * - FAULT_INFO.CAUSE
     - 3:0
     - RO
     - 1 for a completion write error, 0 for no fault.
   * - FAULT_INFO.SLOT
     - 15:8
     - RO
     - The completion slot whose write failed.
   * - FAULT_INFO.BRESP
     - 17:16
     - RO
     - The BRESP of the failed write (2 SLVERR, 3 DECERR).

A write of DESC_SIZE or CPL_SIZE is ignored, and the register keeps its
value, when bits 8:0 of the merged word lie outside 2 to 256. The merged
word is the old value with the strobed bytes replaced, so with DESC_SIZE
at 2 a write of 0x100 with only strobe 1 set gives 0x102 and is ignored.
A size is therefore always valid. An index register written with a value
at or above its ring's size gives an undefined result.

irq is high while IRQ_STATUS & IRQ_ENABLE is nonzero. It rises at most
one cycle after the status bit is set and falls at most one cycle after
the write that clears the bit or its enable.

Rings and job flow
------------------

The descriptor ring holds DESC_SIZE entries of 64 bytes from the
descriptor base, and entry i is at base + 64 i. Descriptors pending are
(DESC_TAIL - DESC_HEAD) mod DESC_SIZE, so firmware can post at most
DESC_SIZE - 1 at once. The completion ring holds CPL_SIZE entries of 16
bytes from the completion base, with slot s at base + 16 s, and at most
CPL_SIZE - 1 of them can be unread.

While ENABLE is 1 the block fetches pending descriptors in ring order and
validates each one as it arrives. It holds at most two, the current job
and one prefetched, and never reads a descriptor at or past DESC_TAIL. A
job starts only when ENABLE is 1, the queue is not halted, it is the
oldest descriptor, and a completion slot is free, that is when

    (CPL_HEAD + reserved + 1) mod CPL_SIZE != CPL_TAIL

where reserved is the number of started jobs that have not yet posted
their completion. At a job start it is 0 or 1, and it is 1 when the
previous job's completion write is still outstanding, because the next job
may start before that write's response. Starting a job reserves the slot
and advances DESC_HEAD. Jobs run one at a time in ring order, and
completions are posted in ring order whatever their status. A rejected
descriptor or a failed fetch also waits for its turn and a free slot, and
then completes at once.

A valid job's first read burst is issued within 32 cycles of its start.
The job reads its channel matrices and samples, writes its LLR stream and
ends when every read has returned and every LLR write has its response.
The block then writes the completion entry into slot CPL_HEAD.
Only after that write's OKAY response does CPL_HEAD advance, IRQ_STATUS.CPL
get set and JOB_COUNT increase, within two cycles of that response, so an
entry that firmware can see is already in memory.

The first pass through the completion ring writes phase 1, the next pass
phase 0, and so on, because the phase flips each time CPL_HEAD wraps to 0.
Firmware zeroes the ring before it enables the queue, so an entry whose
phase is the expected one is new.

A descriptor slot may be rewritten once DESC_HEAD has moved past it. An
LLR buffer may be reused once its job's completion has been read.

Descriptor
----------

A descriptor is 64 bytes, little-endian. Bit n below is bit n of the
512-bit number whose byte 0 is at the descriptor's address.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Rule (a violation gives ERR_DESC)
   * - 3:0
     - op
     - 0 SIC, 1 MMSE. Release 1.1 adds 2 SOFT (section Op SOFT).
   * - 7:4
     - reserved
     - 0
   * - 15:8
     - ant
     - 16, 32 or 64, and at most CAPS.NUM_ANT.
   * - 23:16
     - layers
     - 1 to 16, and at most CAPS.MAX_LAYERS.
   * - 31:24
     - nsym
     - 1 to 14 data symbols.
   * - 40:32
     - prb_first
     - prb_first + prb_count at most 273.
   * - 47:41
     - reserved
     - 0
   * - 56:48
     - prb_count
     - 1 to 273.
   * - 63:57
     - reserved
     - 0
   * - 95:64
     - qam
     - Two bits per layer, layer l at bits 64+2l+1:64+2l (0 QPSK, 1 16-QAM,
       2 64-QAM, 3 256-QAM). The codes of layers at or above layers must be
       0.
   * - 127:96
     - sigma2
     - Noise variance, unsigned, LSB 2\ :sup:`-30` (the squared units of a
       Q1.15 sample). Must be nonzero.
   * - 191:128
     - y
     - Byte address of the samples. A multiple of 128, with bits at and
       above AXI_ADDR_W zero.
   * - 223:192
     - y_stride
     - Bytes between data symbols. A multiple of 128.
   * - 287:224
     - h
     - Byte address of the channel matrices, with the rule of y.
   * - 319:288
     - h_stride
     - Bytes between the matrices of consecutive PRBs. A multiple of 128.
   * - 383:320
     - llr
     - Byte address of the LLR stream, with the rule of y.
   * - 415:384
     - tag
     - Any value. Copied into the completion entry.
   * - 511:416
     - reserved
     - 0. Release 1.1 puts the SOFT fields prior and prior_exp in bits
       482:416 (section Op SOFT).

Every rule is checked and the order of the checks does not matter. In
the rated build the CAPS limits add nothing. A reduced build rejects an
ant or a layer count above its own, so at 16 x 4 an ant of 32 or 64, or
layers of 5 to 16, is rejected. A descriptor that breaks any rule completes with ERR_DESC, its
tag, an RE count of 0 and no access to y, H or the LLR buffer. The block
does not check that a buffer fits in memory or that buffers do not
overlap. A stride of 0 is legal.

Completion entry
----------------

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Contents
   * - 31:0
     - tag
     - The descriptor's tag, 0 for ERR_FETCH.
   * - 35:32
     - status
     - Status code below.
   * - 39:36
     - reserved
     - 0
   * - 47:40
     - index
     - Ring index of the descriptor.
   * - 48
     - phase
     - 1 on the first pass through the ring, then alternating.
   * - 63:49
     - reserved
     - 0
   * - 79:64
     - re_count
     - REs whose LLRs were written. That is the full count for OK and
       ERR_WR, the REs before the cut for ERR_RD, and 0 for ERR_DESC and
       ERR_FETCH.
   * - 88:80
     - fail_prb
     - The absolute PRB index of the cut for ERR_RD, otherwise 0.
   * - 95:89
     - reserved
     - 0
   * - 127:96
     - cycles
     - Cycles from the job's start to its end, when every read has
       returned and every LLR write has its response (the last LLR write
       response in a job without errors), saturating at
       2\ :sup:`32` - 1. ERR_DESC and ERR_FETCH report 0.

.. list-table:: Status codes
   :header-rows: 1
   :widths: 8 16 76

   * - Code
     - Name
     - Meaning
   * - 0
     - OK
     - Every LLR of the job was written with OKAY responses.
   * - 1
     - ERR_DESC
     - The descriptor broke a rule. Nothing was read or written.
   * - 2
     - ERR_FETCH
     - The descriptor read returned SLVERR or DECERR. Nothing else was read
       or written.
   * - 3
     - ERR_RD
     - A y or H read (or, in release 1.1, a prior read) returned an error.
       LLRs were written for exactly the REs before the cut. Reported even
       when a write also failed.
   * - 4
     - ERR_WR
     - At least one LLR write returned an error. The job ran to its end.

Firmware sequence
-----------------

The block has one queue, so the q of the requirements' calls only names
the block. Bring-up zeroes the completion ring, programs both rings and
enables the queue. The register header gsic_regs.h gives the names used
here. desc_ring and cpl_ring point to the two rings, and desc_bus and
cpl_bus are their addresses as the block sees them.

.. code-block:: c

   memset(cpl_ring, 0, 256 * GSIC_CPL_BYTES);
   wr(GSIC_REG_DESC_BASE_LO, (uint32_t)desc_bus);
   wr(GSIC_REG_DESC_BASE_HI, (uint32_t)(desc_bus >> 32));
   wr(GSIC_REG_DESC_SIZE, 256);
   wr(GSIC_REG_CPL_BASE_LO, (uint32_t)cpl_bus);
   wr(GSIC_REG_CPL_BASE_HI, (uint32_t)(cpl_bus >> 32));
   wr(GSIC_REG_CPL_SIZE, 256);
   wr(GSIC_REG_IRQ_ENABLE, GSIC_IRQ_CPL | GSIC_IRQ_FAULT);
   wr(GSIC_REG_CTRL, GSIC_CTRL_ENABLE);
   tail = 0; head = 0; phase = 1;

A submit fills the next descriptor, and the doorbell publishes every
descriptor filled so far. A poll takes entries while their phase is the
expected one and hands the slots back through CPL_TAIL.

.. code-block:: c

   void gsic_submit(const struct gsic_desc *d) {
       desc_ring[tail] = *d;
       tail = (tail + 1) % 256;
   }

   void gsic_doorbell(void) {
       wr(GSIC_REG_DESC_TAIL, tail);
   }

   int gsic_poll(struct gsic_cpl *out) {
       const volatile struct gsic_cpl *c = &cpl_ring[head];
       if ((c->phase & GSIC_CPL_PHASE_MASK) != phase)
           return 0;
       *out = *c;
       head = (head + 1) % 256;
       if (head == 0)
           phase ^= 1;
       wr(GSIC_REG_CPL_TAIL, head);
       return 1;
   }

The three calls of the requirements then look as follows, with the
descriptor ring fetched in order and the completions posted in order:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Submitted
     - Completion
   * - SIC, ant 64, layers 16, prb_first 0, prb_count 51, nsym 12, every
       layer 16-QAM, sigma2 0.01 (code 10,737,418), y 0x200000,
       h 0x600000, llr 0x800000, tag 7
     - tag 7, OK, index 0, phase 1, re_count 7344, and 470,016 LLR bytes
       from 0x800000
   * - MMSE, ant 64, layers 4, prb_count 273, nsym 12, modulations 256-QAM,
       256-QAM, 64-QAM, QPSK
     - OK, index 1, re_count 39,312, and 943,488 LLR bytes
   * - SIC, ant 48
     - ERR_DESC, index 2, re_count 0, no memory access

The third descriptor is rejected when it is fetched, which may be while
the second job runs, but its completion still comes after the second
one's. With a completion ring of two slots (one unread entry at a time)
the second job starts only after firmware has read the first entry, and
the rejected one only after firmware has read the second.

Memory formats
--------------

Samples and channel entries are 32-bit words holding one complex Q1.15
value, I in bits 15:0 and Q in bits 31:16, both two's complement. A word
of 0x8000_4000 is 0.5 - 1.0j.

The samples of RE (data symbol t, subcarrier k) are at

    y + t * y_stride + k * ant * 4

with k = 12 p + s for absolute PRB p and s = 0 to 11. The RE holds ant
words, antenna a at byte offset 4a. At 64 antennas an RE is 256 bytes,
two bus beats, and at 16 antennas a beat holds two REs. For example the
RE of PRB 5, subcarrier 3 and data symbol 2 at 64 antennas is at
y + 2 y_stride + 63 * 256.

The channel matrix of absolute PRB p is at h + p * h_stride, column-major:
layer l starts at byte offset l * ant * 4 and holds antenna a at 4a. Only
the first layers columns are read, so a matrix stored with 16 columns can
serve a job with fewer layers.

A job's REs are numbered in job order, PRB ascending, then data symbol,
then subcarrier:

    r = ((p - prb_first) * nsym + t) * 12 + s

and a full job has 12 * nsym * prb_count REs.

The LLR stream is one contiguous run of bytes from llr. It takes the REs
in job order, within an RE the layers in ascending index order (never the
detection order), and within a layer the Qm bits of its symbol in 3GPP
order, b0 first, with Qm of 2, 4, 6 or 8 for codes 0 to 3. A job that
writes R REs writes exactly R * sum over layers of Qm bytes, and a full
job writes 12 * nsym * prb_count times that sum. Each LLR is a signed
byte saturated to plus or minus 127, so 0x80 never appears. Positive
means bit 0 is more likely. The scale of an LLR code is given in the
numerics specification, section Demapping (gsic_llr).

Example: a 4-layer job with modulations 256-QAM, 64-QAM, 16-QAM and QPSK
writes 8 + 6 + 4 + 2 = 20 bytes per RE. RE r starts at llr + 20 r, its
layer 0 bits b0 to b7 take bytes 0 to 7, layer 1 bytes 8 to 13, layer 2
bytes 14 to 17 and layer 3 bytes 18 and 19.

The AXI4 master
---------------

All reads use ARID 0 and all writes AWID 0, so responses return in issue
order. Every burst is INCR with a size of 128 bytes (ARSIZE and AWSIZE 7),
1 to 4 beats long (ARLEN and AWLEN 0 to 3), with ARCACHE and AWCACHE 0011
and ARPROT and AWPROT 000. No burst crosses a 4 KB boundary.

Reads
~~~~~

A job reads chunks, each the H of one PRB (its first layers columns,
rounded up to whole beats) or the y of one PRB in one data symbol (12 REs,
12 * ant * 4 bytes). Every chunk starts on a beat. It is cut into bursts
that each take min(4, the beats left in the chunk, the beats left before
the next 4 KB boundary) beats, so the block reads exactly the beats of its
chunks and nothing past a chunk's end. A descriptor fetch reads the one
beat that contains the descriptor.

At most 16 read bursts are outstanding, counted from the AR handshake to
the last R beat. The H reads of a job's PRB i+1 are issued before any y
read of PRB i+1. The y reads follow job order.

RREADY is high whenever the block has room for the beat. It can be low
only while the array stalls, and then for at most the read lead window
below less the 24 beats of the block's y landing FIFO. The memory must
hold those beats, and the block always takes them once the array moves
again, so the order of reads cannot deadlock.

There is one exception. At 16 antennas an H beat carries two channel
columns, and the H bank takes one column a cycle. When the second column
of such a beat is used, that column is written in the cycle after the beat
is taken, and RREADY is low in that cycle if the beat presented then is
another H beat. The hold does not apply to a beat of any other kind. A
descriptor, prior or estimate beat is taken in that cycle, and a y beat
waits only for room in the landing FIFO. A second write port on every H bank would remove
this cycle, and it is not worth its area because 16-antenna jobs carry a
quarter of the y traffic of the rated 64-antenna modes.

Read lead
~~~~~~~~~

RD_LEAD sets how far ahead of the array the y reads run, in cycles of
array work. With L layers and b beats per RE (ant / 32, so 0.5 at 16
antennas), gsic_rd keeps at most

    W = min(b * floor(RD_LEAD / L), 64) beats

of y requested but not yet consumed. One burst may always be issued while
less than one RE of y is requested but not yet consumed, even past W. At
64 antennas a burst cut at a 4 KB boundary can end halfway through an RE,
and that RE is consumed only after its second beat has been read, so up
to 5 beats can then be requested but not consumed. With the default of
160 cycles at 64 antennas W is 64 beats at 4 layers, 40 at 8 and 20 at
16. A lead of at least the memory's read latency plus its backpressure
keeps the array fed. A larger lead lets more R beats wait when the array
stalls. The value is taken when a job starts and holds for that job.

Writes
~~~~~~

A job's LLR stream is written in address order in bursts of 1 to 4 beats
that never cross 4 KB. Every beat of the stream is written exactly once.
Each beat has all 128 strobes set except the job's last, whose strobes
cover only the stream's bytes in it. At most 8 write bursts are
outstanding, counted from the AW handshake to the B response.

The completion entry is written only after every LLR write of the job has
its B response, as a 1-beat burst whose AWADDR is the entry's own
(16-byte aligned) address and whose WSTRB has exactly the entry's 16 byte
lanes set. A memory must therefore take the written bytes from WSTRB.

The next job may start as soon as the previous job has ended, so its
first reads can overlap the previous completion write. Descriptor fetches
can overlap a running job.

Rated modes
-----------

Each rated mode must finish a slot of 12 data symbols within 192,000
cycles, which is 0.5 ms at 384 MHz. The figure is the cycles field of the
job's completion, which runs from the job's start to its last LLR write
response. It must hold with a memory whose first read beat can come 100
cycles after the AR handshake and which holds every ready and valid of
both directions low in a random 20% of cycles.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - ant
     - layers
     - prb_count
     - Example job
   * - 64
     - 16
     - 51
     - SIC, every layer 16-QAM
   * - 64
     - 8
     - 106
     - SIC, every layer 64-QAM
   * - 64
     - 4
     - 273
     - SIC or MMSE, QPSK

The limit applies to either op and every mix of modulations in a rated
mode. The test plan runs each example job, and MMSE jobs of the other two
modes beside them.

Errors
------

Read errors
~~~~~~~~~~~

A read beat answered with SLVERR or DECERR sets a cut, the index of the
first RE whose LLRs will not be written:

* an error on any beat of a PRB's H cuts at the first RE of that PRB;
* an error on a y beat cuts at the first RE that the beat holds (the RE
  itself at 64 antennas, where an RE takes two beats, and the lower of its
  two REs at 16 antennas).

The lowest cut so far wins. An H error on PRB p+1 is usually seen before
the y reads of PRB p have finished, so a later y error in PRB p lowers
the cut. The block issues no further read at or past the cut once the
error beat has been taken. Reads already chosen for issue at that moment,
at most two bursts whose ARVALID rises within two cycles of the error
beat's handshake, still go out, and their data is dropped. The block drops
any data at or past the cut, writes LLRs for exactly the REs before it
and ends the job when every outstanding read has returned and every write
has its response. The completion has ERR_RD, re_count equal to the cut and
fail_prb the absolute PRB of the cut RE.

Example: a 64-antenna job with prb_first 10 and nsym 12 gets an SLVERR on
the H of PRB 13, which cuts at RE 432, and then an SLVERR on the second
beat of subcarrier 7 in data symbol 9 of PRB 12. The cut falls to
RE (2 * 12 + 9) * 12 + 7 = 403, the completion has ERR_RD, re_count 403
and fail_prb 12, and the LLR bytes of REs 0 to 402 are written.

Write errors
~~~~~~~~~~~~

An LLR write answered with an error does not stop the job. It runs to its
end, writes every other beat and completes with ERR_WR and the full RE
count, or with ERR_RD if it also had a read error. What lands in memory
for a failed burst is up to the memory.

Descriptor fetch errors
~~~~~~~~~~~~~~~~~~~~~~~

A descriptor fetch answered with an error becomes a job that completes at
its turn in ring order with ERR_FETCH, tag 0 and RE count 0, and the ring
advances past it.

Completion write errors
~~~~~~~~~~~~~~~~~~~~~~~

A completion write answered with an error halts the queue. CPL_HEAD does
not advance, and within two cycles of the response STATUS.HALTED and
STATUS.FAULT are set, FAULT_INFO receives cause 1, the slot and the BRESP,
FAULT_ADDR receives the entry's address, and IRQ_STATUS.FAULT is set.
While the queue is halted no job starts and no completion is written. A
job that started while the failed write was outstanding is never posted.
It may have written any part of its LLR stream, and the queue reset
discards it with the waiting descriptors.
Firmware recovers by reading FAULT_INFO and FAULT_ADDR, writing
CTRL.QRESET, waiting for IRQ_STATUS.IDLE or STATUS.IDLE, zeroing the
completion ring and posting the descriptors again from ring index 0.

Queue reset
-----------

Writing 1 to CTRL.QRESET starts a queue reset. The block stops issuing new
reads and writes at once, two cycles after the later of the CTRL write's
AW and W handshakes, and finishes the W data of the write bursts it has
already issued.
A burst whose valid rose by then completes its handshake as AXI4
requires and counts as already issued. Each of their beats carries exactly the bytes and
strobes it would have carried without the reset (section Writes), so a
burst issued before the reset writes the whole of its data. The block
then takes every outstanding R beat and B response and clears its
pipeline. Only when nothing is left outstanding, the B response of every
burst it issued included, and within two cycles of the last response:

* the running job, the prefetched descriptor and every waiting descriptor
  are discarded without a completion;
* DESC_HEAD, DESC_TAIL, CPL_HEAD and CPL_TAIL become 0 and the next entry
  written has phase 1;
* HALTED and FAULT clear, FAULT_INFO and FAULT_ADDR become 0 and JOB_COUNT
  becomes 0;
* CTRL.QRESET reads 0 and IRQ_STATUS.IDLE is set.

Everything else keeps its value, CTRL.ENABLE, the bases and sizes,
IRQ_ENABLE, RD_LEAD and BUSY_CYCLES included. A discarded job may have
written part of its LLR stream, and a completion write that was
outstanding when the reset began may have landed in memory although it
was never posted. Firmware must therefore zero the completion ring after
the queue reset and before the next doorbell.

Requests that meet
------------------

The table gives the outcome wherever two requests meet on one register or
resource. Where it says the order is free, either outcome may happen and
firmware must not depend on it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - A DESC_TAIL write in the cycle a descriptor fetch is issued
     - The fetch uses the old tail. The new tail is seen the next cycle,
       and no descriptor is lost.
   * - A CPL_TAIL write in the cycle a completion is posted
     - Both take effect. A slot freed by the write can be used by a job
       start from the next cycle.
   * - A register read in the cycle the register changes (for example
       CPL_HEAD as a completion is posted)
     - The order is free, and the read returns the old or the new value.
       An entry that CPL_HEAD shows is always in memory.
   * - A W1C write to IRQ_STATUS in the cycle the block sets the same bit
     - The set wins and the bit stays 1.
   * - CTRL.ENABLE written 0 while a job runs
     - The job runs to its end and posts its completion. No job start is
       decided after the cycle in which the write takes effect (next row),
       and no new fetch is issued while ENABLE is 0. A fetch already issued
       completes and its descriptor waits, prefetched, until ENABLE is 1.
   * - A job start decided in the cycle in which a CTRL write of ENABLE 0
       takes effect
     - The job starts. DESC_HEAD advances in the cycle in which ENABLE
       reads 0, and the job's reads can follow the write's B response.
   * - A rejected descriptor (or a failed fetch) behind a running job
     - It waits as the prefetched descriptor and completes with ERR_DESC
       (ERR_FETCH) right after the running job's completion, when a slot is
       free, in ring order. It never overtakes the running job.
   * - A job waiting for a completion slot while firmware reads entries
     - It starts once a CPL_TAIL write frees a slot, counting the slot a
       job in flight has reserved. No unread entry is ever overwritten.
   * - CTRL.QRESET written while a completion write is outstanding
     - The queue reset waits for the response. The entry is not posted and
       a failing response does not halt the queue or set FAULT.
   * - CTRL.QRESET written while a queue reset runs
     - No effect.
   * - Any register write during a queue reset
     - Accepted, except DESC_TAIL and CPL_TAIL, which are ignored while
       QRESET reads 1. An ENABLE of 1 takes effect when the reset finishes.
   * - A DESC_TAIL write while the queue is halted
     - Recorded, but nothing starts. The following queue reset zeroes it.
   * - A read error and a write error in one job
     - ERR_RD.
   * - Read errors on H of PRB p+1 and on y of PRB p, in either order
     - The lower cut wins, here the y error.
   * - Base or size writes while ENABLE is 1 or IDLE is 0
     - Undefined, and not checked.
   * - A completion write fails while the next job runs
     - The running job is never posted, as in Completion write errors.
   * - A DESC_TAIL or CPL_TAIL write in the first cycle after a queue reset
       ends (QRESET reads 0)
     - Accepted and applied as at any other time.
   * - CTRL written with ENABLE 0 and QRESET 1 in one write
     - Both take effect. The queue reset runs and ENABLE reads 0 after it.
   * - A descriptor fetch and the reads of a running job
     - They share the 16 outstanding read bursts, and the order in which
       they are issued is free.
   * - The completion write of a job and the LLR writes of the next job
     - They share the 8 outstanding write bursts, and the order in which
       they are issued is free.
   * - A CPL_TAIL write that hands back an entry whose completion write
       still waits for its response (a memory may show the entry before
       the response)
     - Accepted. The entry is posted when the response comes.
   * - A CPL_TAIL write that moves the tail past CPL_HEAD beyond such an
       entry, or a DESC_TAIL write that moves the tail back over posted
       descriptors
     - Undefined, and not checked.
   * - An LLR buffer that overlaps its own job's y or H, either ring, or
       another job's buffers
     - The order of the reads and writes on the shared bytes is free, so
       the data read and the final contents are undefined. The block does
       not check it.
   * - rst_n asserted during any traffic
     - Everything is abandoned, as in Clock and reset. The memory must be
       reset with it.
   * - Firmware rewrites a pending descriptor (between DESC_HEAD and
       DESC_TAIL)
     - The order is free, because the block may already hold the old
       copy.

Op SOFT
-------

Release 1.1 adds a second pass with soft-symbol cancellation. After the
LDPC decoder has run on a job's LLRs, firmware can post the same slot
again with op SOFT and the address of the decoder's output LLRs, the
priors. The block reads H and y again. For every PRB it estimates how
much each layer's priors still leave unknown, builds an MMSE filter for
the interference that the priors leave, cancels the interference of the
other layers with soft symbols formed from the priors and writes new LLRs
in the format of section Memory formats. The estimate of a layer cancels
the other layers only, so its LLRs are extrinsic, apart from the rounding
of the layer's own soft symbol, which enters through the sum ztilde and
leaves through the correction and can move the estimate by a few steps
of its grid (numerics specification, section Estimate and correction). No
state is kept between jobs. The
numerics specification, section Second pass with soft-symbol cancellation
(op SOFT), gives the arithmetic. All-zero priors give exactly the LLR
bytes of the MMSE op with the same descriptor fields.

Release 1.2 builds each PRB's filter from the priors' variances, read
per PRB by the estimate read, where release 1.1 kept the MMSE op's
filter. The descriptor, the prior stream, its errors and the rules of
release 1.1 are unchanged. Subsection Release 1.1 says what differs, and
subsection Release 1.0.1 what the RTL of that release does with the same
descriptors.

Descriptor fields
~~~~~~~~~~~~~~~~~

A SOFT descriptor uses every field of section Descriptor with the meaning
and rules of the MMSE op, and two fields in bits that are reserved in
release 1.0.1:

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Rule (a violation gives ERR_DESC)
   * - 3:0
     - op
     - 2 SOFT.
   * - 479:416
     - prior
     - Byte address of the prior stream. With op SOFT it must be nonzero,
       a multiple of 128, and have the bits at and above AXI_ADDR_W zero.
       With op SIC or MMSE it must be zero.
   * - 482:480
     - prior_exp
     - Two's complement, -4 to 3, every value legal. A prior code c stands
       for c * 2\ :sup:`prior_exp` / 4 natural-log units. With op SIC or
       MMSE it must be zero.
   * - 511:483
     - reserved
     - 0

So release 1.1 adds these ERR_DESC rules to those of section Descriptor:

* op SOFT with a prior of zero;
* op SOFT with a prior that is not a multiple of 128 or has a bit at or
  above AXI_ADDR_W set;
* op SIC or MMSE with a nonzero prior or prior_exp, because bits 482:416
  stay reserved for them;
* any op with a nonzero bit in 511:483.

An op of 3 to 15 stays ERR_DESC, as in release 1.0.1, whatever bits
482:416 hold.

The zero address is refused so that a descriptor copied from a first-pass
job without its prior field fails at once instead of reading memory at 0.
As for the other buffers, the block does not check that the prior stream
fits in memory. A rejected SOFT descriptor completes like any other, with
ERR_DESC, its tag, an RE count of 0 and no access to y, H, the priors or
the LLR buffer. A SOFT job that runs completes with OK, ERR_RD or ERR_WR
under the rules of section Completion entry.

Prior stream
~~~~~~~~~~~~

The prior stream has the layout, code and sign of the LLR stream (section
Memory formats). It starts at prior and holds B = sum over layers of Qm
bytes per RE, the REs in job order, within an RE the layers in ascending
index order and within a layer the bits b0 first. A full job's stream is
12 * nsym * prb_count * B bytes, the length of its LLR stream. Byte b of
layer j of RE r is at

    prior + r * B + (sum of Qm over layers below j) + b

Each byte is a two's complement code c, and positive means that bit 0 is
more likely. The code stands for the LLR c * 2\ :sup:`prior_exp` / 4 in
natural-log units, so prior_exp 0 is the block's own LLR scale, and the
LLR stream of an earlier job can be fed back unchanged. Every code is
legal. -128 stands for -32 * 2\ :sup:`prior_exp`, and 0 means that
nothing is known about the bit. For example, with prior_exp -1 the code
40 stands for 5.0.

The block reads the stream in whole 128-byte beats, from the beat at
prior to the beat that holds the stream's last byte, and each of these
beats exactly once. Up to 127 bytes past the stream's end, in its last
beat, are therefore read and ignored. A job cut by a read error stops
reading priors at the cut (subsection Prior read errors). Prior bytes that
the block has read but not used when a job ends, past a cut or in the
rest of the stream's last beat, are dropped, and the next job starts with
none of them.

Estimate read
~~~~~~~~~~~~~

Before the filter of a PRB is built, the block reads the priors of 12
sample REs of that PRB a second time. They are spread over the PRB's
data symbols, because a decoder's code blocks fill whole symbols and the
quality of the priors can change from one symbol to the next. With
n_s = min(nsym, 4), the samples of PRB p (counted from 0 within the job)
are n_s runs of 12 / n_s consecutive REs. Run i, for i from 0 to n_s - 1,
starts at data symbol t_i = floor(i * nsym / n_s) and subcarrier
k_i = 12 i / n_s, which is the job's RE

    R_i = 12 * nsym * p + 12 * t_i + k_i

and it holds the bytes prior + R_i * B to prior + (R_i + 12 / n_s) * B - 1
of the prior stream. The runs of a PRB cover every subcarrier once.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - nsym
     - n_s
     - REs of the runs within the PRB
   * - 1
     - 1
     - 0 to 11
   * - 2
     - 2
     - 0 to 5 and 18 to 23
   * - 3
     - 3
     - 0 to 3, 16 to 19 and 32 to 35
   * - 12
     - 4
     - 0 to 2, 39 to 41, 78 to 80 and 117 to 119
   * - 14
     - 4
     - 0 to 2, 39 to 41, 90 to 92 and 129 to 131

For each run the block reads the whole beats that hold its bytes, from
the beat at prior + R_i * B rounded down to 128 bytes to the beat that
holds the run's last byte, in bursts of min(4, beats left in the run,
beats left before the next 4 KB boundary) beats. The runs of a PRB are
read in order of i and the PRBs in job order. Two runs whose bytes share
a beat each read it, so that beat is read twice. Every beat of the
estimate read lies within the prior stream's own beats. A PRB has 12 * B
bytes of samples, at most 1,536, which is 16 beats or fewer at four runs
and at most 13 at one.

The block issues the estimate read of PRB p as soon as it has room for
the PRB's results, which is at the job's start for PRBs 0 and 1, and for
a later PRB once the filter of PRB p - 2 has been built. A burst is
issued only when the block has room for all its beats, so RREADY is
never held low for an estimate beat. The estimate bursts count toward the
16 outstanding bursts. Their order against H, y and prior-stream bursts
is free, and a test may assume no more than this: every estimate burst
obeys the burst rule above, the estimate read of PRB p is issued at the
earliest when the job starts (p of 0 or 1) or after every beat of PRB
p - 2's channel matrix has been read, every estimate burst of PRB p is
issued before the first y burst of PRB p, and every estimate beat of PRB
p has been read before the first LLR of PRB p is written.

In place
~~~~~~~~

llr may equal prior, and the new LLRs then replace the priors byte for
byte. The two streams have the same layout and length, so the bytes of the
beat at address A belong to the same REs in both. The block writes the LLR
beat at A only once every LLR byte in it has been formed, and an LLR of an
RE is formed only after every prior byte of that RE has been read and
used, by the prior stream and, for a sample RE, by the estimate read of
its PRB, which lands before the PRB's filter is built. The R data of the prior beat at A has therefore been taken before
the AW of the LLR beat at A is issued, and the block never reads that beat
again. Any other overlap of the LLR buffer with the prior stream, or of
either with y, H or the rings, stays undefined as in section Requests that
meet.

The block keeps no copy of the priors it has written over. A job that does
not complete with OK therefore leaves the stream partly overwritten. After
ERR_RD the bytes of the REs before the cut hold new LLRs and the rest
still hold priors, after ERR_WR any beat may hold either, and after a
queue reset or rst_n in mid-job firmware cannot tell which beats were
written. Posting the same SOFT job again would then feed the pass's own
LLRs back as priors, and it could still complete with OK. Before it posts
the job again, firmware must therefore run the decoder again on the first
pass's LLRs, or restore the priors from a copy that it kept.

Reads of a SOFT job
~~~~~~~~~~~~~~~~~~~

A SOFT job reads the H and y chunks of an MMSE job (section Reads) and
the prior stream. The prior stream is cut into bursts of min(4, beats
left in the stream, beats left before the next 4 KB boundary) beats,
issued in address order. The 16 outstanding bursts of section Reads
include the prior bursts. Beside the rules of section Reads:

* a y burst is issued only after the AR handshake of every prior burst
  that holds a byte of an RE the y burst reads (at 64 antennas an RE cut
  at a 4 KB boundary is read by two bursts and counts for both). Once a
  prior read error has set a cut (subsection Prior read errors), only the
  REs before the cut count, because no prior burst past the cut is
  issued. A y burst that reads REs on both sides of the cut, for example
  a 4-beat burst of 8 REs at 16 antennas with one RE in each prior beat,
  then waits only for the prior bursts of its REs before the cut, and it
  is issued with only those of its beats that hold an RE before the cut.
  It is then shorter than the burst rule of section Reads gives, and the
  rest of its chunk is not read. A y burst with no such beat is not
  issued. In the example, a cut at RE 121 while the burst of REs 120 to
  127 waits gives a 1-beat burst of REs 120 and 121;
* a prior burst is issued only when the block has room for all its beats,
  so the block never holds RREADY low because of a prior beat;
* the order of prior bursts against H bursts and against y bursts that do
  not wait for them is free;
* from release 1.2, the estimate read of each PRB (subsection Estimate
  read) runs beside these, under its own rules. The y reads of PRB p are
  issued only after every estimate burst of PRB p, as they are after its
  H reads, because the filter of PRB p waits for its estimate and y beats
  waiting in R for that filter would hold the estimate's beats behind
  them. Otherwise the order of estimate bursts against every other burst
  is free.

The prior stream needs at most 8 bytes per cycle of array work (256-QAM
on every layer). The block requests prior bursts as early as its 12-beat
prior buffer allows. Unless all 16 outstanding bursts are in use, this
keeps at least 9 whole beats (1,152 bytes, 144 cycles at that rate)
requested ahead of the prior byte it is using, and 10 beats once the next
beat has landed. At the default lead of 160 cycles the priors therefore
hold the y reads back from the read lead of section Read lead only when
they need more than 1,152 / 160 = 7.2 bytes per cycle, that is with
256-QAM on nearly every layer. Where the 16 bursts already cap the y
window (64 beats, at 4 layers), the prior bursts in flight take their
share of it. While RREADY is low for a y beat (section Reads), the prior
beats behind it in R wait too, at most 12 of them.

Prior read errors
~~~~~~~~~~~~~~~~~

A prior beat answered with SLVERR or DECERR sets a cut at the first RE
that has a byte in that beat. Beat i of the stream (i from 0) holds bytes
128 i to 128 i + 127, so its first RE is floor(128 i / B). The cut works
as in section Read errors. The lowest cut so far wins over H, y and prior
errors alike. No prior burst whose first beat lies wholly at or past the
cut is issued once the error beat has been taken, apart from the bursts
already chosen for issue (section Read errors), and prior data of REs at
or past the cut is dropped. LLRs are written for exactly the REs before
the cut, and the completion has ERR_RD, re_count equal to the cut and
fail_prb = prb_first + floor(cut / (12 nsym)). A prior beat can hold REs
of several PRBs, and fail_prb is still the PRB of the cut RE.

Example: a 4-layer SOFT job with modulations 256-QAM, 256-QAM, 64-QAM and
QPSK has B = 24. An SLVERR on the prior stream's read of beat 5 (bytes
640 to 767) cuts at RE floor(640 / 24) = 26, whose bytes 624 to 647
straddle beats 4 and 5. The LLR bytes of REs 0 to 25 (bytes 0 to 623) are
written, and with nsym 12 the completion has ERR_RD, re_count 26 and
fail_prb equal to prb_first. An H error on the job's second PRB, seen
before or after, cuts at RE 144 and loses to the prior error's cut. Beat
5 holds no sample RE at nsym 12, so only the prior stream reads it. Beat
7 (bytes 896 to 1023, REs 37 to 42) also holds the second sample run of
PRB 0 (REs 39 to 41), so the estimate read of PRB 0 reads it too. An
error on the prior stream's read of beat 7 alone cuts at RE 37, and an
error on every read of it cuts at RE 0 (see the estimate errors below).

With one QPSK layer and nsym 1, B is 2 and one beat holds the priors of 64
REs, more than five PRBs. An SLVERR on the prior stream's read of beat 1
(bytes 128 to 255) cuts at RE 64, the fifth RE of the job's PRB 5, and the
completion has ERR_RD, re_count 64 and fail_prb = prb_first + 5. At nsym
1 the sample run of a PRB is the whole PRB, so the estimate read of PRB 5
(REs 60 to 71, bytes 120 to 143) reads beat 1 as well, and an error on
every read of beat 1 cuts at RE 60 instead.

An estimate beat of PRB p answered with SLVERR or DECERR sets a cut at
the first RE of PRB p, 12 * nsym * p, as an H error of that PRB does,
because the PRB's filter depends on every sample. The lowest cut so far
wins over H, y, prior and estimate errors. A PRB whose first RE lies
before the cut keeps its estimate read even when the cut falls inside
the PRB, because its REs before the cut still need their filter. No
estimate burst of a PRB whose first RE is at or past the cut is issued,
and estimate data of such a PRB is dropped.
A beat that both reads touch is answered separately on each read, and
each read that returns an error sets its own cut. When the memory
answers every read of a beat with an error, the job's cut is therefore
the lower of the two, because the prior stream reads every beat whose
first RE lies before the cut. For example, with B = 24 and nsym 12, beat
27 of the stream (bytes 3,456 to 3,583, REs 144 to 149) holds the first
sample run of PRB 1. An error on every read of it cuts at RE 144 from
the estimate read and at RE floor(3456 / 24) = 144 from the prior
stream, and the completion has re_count 144 and fail_prb = prb_first + 1.

Queue reset and rst_n
~~~~~~~~~~~~~~~~~~~~~

A queue reset with prior or estimate reads outstanding takes their R
beats like every other outstanding beat, drops them, and empties the
block's prior and estimate buffers with the rest of the pipeline (section
Queue reset). rst_n abandons outstanding prior and estimate reads like
any other read, and the memory must be reset with it (section Clock and
reset).

SOFT in the rated modes
~~~~~~~~~~~~~~~~~~~~~~~

Each rated mode of section Rated modes must also finish as a SOFT job
within 192,000 cycles under the same memory (100-cycle read latency, 20%
random backpressure on every channel), at the example job's modulations
and with every layer at 256-QAM.

CAPS and VERSION
~~~~~~~~~~~~~~~~

In releases 1.1 and 1.2 CAPS.SOFT (bit 16) reads 1 in every build, so
CAPS reads 0x00011040 in the rated build. VERSION reads 0x00010200
(MAJOR 1, MINOR 2, PATCH 0) in release 1.2 and 0x00010100 in release 1.1.
Firmware posts op SOFT only when CAPS.SOFT is 1.

Release 1.1
~~~~~~~~~~~

The RTL of release 1.1 runs op SOFT with the same descriptor, prior
stream and errors. It keeps the MMSE op's filter for every PRB instead of
building one from the priors, has no estimate read, and forms the LLR
scale of a group against a reference variance of 1, counting a slot
without an RE as a variance of 1. Its LLR bytes therefore differ from
release 1.2's wherever the priors are not all zero. All-zero priors give
the MMSE op's bytes in both releases.

Release 1.0.1
~~~~~~~~~~~~~

The RTL of release 1.0.1 does not implement SOFT. CAPS.SOFT reads 0 (CAPS
reads 0x00001040 in the rated build) and VERSION reads 0x00010001. Its
descriptor check takes every op other than 0 and 1 as unknown, so a
descriptor with op 2 that was fetched without error completes with
ERR_DESC, its tag, an RE count of 0 and no memory access, whatever its
other fields hold. A nonzero prior or
prior_exp is also a nonzero reserved bit there and would be refused on its
own. Release 1.1 refuses an op-2 descriptor only under the rules above and
runs a valid one. The two releases therefore agree on every SIC and MMSE
descriptor and on every op-2 descriptor that release 1.1 also refuses, and
differ only on a valid SOFT descriptor, which is ERR_DESC in 1.0.1 and a
SOFT job in 1.1.

Register header
~~~~~~~~~~~~~~~

gsic_regs.h stays as shipped with release 1.0.1. Releases 1.1 and 1.2
change or add these names:

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - Name
     - Value
   * - GSIC_VERSION_VALUE
     - 0x00010200u (0x00010100u in release 1.1)
   * - GSIC_CAPS_SOFT
     - (1u << 16)
   * - GSIC_OP_SOFT
     - 2u
   * - struct gsic_desc
     - reserved[3] becomes uint32_t prior_lo, prior_hi and prior_cfg,
       with prior_exp in bits 2:0 of prior_cfg (prior is not 8-byte
       aligned in the descriptor, as h is not)
   * - GSIC_DESC_OFF_PRIOR
     - 52u
   * - GSIC_DESC_OFF_PRIOR_CFG
     - 60u
   * - GSIC_DESC_OFF_RESERVED
     - removed, because the reserved bits now start inside byte 60
   * - GSIC_DESC_PRIOR_EXP_MASK
     - 0x7u
   * - GSIC_DESC_PRIOR_EXP(e)
     - ((uint32_t)(e) & 0x7u)
   * - GSIC_PRIOR_EXP_MIN, GSIC_PRIOR_EXP_MAX
     - (-4), 3

GSIC_LLR_BYTES gives the length of a prior stream as well, and
GSIC_ADDR_ALIGN its alignment.

Example
~~~~~~~

After the SIC job with tag 7 of section Firmware sequence has completed,
the decoder writes its output LLRs of the slot (470,016 bytes) to
0x900000. Firmware then posts op SOFT with the same ant, layers, PRBs,
nsym, modulations, sigma2, y and h, prior = 0x900000, prior_exp = 0,
llr = 0x900000 and tag 8. The block reads the priors, writes the new LLRs
over them, and the completion has tag 8, OK and re_count 7344.

Had the H read of PRB 3 returned SLVERR, the completion would have ERR_RD
and re_count 432. The first 27,648 bytes at 0x900000 (REs 0 to 431, 64
bytes each) would then hold the new LLRs and the rest the decoder's
output. Before it posts the SOFT job again, firmware runs the decoder
again on the LLRs of tag 7 at 0x800000 (subsection In place).

Requests that meet (op SOFT)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - llr equal to prior
     - Legal. The LLRs replace the priors (subsection In place).
   * - A SOFT job in place posted again after a completion other than OK
       (or a queue reset or rst_n during it), with the priors not restored
     - The job reads a prior stream partly overwritten with the pass's own
       LLRs and feeds them back as priors. It can complete with OK, with
       wrong LLRs. Firmware must run the decoder again or restore the priors
       from a copy before it posts the job again (subsection In place).
   * - An LLR buffer that overlaps the prior stream without being equal to
       it
     - Undefined, and not checked.
   * - A prior read error and an H or y read error in one job, in either
       order
     - The lower cut wins.
   * - A prior burst and an H burst, or a y burst that does not wait for
       it
     - The order in which they are issued is free.
   * - An estimate burst and any other read burst (release 1.2)
     - The order in which they are issued is free (subsection Estimate
       read).
   * - An estimate read error and an H, y or prior read error in one job,
       in either order, or two reads of one beat that both return an error
     - The lowest cut wins (subsection Prior read errors).
