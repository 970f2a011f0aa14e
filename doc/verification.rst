Grenaa-SIC verification
=======================

We verify the block at the top level by running it, whole and unchanged,
against files written by the transaction-level model. The case generator
(``python3 -m gsic_model.cases``) builds a memory image of samples,
channels and descriptors, a firmware program and the expected result,
which is every LLR byte and every completion entry the model predicts. A
SystemVerilog testbench plays the SRAM and the firmware around gsic_top,
runs the program and compares memory and completions with the expectation
byte for byte. Protocol checkers are bound to both ports of gsic_top and
stop the run at the first broken AXI rule. The testbench never looks
inside the block, so the same testbench serves every version of the RTL.

The top-level testbench
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - File
     - Contents
   * - dv/tb/gsic_tb_top.sv
     - Module gsic_tb_top: gsic_top with 40 address bits at the NUM_ANT
       and MAX_LAYERS of its own parameters (64 and 16 unless the build
       sets them), the clock, rst_n, the devices below and the cycle
       watchdog. It reads the case folder given by ``+case=DIR`` and fails
       a case written for another size.
   * - dv/tb/gsic_tb_pkg.sv
     - The parsed case files, the sparse memory, the random streams and
       the failure report shared by the other files.
   * - dv/tb/gsic_axi_mem.sv
     - The AXI4 memory slave on the block's master port.
   * - dv/tb/gsic_fw_model.sv
     - The firmware model on the AXI4-Lite port. It runs fw.txt.
   * - dv/tb/gsic_slot_producer.sv
     - Loads memory.hex and poisons the writable regions before reset
       ends.
   * - dv/tb/gsic_scoreboard.sv
     - Checks completions as firmware reads them, every write the block
       lands, and the final memory.
   * - dv/checkers/gsic_axi4_checker.sv, gsic_axil_checker.sv
     - Concurrent assertions of the AXI4 and AXI4-Lite rules, bound to
       gsic_top by dv/checkers/gsic_top_bind.sv.
   * - dv/checkers/gsic_cut_checker.sv
     - The read-cut rule on the read ports of gsic_top, against the
       ``rd_fence`` lines of the case.
   * - dv/checkers/gsic_rready_checker.sv
     - RREADY on the read ports of gsic_top, against the y stream that
       gsic_rd hands the array, and the y beats waiting in memory against
       the job's read lead window.
   * - dv/checkers/gsic_irq_checker.sv
     - The interrupt rules and the end of a queue reset, bound to the
       ports of gsic_regs, where completions, faults and the queue reset
       can be seen.
   * - dv/checkers/gsic_fifo_checker.sv
     - Bound to every gsic_fifo, in the top-level build and in each unit
       build that holds one. The count stays within the depth and in step
       with the two pointers, and the head is always the oldest word pushed
       and not yet popped, so no word is lost, repeated or reordered.
   * - dv/checkers/gsic_core_checker.sv
     - Bound to gsic_core, in the top-level build only. gsic_order writes
       a coefficient set and its stage scalars only during the inverse
       that gsic_sched started into that set, and inv_done comes only for
       an inverse in flight. gsic_sic reads a set only between that
       inverse's end and the set's release, and reads or takes a z slot
       only after the array's last write of the RE in it.
   * - dv/checkers/gsic_state_checker.sv
     - Bound to the encoded state registers of gsic_array (exponent
       sequence), gsic_ldl_seq, gsic_order (phase), gsic_regs (job state),
       gsic_regs_cpl, gsic_regs_desc and gsic_sched (Gram phase), in the
       top-level build and the unit builds that hold them. Out of reset
       each register holds a code that its module names.
   * - dv/checkers/gsic_status_checker.sv
     - STATUS reads and the irq rise against the transfers on the AXI4
       master, bound to the ports of gsic_top by its own bind.
   * - dv/tb/top.f, dv/tb/run_top.sh
     - The file list (it includes rtl/gsic.f) and the script that
       generates, builds and runs one case.

The memory model
~~~~~~~~~~~~~~~~

The memory is a sparse array of 128-byte beats. A beat never written
reads as zero, or as the case's poison byte inside a writable region. It
accepts up to 32 read bursts and 32 write bursts at a time, more than the
block may issue, so the checkers rather than the memory catch an excess.
Every ready and valid it drives is held low in a cycle with the case's
backpressure probability, drawn independently per channel and cycle from
the seed. The first beat of a read burst can be taken ``rd_latency``
cycles after its AR handshake, beats return in order, and a burst's B
response comes ``wr_latency`` cycles after its last W beat. With
``rd_latency_max`` the read latency is instead drawn per burst, uniformly
from ``rd_latency`` to ``rd_latency_max``, from a stream of its own, so a
case without it draws exactly as before. Bursts still return in order, so
a short draw behind a long one waits for it. Written data
lands in memory only when its B response is taken. We do this on purpose,
because a block that shows a completion before its write response (design
review DR-7) then lets firmware read a slot that still holds the old
contents. A write burst with a beat inside a ``wr_slow`` window gets its B
response after that window's latency instead. Responses still return in
order, so the held response also holds back every later one.

A read beat inside an ``rd_error`` window returns that response with
inverted data. A write burst with any beat inside a ``wr_error`` window
gets that response, and its beats in the window are not written. While
rst_n is low the memory drops every outstanding transaction and keeps its
contents. The memory fails the run at once on any of these:

* a burst longer than 4 beats, a size other than 128 bytes, a burst type
  other than INCR, or a cache or prot field other than 0011 and 000
* a burst that crosses a 4 KB boundary
* a read of any byte outside the declared regions
* a write beat outside the writable regions, a strobed byte outside them,
  or WSTRB set below the start of an unaligned burst
* WLAST on the wrong beat

The firmware model
~~~~~~~~~~~~~~~~~~

A register write raises AWVALID and WVALID after independent random delays
of 0 to 3 cycles, and BREADY 0 to 3 cycles after both were taken, so a
response can be held off. A read does the same with ARVALID and RREADY. An
access fails the run on a response other than OKAY or on a response before
its request was taken. The command after ``reset`` starts with both valids
high in the first cycle after rst_n rises, with no delay. Firmware keeps
its own copy of the completion ring's base, size and tail and of the
expected phase. These follow its own register writes and return to their
reset values after ``reset`` and to tail 0 and phase 1 after a queue reset.

``wait_cpl N`` reads CPL_HEAD until N new entries are posted, and fails
if its bits 31:8 are not 0. With ``irq 1`` it waits for irq between reads
and clears IRQ_STATUS.CPL, and it sets IRQ_ENABLE.CPL first if the
program has not. With ``irq 0`` it polls
every 16 to 31 cycles. It then reads each entry straight from memory,
fails unless its phase is the expected one, hands it to the scoreboard and
writes CPL_TAIL past it. ``qreset`` writes CTRL.QRESET with the current
ENABLE, polls STATUS until IDLE and then fails if CTRL.QRESET still reads 1.
``qreset_at_cpl`` watches the AXI4 write address channel and writes
CTRL.QRESET as soon as a burst to the completion ring is taken. It fails
unless the queue reset was written while that write's held response was
still outstanding, and then goes on with the program, so that later lines
run during the drain. ``qreset_at NAME`` waits for the checker event NAME
to happen again and then runs ``qreset`` with no delay on AW and W, so
that the queue reset lands while the traffic behind the event is still
open (W beats owed in r16x4_qreset_w_owed). ``wait_idle`` and ``qreset``
fail when STATUS.IDLE reads 1 while a held response is still outstanding.
``wait_write_beats N`` waits until the memory has taken N more W beats,
which lets a case reset the block in mid-job however fast the block runs.

A few commands serve the rules that need exact timing at the ports.
``write_strb`` is a write with its own WSTRB, and firmware merges it into
its own copies of the registers. ``read_keep`` remembers a register and
``read_same`` fails unless it still reads the same. ``access_at_irq``
waits for irq to rise and raises AWVALID, WVALID and ARVALID in the same
time step, so that a write and a read reach the block in the first cycles
after the event behind irq (the end of a queue reset in
qreset_enable_first). ``write_stream`` writes one register back to back
for a number of cycles, with no delay on AW and W. ``irq_poll_clear``
reads IRQ_STATUS for a number of cycles and clears the bits under its
mask that it finds set. ``poll OFF VALUE MASK`` reads one register back
to back until it shows VALUE under MASK, and ``read_stream OFF CYCLES``
reads one back to back for a number of cycles and checks nothing, which
leaves the values to the checkers. The checkers count named events in
``gsic_tb_pkg::cover_hits``, and ``covered NAME`` fails when NAME has not
happened yet, so a case fails when it misses the collision it is
written for.

The scoreboard
~~~~~~~~~~~~~~

Completions are compared in the order of the ``cpl`` lines of expect.txt.
The slot must match, and bits 95:0 of the entry must match exactly. The
cycle count in bits 127:96 is printed, and a ``cycles_max`` line makes a
larger count a failure. Next to it the scoreboard prints its own count,
the cycles from the later of the last doorbell and the previous
completion write to this completion write, which also includes the
descriptor fetch. Every write the block issues is checked as it
happens:

* a completion write covers exactly one 16-byte slot, goes to the next
  slot in ring order and never to an entry that firmware has not read
  (no more than CPL_SIZE - 1 unread)
* the LLR beats of one job rise strictly in address, so no beat is written
  twice and none out of order

A job here runs from one completion write to the next, and a reset or a
queue reset ends it. During a queue reset the drained completion and slot
0 of the restarted ring are both in order, because firmware cannot see
exactly when the reset ends.

After the program, every ``llr`` line is compared byte by byte under its
mask. Lines cover the LLR buffers and the completion ring, and bytes past
the end of a stream keep the poison byte with mask 1, so an overrun fails.
Any byte the block wrote that no ``llr`` line and no completion slot
covers fails as a stray write. A mismatch prints the beat, the byte, both
values and, from the ``# job`` comment above the line, the job and the RE
index of the byte. Expected completions that never arrived fail the run.

Protocol checkers
~~~~~~~~~~~~~~~~~

The checkers are concurrent SVA, run by Verilator with ``--assert``. Every
property below holds on both directions of the port, so the memory model
and the firmware model are checked too.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Properties
   * - AXI4 master
     - No valid or ready high while rst_n is low. No X on a valid or ready
       out of reset. Each valid stays high until its ready, with its
       payload stable. Bursts are INCR, 128-byte beats, ARLEN and AWLEN
       0 to 3, and inside one 4 KB page. ARCACHE and AWCACHE are 0011 and
       ARPROT and AWPROT 000. ARID, AWID, RID and BID are 0. At
       most 16 read bursts from AR to the last R beat, and at most 8 write
       bursts from AW to B. WLAST ends each write burst at AWLEN, whether
       W leads AW or follows it. RLAST ends each read burst at ARLEN. R
       only with a read outstanding, B only with a write whose address and
       data are both complete. Once a W beat has no strobes, no later beat
       of its burst has any.
   * - AXI4-Lite slave
     - No valid or ready high and irq low while rst_n is low. No X on the
       handshakes, nor on read data while RVALID is high. Valid held until
       ready with its payload stable on all five channels. B only for a
       write whose address and data were both taken, R only for a read
       taken.
   * - AXI4 read channels, with the case's ``rd_fence`` lines
     - After the first R beat with SLVERR or DECERR, no read burst that
       touches a fenced beat is issued, except at most two whose ARVALID
       rose within two cycles of that beat's handshake.
   * - AXI4 read channels, with the y stream inside gsic_top
     - RVALID with RREADY low only while the block holds at least the 24
       beats of its y landing FIFO that the array has not taken, or in the
       cycle after it takes a 16-antenna H beat whose second column is
       used. While R is held with the FIFO full, the y beats that the
       block has requested and not yet taken are at most the job's window
       W less those 24 beats. In every cycle they are at most W, or 5
       beats at 64 antennas and 4 otherwise where W is smaller. Each
       burst's kind (y, H or descriptor) comes from its address and the
       running job's configuration, and W from the job's layers and
       antennas and from RD_LEAD as firmware wrote it on the AXI4-Lite
       port.
   * - Ports of gsic_regs
     - irq rises only after an event of an enabled bit, and within 64
       cycles of it, whatever W1C writes land around it. A read of
       IRQ_STATUS that shows an enabled bit set finds irq high at its R
       beat or one cycle later, and a read that shows the event behind an
       enabled bit finds irq risen since the event by then. irq is low one
       cycle after the B response of a write that clears every enabled bit
       or writes IRQ_ENABLE to 0, and stays low while IRQ_ENABLE is 0. The
       bounds are set out below.
   * - AXI4-Lite slave and AXI4 master together
     - irq rises only after the B response of a completion write whose
       bit is enabled, at a write of IRQ_ENABLE, or during a queue reset.
       STATUS reads IDLE 0 when an AXI4 transfer of the block was in flight
       for the whole read, and BUSY 1 when a descriptor fetch or a
       completion write was, outside queue resets.

The irq rise
~~~~~~~~~~~~

The specification has irq rise at most one cycle after an IRQ_STATUS bit
is set, but the cycle of the set is seen at no port, and no document
bounds how long after its event the bit is set. The checkers therefore
hold the rise between two bounds, each counted from an event that they
can see.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Bound
     - Counted from
     - Exact or where slack remains
   * - Not before, at gsic_top
     - The B handshake of a completion write at the AXI4 master, OKAY for
       CPL and SLVERR or DECERR for FAULT, with the bit enabled. A write
       to the completion ring is one whose address falls in the ring as
       firmware programmed it. irq may rise from the next cycle.
       gsic_status_checker.sv
     - Exact for the first rise after the response, because the bit is
       set only after the response and irq follows the bit. A rise at a
       write of IRQ_ENABLE, or in the cycle after its B response, needs no
       response. The IDLE bit has no event at these ports, so a rise is
       accepted from a CTRL.QRESET write until the cycle after a read
       shows the queue reset over.
   * - Not before, at gsic_regs
     - cpl_rsp_valid with cpl_rsp_err low (CPL) or high (FAULT), with
       flush low, and irq may rise from the next cycle. For IDLE, the
       first cycle in which flush reads 0, and irq may rise in that
       cycle. gsic_irq_checker.sv
     - Exact in the same way. Each event pays for one rise, and a rise
       at a write of IRQ_ENABLE, or in the cycle after its B response,
       needs no event. An event that lands while irq is already high
       leaves its credit unused, so after such a run a later rise can be
       matched against it.
   * - By a read
     - The R beat of a read whose data shows the set: IRQ_STATUS with an
       enabled bit, JOB_COUNT that counts the post (CPL), STATUS.HALTED
       (FAULT), and STATUS.IDLE or CTRL.QRESET 0 taken after the end of a
       queue reset (IDLE). irq must have risen since the event by the
       cycle after that R beat. gsic_irq_checker.sv
     - The specification sets CPL "when a completion is posted" and
       JOB_COUNT counts posted completions, sets FAULT when the queue
       halts, and sets IDLE when a queue reset finishes, which is also
       when QRESET reads 0 and a running queue reset stops holding
       STATUS.IDLE at 0, so each of these reads shows that the bit is
       set. The slave samples the register between the AR handshake
       and the R beat, so the bound is loose by that read latency and by
       how soon after the event firmware reads. irq_read_bounds polls back
       to back and counts a read taken within 8 cycles of the event
       (irq_bound_job_count, irq_bound_halted, irq_bound_status_idle,
       irq_bound_qreset).
   * - Within 64 cycles
     - The event at gsic_regs, as above. gsic_irq_checker.sv
     - Not a figure of the specification, which gives none from the
       event to the set. We keep the limit so that a lost interrupt
       fails in a case that never reads the registers.

STATUS around a doorbell
~~~~~~~~~~~~~~~~~~~~~~~~

A write has taken effect by its B response, so once the B response of a
doorbell has been given a descriptor is pending. With ENABLE 1, the queue
not halted and a completion slot free a job can then start, and STATUS
reads IDLE 0 until that job has posted its completion. BUSY stands for a
job, a descriptor fetch or a completion write in progress, but the
specification does not say when a fetch starts, so BUSY may read either
value between the doorbell's B response and the fetch's AR handshake. We
check no rule there. What is checked instead:

* IDLE 0 right after a doorbell. status_doorbell_fetch reads STATUS three
  times after each of 20 doorbells on an idle queue, comparing IDLE,
  HALTED and FAULT with BUSY masked, at 60% backpressure, which holds the
  fetch's AR handshake off. gsic_status_checker counts
  status_read_before_fetch for a read whose AR handshake follows the
  doorbell's B response and whose R beat comes before the next descriptor
  fetch's AR handshake, and the case fails unless that happened. At the
  case's seed it happened after 10 of the 20 doorbells
  (``make top-status_doorbell_fetch``).
* BUSY 1 during a fetch or a completion write. A STATUS read taken at
  least two cycles after the AR or AW handshake of a descriptor fetch or
  a completion write, and answered no later than its last R beat or its B
  response, must read BUSY 1 (status_busy_in_fetch,
  status_busy_in_cpl_write). Reads that overlap a queue reset are left
  out, because the specification does not say whether a transfer being
  drained is in progress.
* IDLE 0 during any transfer. A STATUS read inside the span of any AXI4
  read or write burst of the block, with the same two cycles, must read
  IDLE 0 (status_idle_in_transfer).

The two cycles are ours. The specification gives no figure for how soon
STATUS follows a handshake at the ports, and we leave the block a cycle to
count the transfer and a cycle to register the status. The end of each
span is exact, because a transfer is still outstanding in the cycle of its
last beat or response. A descriptor fetch is a read of a beat that holds
part of the ring, and a completion write a write into the completion
ring, both as firmware programmed them. status_doorbell_fetch also reads
STATUS back to back for 400 cycles after each doorbell, so that these
three rules meet the fetch, the completion write and the LLR writes of
its small jobs.

Note that the reset rule is checked at every clock edge with rst_n low,
the first one included. Because the registers start random, the outputs
must be gated by rst_n and not only reset by it. Verilator simulates two
states, so the X properties can only fire in a four-state simulator. Under
Verilator the random initial state stands in for X.

Case files
----------

A case is a folder of four text files. Numbers are hexadecimal unless
said otherwise, and lines starting with # are comments.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - File
     - Lines
   * - setup.txt
     - ``build NxL`` (the NUM_ANT and MAX_LAYERS of gsic_top, decimal,
       64x16 without the line), ``seed N``, ``rd_latency N``,
       ``rd_latency_max N`` (decimal, read latency drawn per burst),
       ``wr_latency N``, ``backpressure N`` (percent), ``watchdog N``
       (decimal cycles), ``poison BYTE``, ``irq 0|1``,
       ``region BASE SIZE r|rw``, ``rd_error`` and
       ``wr_error BASE SIZE slverr|decerr``, ``wr_slow BASE SIZE N`` (B
       latency in decimal cycles), ``rd_fence BASE SIZE`` (bytes the block
       must not read after its first read error). The watchdog, the
       poison byte and at least one region are required.
   * - memory.hex
     - ``ADDR DATA``: a 128-byte beat as one little-endian number of 256
       digits. Beats not listed are zero, or poison in rw regions.
   * - fw.txt
     - ``write OFF VALUE``, ``write_strb OFF VALUE STRB``,
       ``read OFF VALUE MASK``, ``read_keep OFF``, ``read_same OFF``,
       ``doorbell TAIL``, ``wait_cpl N``, ``wait_idle``,
       ``wait_write_beats N``, ``delay N``, ``reset N``, ``qreset``,
       ``qreset_at NAME``, ``qreset_at_cpl``,
       ``access_at_irq WOFF WVALUE ROFF VALUE MASK``,
       ``write_stream OFF VALUE CYCLES``, ``irq_poll_clear MASK CYCLES``,
       ``poll OFF VALUE MASK``, ``read_stream OFF CYCLES``,
       ``covered NAME``, ``zero BASE SIZE``, ``write_desc ADDR HEX128``,
       run in order.
   * - expect.txt
     - ``cpl SLOT HEX32``, ``cycles_max SLOT N`` (for the cpl line of that
       slot just above), ``llr BASE DATA MASK`` with one mask bit per
       byte, and ``# job ... llr BASE re_bytes N`` comments that locate
       the RE of a wrong byte.

Regions must be declared in whole beats where the block reads them,
because a read beat counts as touching all its 128 bytes.

Running a case
--------------

.. code-block:: sh

   dv/tb/run_top.sh sic_64x4_p17          # the case's own seed
   dv/tb/run_top.sh sic_64x4_p17 7        # seed 7 instead

The script writes the case into build/top/cases/NAME and reads the
case's build line. Every size has a testbench build of its own, made once
(again when a file under rtl/ or in dv/tb/top.f is newer than the binary)
with gsic_tb_top's NUM_ANT and MAX_LAYERS set by ``-G``. The 64x16 build
is in build/top/obj and any other size in build/top_NxL/obj, for example
build/top_16x4/obj. The script runs it with
``+verilator+rand+reset+2``, so every flop starts random. Verilator builds
with ``--binary --timing --assert --x-assign unique --x-initial unique``.
The seed, the case's own unless one is given, sets the backpressure and
firmware delay streams and the initial state. The case's data stays the
same. The run prints
``PASS NAME``, or ``FAIL NAME: reason`` followed by the seed, the cycle
and the firmware line, and exits non-zero on failure. The full log is in
build/top/cases/NAME.log.

Test plan
---------

Every case runs on the 64x16 build at 64 antennas unless named otherwise,
with 100-cycle latency on reads and writes and 20% backpressure on every
channel, from a random initial state, with assertions on and on fixed
seeds. The CI list is dv/tests/top_tests.txt. The design-review column
names the finding of the design review that the case would catch if its
fix were missing.

.. list-table::
   :header-rows: 1
   :widths: 26 54 20

   * - Cases
     - What they check
     - Design review
   * - sic_64x4_p1, p2, p17, nsym1, nsym14 and the same for mmse
     - SIC and MMSE at 4 layers QPSK over 1, 2 and 17 PRBs at 12 symbols,
       and 1 and 14 symbols on 3 PRBs, bit-exact
     - DR-3 (MMSE)
   * - sic_64x4_p273, mmse_64x4_p273
     - The 273-PRB slot bit-exact, and its cycle count at most 192,000
     - DR-1
   * - rated_64x16_p51, rated_64x8_p106
     - The other two rated modes within 192,000 cycles
     - DR-1
   * - sic_64x4_p273_spread
     - The 64x4 273-PRB slot with its read latency drawn per burst from 80
       to 120 cycles, bit-exact and at most 192,000 cycles
     - DR-1
   * - rated_mmse_64x16_p51, rated_mmse_64x8_p106
     - The same two modes as MMSE, with every layer 256-QAM and with
       modulations mixed per layer
     - DR-1
   * - back_to_back
     - Six jobs of mixed shape behind one doorbell, interrupt-driven
       firmware
     - DR-7
   * - req_sequence, req_sequence_full
     - The requirements' three calls: SIC 64x16 tag 7, MMSE 64x4, then
       ant = 48 (ERR_DESC), in ring order on a completion ring with one
       free slot. req_sequence cuts the first two jobs to 4 and 6 PRBs
       for run time. req_sequence_full runs them at 51 and 273 PRBs.
     - DR-6
   * - reset_mid_job
     - rst_n after the first 32 LLR beats of a 360-beat job, a doorbell in
       the first cycle after reset, then a clean job
     - DR-9
   * - qreset_mid_job
     - A queue reset after the first 32 LLR beats of a job, with a job
       waiting, then a clean job
     - DR-9, R2-3
   * - reset_read_first
     - A register read in the first cycle after rst_n rises, once idle and
       once in mid-job, each against its reset value
     - DR-9
   * - qreset_cpl_drain, qreset_cpl_error
     - A queue reset written while a completion write waits 3,000 cycles for
       OKAY (SLVERR): the entry is not posted, the queue does not halt and
       the next job starts clean in slot 0 with phase 1
     - DR-9, R2-3
   * - doorbell_at_fetch
     - Doorbells as jobs start and prefetch on a two-slot completion ring
     - DR-6
   * - halted_doorbell
     - A doorbell while the queue is halted by a failed completion write
     -
   * - regs_strobes, status_busy_idle
     - Byte strobes on every kind of register field, and STATUS read
       during jobs, between them and while a job waits for a slot
     -
   * - qreset_enable_first, irq_w1c_collision
     - ENABLE written during a drain and an access in the first cycle
       after it, and W1C writes that meet completions, each with the
       checker events that show the collision was reached
     -
   * - irq_read_bounds
     - CPL, FAULT and IDLE enabled while firmware polls JOB_COUNT after
       each of eight doorbells, STATUS until the queue halts on a failed
       completion write, and STATUS over one queue reset and CTRL over the
       next, each cutting a job in mid-run so that the poll runs when the
       drain ends. Each read is held against irq, and a clean job follows
     - DR-7
   * - status_doorbell_fetch
     - STATUS read right after each of 20 doorbells on an idle queue,
       before the fetch, then back to back while the fetch, the completion
       write and four small jobs are in flight
     -
   * - cut_fence_h, cut_fence_y, flush_wstrb
     - No read at or past a read cut after its slack, and only produced
       data strobed while a queue reset drains
     -
   * - stride_zero
     - y_stride and h_stride of 0
     -
   * - rready_stall, rready_window
     - R held off by a stalled array at 64 antennas, and after the H beats
       of 16 antennas, with a read lead of 4,000, 400-cycle write latency
       and 50% backpressure. rready_window runs the same jobs at a read
       lead of 320, so that R waits with the whole window requested
     -
   * - cpl_err_next_job
     - A completion write that fails while the next job runs
     - DR-7
   * - err_cpl_write
     - A completion write answered with SLVERR under 400-cycle B latency:
       halt, FAULT, queue reset, clean job. The firmware reads each entry
       on the interrupt.
     - DR-7, R2-3
   * - err_rd_h_mid
     - SLVERR on the H of a PRB mid-job: ERR_RD, no LLR past the last good
       PRB, and the next job clean
     -
   * - err_rd_dr11
     - SLVERR on the H of PRB p+1 and then on a y beat of PRB p: LLRs stop
       exactly before the y error's RE
     - DR-11
   * - dr5_ant16_y, dr5_layers3_h
     - Chunks next to 4 KB boundaries at ant = 16 and at layers = 3
     - DR-5
   * - order_change_l4, order_change_l8
     - A downdate reorders the remaining layers
     - DR-2
   * - mmse_l2, mmse_l16
     - MMSE at 2 and 16 layers
     - DR-3
   * - mod_mix_64x4, mod_mix_64x16, mod_each_sic_64x2
     - Every modulation, mixed per layer and over many PRB boundaries
     - DR-4, DR-10
   * - ident_sigma_small, ident_sigma_typical, zero_ch_l1, zero_ch_l16,
       zero_user_l16
     - Identical channels and all-zero channels: saturation without wrap
     - DR-8, R2-1, R2-2
   * - caps_64x16, r16x4_caps
     - CAPS reads the build's NUM_ANT and MAX_LAYERS at reset, after a
       write, after a job at the build's limits and in the first cycle
       after rst_n
     -
   * - r16x4_* (see below)
     - The 16x4 build: SIC, MMSE, every modulation, a reordering downdate,
       a read error, a reset in mid-job, queue resets while W beats are
       owed, descriptors over the build's limits and a random session
     - DR-2, DR-9
   * - the other cases of top_tests.txt
     - Antenna counts, layer counts, ties, addresses above 4 GB and
       wrapping, the other error kinds, ring wrap, ENABLE during a job,
       the register map, and 50% backpressure at 300-cycle latency
     -

The reduced builds
~~~~~~~~~~~~~~~~~~

Besides the rated 64x16 build we run gsic_top at NUM_ANT = 16 with
MAX_LAYERS = 4, and at NUM_ANT = 32 with MAX_LAYERS = 8. Their cases are
named r16x4_* and r32x8_* and carry ``build 16x4`` or ``build 32x8`` in
setup.txt, so run_top.sh and the coverage build run each on the testbench
build of its size. The model runs at the same size. It predicts CAPS
(0x0410 and 0x0820, against 0x1040 at 64x16) and completes a descriptor
whose ant exceeds NUM_ANT or whose layers exceeds MAX_LAYERS with
ERR_DESC, in ring order like any other rejected descriptor. The LLRs
themselves do not depend on the build. The CAPS, limits and random cases
are written once in the case generator and registered for every reduced
build, so a new size only adds its own directed jobs.

Every r16x4 case but r16x4_qreset_w_owed (see Status), and caps_64x16,
pass on the current RTL, each run once with ``make top-NAME`` (seed 1) and
once on its own seed with ``dv/tb/run_top.sh NAME``. They used to fail. On
the 16x4 build the LLR bytes went wrong from RE 48, 64 or 80 of a job, or
the sic's reorder twin fired before that, while the same jobs passed on
the 64x16 build. The fault followed MAX_LAYERS and was a stage scalar in
gsic_buf at 4 layers. The RTL also lacked CAPS and the rejection of ant
and layers above the build, which caps_64x16, r16x4_caps and r16x4_limits
stopped at first.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Jobs (every one at 16 antennas)
   * - r16x4_sic, r16x4_mmse
     - SIC at 4 layers 16-QAM over 6 PRBs, MMSE at 4 layers QPSK over 4
       PRBs of 14 symbols
   * - r16x4_mod_mix, r16x4_mod_each
     - 256-QAM, 64-QAM, 16-QAM and QPSK on the four layers of one job over
       12 PRBs at the top of the band, then one job per modulation at 1 to
       4 layers, SIC and MMSE in turn
   * - r16x4_order_change
     - SIC at 4 layers on channels where a downdate reorders the remaining
       layers
   * - r16x4_err_rd_h_mid, r16x4_reset_mid_job
     - The 16-antenna twins of err_rd_h_mid and reset_mid_job
   * - r16x4_qreset_w_owed
     - Eight queue resets, each written in the cycle after the block owes
       W beats, in jobs of 1 to 4 layers whose buffers firmware filled with
       the expected LLRs, at 80% backpressure, then a clean job. It fails
       unless a reset is answered with W beats still owed
       (qreset_w_owed) and a beat without strobes is sent (w_no_strobe)
   * - r16x4_limits
     - Descriptors with ant 32, ant 64, layers 5 and layers 16, each valid
       at 64x16, between five jobs at the build's limits. Each must end in
       ERR_DESC in ring order with no access to its buffers.
   * - r16x4_rand
     - A random session of profile mixed (see Random cases) with every job
       drawn within the build, where a rejected descriptor may also be one
       over the build's limits

The six r32x8 cases pass on the current RTL, each run with
``make top-NAME`` (seed 1) and with ``dv/tb/run_top.sh NAME`` on its own
seed. r32x8_rand also passed on seeds 70000 to 70019 under
``make sweep SWEEP_CASES=r32x8_rand SWEEP_FIRST=70000 SWEEP_COUNT=20``.
Copies of r32x8_sic with one expected LLR bit flipped and of r32x8_caps
expecting 0x0410 both failed on the 32x8 build, so the compare does run at
this size. Only gsic_top is run at 32x8, because no unit testbench has a
32x8 variant.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Jobs
   * - r32x8_sic, r32x8_mmse
     - SIC at 32x8 over 6 PRBs with the four modulations on two layers
       each, MMSE at 32x8 64-QAM over 3 PRBs of 14 symbols
   * - r32x8_sizes
     - Jobs below the build's limits at 16x8, 32x5, 16x1 and 32x2, SIC and
       MMSE in turn
   * - r32x8_caps
     - CAPS as in r16x4_caps, around a 32x8 job
   * - r32x8_limits
     - Descriptors with ant 64, layers 9 and layers 16 between five jobs
       at 32x8 and 32x7, each ending in ERR_DESC in ring order
   * - r32x8_rand
     - A random session of profile mixed within the 32x8 build

The 32x8 build adds one testbench build and six short cases to
``make test``. We timed them with the script behind it,
``python3 dv/coverage/coverage.py --units "" --top "..."``, on the six
r32x8 cases with r16x4_sic, r16x4_limits and r16x4_caps and ``--jobs 2``.
The 32x8 coverage build took 827 s of CPU time, and 694 s in a second
run of the r32x8 cases alone, against 274 s for the 16x4 one. Each r32x8
case took 1 to 4 s of CPU time. The machine was shared at a load of 10 to
20 throughout, which inflates CPU time, so these are upper figures.

Colliding requests
~~~~~~~~~~~~~~~~~~

The interface specification gives the outcome wherever two requests meet on
one register or resource (section Requests that meet). The table gives the
cases that bring each pair together. Most collisions of one exact cycle
depend on the block's internal timing, which the testbench cannot see, so
for those we name the cases that bring the requests close together many
times and the check that fails if the outcome is wrong. Where a checker on
the ports of gsic_regs can see both requests, it counts the cycles in
which they meet, and the case fails with ``covered`` when they never do.
The gsic_regs unit test (``make unit-regs``) sees inside gsic_regs. It
counts the cycles in which a DESC_TAIL write meets a fetch start, a
CPL_TAIL write meets a post, and a queue reset meets a completion response
or a descriptor fetch, and it fails when any of the four is never reached.

.. list-table::
   :header-rows: 1
   :widths: 30 24 46

   * - Requests
     - Cases
     - What fails if the outcome is wrong
   * - A DESC_TAIL write in the cycle a descriptor fetch is issued
     - doorbell_at_fetch, ring_wrap, unit-regs
     - A lost descriptor misses its completion. Firmware writes each
       descriptor just before its doorbell, so a fetch past the tail reads
       a stale entry (zero, or the job eight indices back) and its
       completion does not match. Exact cycle not shown.
   * - A CPL_TAIL write in the cycle a completion is posted
     - doorbell_at_fetch, ring_wrap, req_sequence, unit-regs
     - A lost CPL_TAIL write leaves the waiting job waiting, and a lost
       post leaves ``wait_cpl`` polling, so either trips the watchdog.
       Exact cycle not shown.
   * - A register read in the cycle the register changes
     - every case that runs ``wait_cpl``
     - The firmware model checks the phase of every entry that CPL_HEAD
       shows, so an entry shown before it is in memory fails.
   * - A W1C write to IRQ_STATUS in the cycle the block sets the same bit
     - irq_w1c_collision
     - Firmware writes the W1C of CPL back to back while 44 completions
       land, and gsic_irq_checker fails when an enabled bit's event is not
       followed by irq. The case fails unless the write reaches the
       registers in every cycle from one before a completion response to
       three after it.
   * - A DESC_TAIL or CPL_TAIL write in the first cycle after a queue
       reset ends
     - qreset_enable_first
     - The DESC_TAIL write starts the next job, so a write lost at the end
       of the reset leaves ``wait_cpl`` waiting. The case fails unless the
       write and a read of CTRL are taken in the first cycle in which the
       flush port of gsic_regs reads 0.
   * - CTRL.ENABLE written 0 while a job runs
     - enable_toggle
     - DESC_HEAD, CPL_HEAD and JOB_COUNT are read while ENABLE is 0
   * - A rejected descriptor or a failed fetch behind a running job
     - req_sequence, err_desc_rules, err_fetch
     - Completions are compared in ring order
   * - A job waiting for a completion slot while firmware reads entries
     - req_sequence, ring_wrap, doorbell_at_fetch
     - The scoreboard fails a write to an unread slot
   * - CTRL.QRESET written while a completion write is outstanding
     - qreset_cpl_drain, qreset_cpl_error
     - The B response is held for 3,000 cycles. CPL_HEAD, JOB_COUNT and
       IRQ_STATUS are read during the drain and after it, IDLE before the
       response fails, and after an SLVERR STATUS, IRQ_STATUS.FAULT and
       FAULT_INFO must stay clear
   * - CTRL.QRESET written while a queue reset runs
     - qreset_cpl_drain
     - CTRL and IRQ_STATUS are read during and after the drain
   * - A register write during a queue reset
     - qreset_cpl_drain, qreset_mid_job
     - DESC_TAIL and CPL_TAIL keep their values during the drain and read
       0 after it, RD_LEAD and IRQ_ENABLE take the written value, and an
       ENABLE of 1 written during the drain starts the next job
   * - A DESC_TAIL write while the queue is halted
     - halted_doorbell
     - DESC_TAIL reads the new value, DESC_HEAD, CPL_HEAD and JOB_COUNT do
       not move, the LLR buffer of the posted job keeps the poison byte,
       and the queue reset zeroes DESC_TAIL
   * - A read error and a write error in one job
     - err_rd_wr_both
     - The completion must report ERR_RD
   * - Read errors on H of PRB p+1 and on y of PRB p
     - err_rd_dr11
     - LLRs must stop exactly before the y error's RE
   * - Base or size writes while ENABLE is 1 or IDLE is 0
     - none
     - The outcome is undefined, so there is nothing to check
   * - rst_n asserted during traffic
     - reset_mid_job, reset_read_first
     - The cut job posts nothing and the next job runs clean
   * - Firmware rewrites a pending descriptor
     - none
     - The order is free, and the scoreboard takes one expected outcome
       only, so no case rewrites a pending descriptor
   * - The next job's first reads during the previous completion write,
       and descriptor fetches during a running job (section Writes)
     - back_to_back, req_sequence, doorbell_at_fetch
     - Completions and LLR bytes are compared for every job
   * - A queue reset while write bursts of the running job wait for their
       W data (section Queue reset)
     - qreset_mid_job
     - A burst left without its W data is never answered, so the drain
       hangs (watchdog). The LLR bytes of the discarded job are not
       compared, because the model cannot tell which of them landed.

Random cases
~~~~~~~~~~~~

The cases rand_a to rand_e each draw a whole firmware session from their
seed (dv/model/gsic_model/random_jobs.py), and the model predicts it
like any directed case. A session holds 3 to 16 valid jobs, as many as
fit an estimate of simulated work that keeps one run to a few tens of
seconds, and up to two rejected descriptors among them, each breaking
one rule of the descriptor table. Every field of a valid job is drawn
inside the specification's range: op, ant of 16, 32 or 64, 1 to 16
layers with a modulation each, nsym of 1 to 14, prb_count mostly 1 to 3
and at most 24, prb_first anywhere that fits (often 0 or the top of the
band), and sigma2 either matched to an SNR between -5 and 35 dB or any
nonzero 32-bit code, 1 and 0xFFFFFFFF included. The channels are
Rayleigh, with a few of the corner kinds of the directed cases
(identical columns, an all-zero layer, all zero, ties). The first chunk
of each y, H and LLR buffer lies just below a 4 KB boundary or at a
random beat of a page, below 4 GB, above it, or placed so that the
buffer runs over the top of the 40-bit space to address 0. Strides are
0, exactly one chunk, or one chunk plus a random number of beats. The
rings have 2 to 256 entries at random bases (2 to 8 in rand_b), so they
wrap and the phase flips within a session.

Errors are placed at random: SLVERR or DECERR on one or two beats of a
job's H or y, on one of its LLR write beats, on the beat that holds a
descriptor (only on rings of 8 or more entries, because the error hits
every pass through that beat), and on a completion ring beat past the
first. A completion write error halts the queue. Firmware then reads the
completions posted before it, waits out the halting job with a wide margin
that also covers its reads at a short read lead (section Seed sweeps),
checks STATUS.HALTED and FAULT and the fault registers, resets the queue
and submits again from the first descriptor without a completion. Before
the queue reset it reads STATUS in full, IDLE included. The memory's read
latency is 1 to 1000 cycles, its write latency 1 to 400, its backpressure
0% to 70%, RD_LEAD is left at reset or set to 0, 1, 0xFFFF or 2 to 1000,
and firmware polls or runs on the interrupt. Firmware submits the
descriptors in groups of random size with one doorbell each, sometimes with
ENABLE cleared around the doorbell, and then waits for all, some or none of
the outstanding completions or just idles. It writes a descriptor slot only
after it has read the completion of the slot's previous descriptor. After a
full wait it reads DESC_HEAD, CPL_HEAD and JOB_COUNT. In about a third of
the sessions an rst_n pulse or a queue reset lands at a random time, after
which firmware starts the rings again and submits the jobs it has not yet
sent.

The checks are those of every case: each completion's bits 95:0 in ring
order, every LLR byte, the poison of every byte that no job may write,
the register reads, and the bound protocol checkers. Bytes that a job cut
by a reset may or may not have written are left out. The profiles only
shift the odds: rand_b keeps the rings small, rand_c draws errors more
often, and rand_d places most buffers above 4 GB with longer read latency.
rand_e instead runs 260 to 320 jobs of one PRB and one or two symbols on
rings of 200 to 256 entries, half of them exactly 256, so that both ring
indices wrap and the phase flips at full ring size, and it draws no
reset.

To sweep, ``GSIC_CASE_SEED=N`` replaces the registered seed, for the
drawing and (without a second argument) for the simulation:

.. code-block:: sh

   GSIC_CASE_SEED=2024 dv/tb/run_top.sh rand_c

r16x4_rand draws the same kind of session on the 16x4 build, with ant
always 16 and 1 to 4 layers.

``make sweep`` runs such a sweep through dv/sweep.py, for example

.. code-block:: sh

   make sweep SWEEP_FIRST=50000 SWEEP_COUNT=100 JOBS=3

It runs every case of ``SWEEP_CASES`` (rand_a to rand_e and r16x4_rand
unless given) on ``SWEEP_COUNT`` seeds from ``SWEEP_FIRST`` on (10 seeds
from 1 unless given), ``JOBS`` runs at a time. Two seeds of one case never run at once,
because run_top.sh writes every run of a case into the same folder. The
script prints a line per run and a summary per case, and keeps every
run's log in build/sweep. It fails when a run fails and when a run gives
no verdict, which covers a failed build or generator, a crash and a run
still going after an hour. The sweep is not part of CI.

A seed that showed a fault is registered as a case of its own and listed
in dv/tests/top_tests.txt, so that the fault stays fixed once it is.
rand_c_s13086 and rand_b_s22016 are kept with their faults fixed. Of
the nine seeds that failed in the sweep on commit 70f12a3, eight are kept
with a checker fault fixed and the ninth, rand_c_s50147, with a fault of
the case generator fixed, and rand_a_s60012 from the sweep on commit
21535af with another fault of the generator fixed (section Seed sweeps).

Cover points
~~~~~~~~~~~~

The checkers carry cover properties on the traffic shapes that the tests
are meant to reach. They are counted only in the coverage build of
``make coverage`` (``--coverage-user``), which runs every case of
top_tests.txt on seed 1. The counts below are cycles in which the property
held, summed over the 61 cases that top_tests.txt held when they were
taken. They have not been taken again since.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Cover point
     - Count
   * - 16 read bursts outstanding
     - 43,183
   * - R beat held off by the block (RVALID and not RREADY)
     - 28,389
   * - W beat held off by the memory
     - 7,739
   * - 1-beat read burst
     - 353
   * - read burst ending on a 4 KB boundary
     - 11,806
   * - last W beat of a burst with partial strobes
     - 155
   * - R beat with an error response
     - 8
   * - B response with an error
     - 3
   * - AXI4-Lite write with address and data taken in one cycle
     - 221
   * - AXI4-Lite B held off by the firmware
     - 183
   * - AXI4-Lite R held off by the firmware
     - 9,083

Testbench self-test
-------------------

Before the RTL was complete we tested the testbench once against a
stand-in gsic_top that was not kept, so this self-test cannot be run
again. The mutants of ``make mutants`` now test the testbench against the
real RTL. The stand-in answered the registers, fetched descriptors,
copied beats of y to the LLR buffer and posted completions. Three
hand-written cases (clean jobs with a 4 KB split, read and descriptor
errors on a two-slot ring with 300-cycle B latency, and a reset, a
completion SLVERR and a queue reset) passed with it on seeds 1 to 8, and
so did a copy of the first at 80% backpressure. We then planted
one fault at a time in the stand-in, and every one failed its case with
the message below. The two handshake faults ran on the 80% copy, because
at 20% a short case can see every address taken in its first cycle, and
then there is nothing to drop or change.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Planted fault
     - Caught by
   * - one LLR byte flipped
     - scoreboard, LLR byte mismatch with job and RE
   * - full strobes on the last partial beat
     - scoreboard, poison byte overwritten
   * - an extra write inside an rw region
     - scoreboard, stray write
   * - an LLR beat written again after later beats
     - scoreboard, LLR beats out of address order
   * - completion phase inverted
     - firmware model, phase check
   * - wrong tag in the completion
     - scoreboard, completion mismatch
   * - CPL_HEAD and the interrupt before the B response
     - firmware model, phase check (the entry had not landed)
   * - a job started with no free completion slot
     - scoreboard, unread entry overwritten
   * - cycle count past its limit
     - scoreboard, cycles_max
   * - read burst across 4 KB
     - AXI4 checker
   * - ARLEN 4, ARSIZE 6, ARID 1
     - AXI4 checker
   * - 17 read bursts outstanding
     - AXI4 checker
   * - AWADDR changed and ARVALID dropped before ready
     - AXI4 checker
   * - WLAST on the first beat of a 4-beat burst
     - AXI4 checker
   * - ARVALID high during reset
     - AXI4 checker
   * - BVALID without a register write
     - AXI4-Lite checker
   * - read of the beat before a y region
     - memory model, read outside the regions
   * - LLR write 1 MB past its buffer
     - memory model, write outside the rw regions
   * - completion strobes on bytes past the end of the ring
     - memory model, strobed byte outside the rw regions
   * - wrong ID register value
     - firmware model, register read check
   * - no completion ever
     - watchdog

Before the checkers went in we forced faults from a scratch testbench
file that was not kept: irq held low fails irq_w1c_collision in
gsic_irq_checker, irq held high fails its fall bound, ARCACHE 0000 and
AWPROT 010 fail regs_strobes, a fence over a whole job's buffers fails
cut_fence_h at the first read after the error beat, and RREADY pulled low
for three cycles fails sic_64x4_p17 and stress_bp50 in
gsic_rready_checker.

The rise and STATUS rules were forced the same way, from a scratch file
bound into a separate build. irq inside gsic_regs forced high for four
cycles with no event fails irq_read_bounds in gsic_irq_checker, and
gsic_top's irq alone forced the same way fails it in
gsic_status_checker. irq held low from cycle 200 fails irq_read_bounds on
the first JOB_COUNT read that shows a post. STATUS read data forced to 0
fails status_doorbell_fetch on BUSY during a fetch, and forced to 0x2
fails irq_read_bounds on IDLE during a transfer. Without the forcing both
cases pass in that build.

Lint and formatting
-------------------

``make lint`` checks the testbench too. ``make lint-tb`` builds every unit
testbench, and the top-level testbench with all its bound checkers, under
Verilator ``-Wall``. The package dv/tb/gsic_tb_pkg.sv is shared by tb_rd
and the top-level testbench, and each of them leaves part of it unused, so
dv/checkers/lint_tb.vlt waives those warnings. Every waiver names the file
and matches the whole text of one warning, for example ``Signal is not
used: 'poison'`` under UNUSEDSIGNAL. A waiver therefore stays valid when
lines of the package move, and it does not hide a new warning of the same
rule on another signal. Only the DECLFILENAME waiver matches any class
name, because the package is there to hold classes. With the waiver of
``poison`` taken out, ``make lint-tb`` fails on that field again.

``make format-check`` formats every file of rtl/, dv/checkers/, dv/tb/ and
dv/units/ with verible-verilog-format at its default settings (100
columns, two-space indent, alignment inferred from the file) into
build/format, and it fails on any difference, on any message from the
tool, on a missing tool and on an empty file list. We compare copies
because ``--verify`` reports success for a file that does not parse. The
formal harnesses, the gate-level files and the miters of the mutant
proofs are outside the check.

Where the formatter's layout was hard to read we changed the code instead
of leaving the file out. Verible splits a function call inside a condition
that it has to wrap, puts the body of a ``while`` or ``for`` on the next
line without indent, splits every call in the body of a named property,
and gives a group of declarations that mixes queues and packed ranges one
wide column per part. Long conditions therefore call small functions
(read_due in the memory model) or are nested, a nested call in the
arguments of ``$sformatf`` is evaluated into a local string first,
declaration groups with queues are written flush left, and such loop
bodies have begin and end. In the checkers, payloads and sampled
expressions are named wires, so that each assertion fits on a line:
``held_until_ready`` in the AXI4 and AXI4-Lite checkers, ``ar_request``,
``ar_free`` and ``cut_carried`` in gsic_rd_checker (which now takes its
clock and reset from defaults, like gsic_regs_checker), and the expected
next counts of the counter twins in gsic_regs_checker, which ``$past``
samples whole. Each rewrite checks the same property as before. A long
``$sformatf`` still gets one argument a line, and a ``$stable`` or
``$past`` in a named property, or in an assertion longer than a line,
still spreads over three lines.

``verible-verilog-lint`` is not part of any target. With its default rules
it reports the findings below on every file of rtl/ and on dv/checkers/,
dv/tb/ and the unit testbenches. None of them is waived or fixed.

.. list-table::
   :header-rows: 1
   :widths: 30 8 10 52

   * - Rule
     - RTL
     - Testbench
     - What it asks for
   * - explicit-parameter-storage-type
     - 440
     - 60
     - a type on every parameter and localparam
   * - unpacked-dimensions-range-ordering
     - 72
     - 8
     - ``[N]`` in place of ``[0:N-1]``, which Verilog-2005 does not have
   * - always-comb
     - 66
     - 0
     - ``always_comb`` in place of ``always @*``, SystemVerilog only
   * - explicit-function-lifetime
     - 26
     - 0
     - ``automatic`` or ``static`` on every function outside a class
   * - line-length
     - 24
     - 65
     - no line over 100 columns, where these are expressions and format
       strings that the formatter leaves whole
   * - parameter-name-style
     - 11
     - 137
     - typed constants in CamelCase or in capitals without inner
       underscores, where the project writes GRAM_MAX
   * - plusarg-assignment
     - 0
     - 1
     - ``$value$plusargs`` in place of ``$test$plusargs`` (the memory
       model's ``+trace_axi``)

Status
------

Every case of dv/tests/top_tests.txt runs in ``make test`` against the
RTL, in the coverage build since the tests and the coverage share one run
(see Coverage), with seed 1 for the random initial state and the
backpressure streams. In the last full run (``bash .ci/run`` in a clean
clone with an empty HOME, on commit 9b77142) 131 of 132 passed: 111
top-level cases at 64x16 and 16x4, 15 unit tests, the model tests and
the accuracy, formal, coverage and mutant checks. The one failure,
r16x4_qreset_w_owed, is known and listed (README, Known issues). The
cycles of the rated slots, with 100-cycle read latency and 20%
backpressure, are in the README, section Measured results.

A real interconnect does not answer every read in exactly 100 cycles, so
sic_64x4_p273_spread runs the same slot with each read burst's latency
drawn from 80 to 120 cycles and 20% backpressure. On seed 1 it took 119
cycles fewer than at a fixed 100 cycles, with the same count in
``make top-sic_64x4_p273_spread`` and in the coverage build that
``make test`` runs. Counted from the AR and R handshakes of a run with
``+trace_axi``, up to 16 read bursts were outstanding, and 12 to 16 in 96%
of the cycles. With the same build ``make top-sic_64x4_p273`` kept its
count, so the latency range leaves the fixed-latency cases as they were.

Two cases came after that run, with the window bound of the RREADY checker
and the strobe rule of the AXI4 checker, and each was run alone with
``dv/tb/run_top.sh NAME`` on its own seed and with ``make top-NAME``.
rready_window passes. On its seed 143 R was held by a stalled array in
3,312 cycles, in three of them with the whole 16 beats that its window
leaves above the landing FIFO waiting in memory (3,332 and four on seed
1), and a copy of the checker (not kept) with the bound one beat lower
fails it. rready_stall, run again, held R with at most 35 y beats waiting
against its bound of 40.

r16x4_qreset_w_owed fails on ``checker event w_no_strobe never happened``
and is listed in dv/tests/known_failures.txt. On seed 1, seven of its
eight queue resets were answered while the block still owed 1 or 2 W
beats (four of eight, with up to 3 beats, on the case's seed 412), and
the block sent every one of them with its strobes set. Without the
w_no_strobe line the case passes on seed 1, with every byte of the
prefilled buffers and of the clean job matching, so those beats carried
LLRs the block had produced. A port monitor that was not kept traced W in
this case and in r16x4_sic, r16x4_mod_mix, r16x4_rand, sic_64x4_p2,
qreset_mid_job and back_to_back. WVALID never fell inside a burst or
between an AW and its first beat, so the block appears to issue AW only
once the data of the whole burst is ready, and to keep that data through
a queue reset. If so, the beat without strobes of section Queue reset
cannot be reached from the ports.

The four-state reset run and the gate-level case are described in
section Gate-level and four-state checks.

Seed sweeps
~~~~~~~~~~~

The random cases were swept over consecutive seeds with
``GSIC_CASE_SEED=N dv/tb/run_top.sh NAME``, the script behind
``make top-NAME``, at most two runs at a time. Two faults of the block
came up. Each is kept as a case of its own with the seed that showed it,
and each is fixed in the RTL, with a unit-level check in tb_rd or tb_regs
that fails on the old RTL.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Fault and fix
   * - rand_c_s13086
     - A completion write answered with DECERR halted the queue while the
       next job had already started. That job ended but was never posted,
       and STATUS.IDLE, which required no job at all, stayed 0 for good.
       gsic_regs now derives IDLE from BUSY, which leaves out a job that
       ended while halted, so a halted queue reads 0xE once nothing is in
       flight.
   * - rand_b_s22016
     - With RD_LEAD 0 at 64 antennas a y burst cut at 4 KB ended halfway
       through an RE. That RE could not be consumed before the next burst,
       and the next burst waited for an empty window, so the reads stopped
       and the job hung. gsic_rd now lets one burst out whenever less than
       one RE is waiting. Seed 23007 of rand_b hung the same way with
       RD_LEAD 23 on a 10-layer job.

With the read fix alone, rand_a seeds 13000 to 13010 and rand_b seeds
23000 to 23020 passed. With the IDLE fix alone, rand_c seeds 13000 to
13060 passed except seed 13029, which hung the rand_b_s22016 way, with
RD_LEAD 0. With both fixes, rand_c seeds 13029, 13009, 13022, 13037 and
13052 (the ones that draw a completion write error), rand_b seeds
23001, 23002 and 23007, and seeds 41001 to 41004 of all five random
cases passed.

Before the fixes, an earlier sweep ran the final drawing code on seeds
13000 to 13112 of rand_a and rand_c and 23000 to 23049 of rand_b, rand_d
and rand_e, 376 runs in all, from a copy of the generator that draws 0xFFFF
where the case would draw an RD_LEAD of 0 or 1, so that the known hang did
not cost every tenth run. Five runs failed, all hangs of the rand_b_s22016
kind with RD_LEAD 23 or 37 and nothing outstanding, and the other 371
passed. Among the passing runs 17 had a completion write error and
recovered, and 45 had an rst_n pulse under traffic.

The sweep also found two slips of our own, now fixed. The model did not
allow for the job that starts while a failing completion write waits for
its response, so it expected poison where that job had written LLRs. The
gsic_regs checker's BUSY_CYCLES assertion looked back into a one-cycle
rst_n pulse.

The first sweep through dv/sweep.py, the script of ``make sweep``, ran in a
clean copy of commit 70f12a3, three runs at a time, first on 100 seeds
from 50000 and then on 100 from 50100. So seeds 50000 to 50199 of each
of rand_a to rand_e ran once, 1,000 runs in all. Every run gave a
verdict, 991 passed and 9 failed. The failing seeds are kept as cases of
their own, and each failed the same way on seed 1, the seed of
``make test``. Eight of them came from a fault in the gsic_rd checker,
now fixed, and the ninth from a fault of the case generator.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Failure and outcome
   * - rand_e_s50012, rand_e_s50050, rand_b_s50053, rand_a_s50057,
       rand_c_s50057, rand_e_s50111, rand_e_s50113, rand_c_s50139
     - The gsic_rd checker stopped the run with "gsic_rd: y window above
       its limit". In each, a 64-antenna job with RD_LEAD 0 or 1 was cut
       by SLVERR or DECERR. At a window W of 0 the interface specification
       still lets one burst out while less than one RE waits, so up to 5
       beats (10 half-beats in the checker) can be requested but not
       consumed at 64 antennas. In rand_a_s50057 the count stood at 10
       half-beats after the cut. The beats past the cut are dropped and
       never consumed, so the count stays there until the next job_start
       clears it. In the job_start cycle the checker took its allowance
       from cfg_ant, which already names the next job, and where that job
       had fewer antennas (16 in rand_a_s50057) the allowance fell to 8
       half-beats and the bound fired on the previous job's count. The
       RTL kept within the limit of the job it was running. The checker
       now keeps the antenna code, lead and layers from job_start, takes
       W from them instead of from the RTL's register, and a new
       assertion (window_limit_matches) checks that register against W on
       every y burst. All eight cases pass with ``make top-NAME``. In
       ``make unit-rd`` the job lead0_page_cut_64x1, followed by a
       16-antenna job, repeats the fault, and the old checker fails on it.

The ninth, rand_c_s50147, now passes on seed 1 (``make top-rand_c_s50147``)
and on its own seed. It failed because STATUS read 0xD (BUSY, HALTED,
FAULT) where firmware expected 0xE, because firmware waited 47,230 cycles
for the job that would halt the queue, and at RD_LEAD 0 with 262-cycle read
latency and 52% backpressure that job was still reading. The wait allowed
four times the job's array work but nothing for a read stream slower than
the array.

The generator now adds the read stall whenever the read lead (160 at
reset) is shorter than one read round trip, which is the read latency
plus the AR handshake and four R beats at the drawn backpressure, because
only a lead that long keeps the array fed. The y window W of the read
lead rule then allows max(1, W / 4) bursts of 4 beats in flight, at most
16. We count every y chunk as its beats in bursts of 4 plus one more for a
4 KB cut, and one round trip for each PRB's H and for the descriptor
fetch. For the halting job of rand_c_s50147 (SIC 64x10, 2 PRBs of 11
symbols) that is 157 round trips of 272 cycles, and the wait becomes
89,934 cycles. Run again alone after the queue reset, the same job
reported 44,305 cycles in its completion. Every other registered random
case draws case files identical to those of the old generator, so its
wait is unchanged.

The sweep was repeated on the RTL of commit ae7f228, which has the
reduced builds, the register changes and the registered antenna decode
of gsic_rd, on fresh seeds from 60000 and with r16x4_rand beside rand_a
to rand_e. Every run went under ``nice -n 19``, two at a time, on a
machine shared with four layout runs and other builds. To size it we
first ran each case once on seed 60000 with
``make sweep SWEEP_FIRST=60000 SWEEP_COUNT=1 JOBS=2`` on commit 21535af,
whose RTL is that of ae7f228. Those runs took 7
to 12 s, apart from the first run at each size, which built its
testbench (rand_a, rand_b and r16x4_rand, 81 to 119 s). At that rate
100 seeds of each case would take under an hour, so we ran
``make sweep SWEEP_FIRST=60001 SWEEP_COUNT=100 JOBS=2`` on the same
commit. It took 99 minutes, because for a while the layout runs held
most of the machine and single runs took up to 259 s. With the generator
fixed (see below), ``make sweep SWEEP_FIRST=60101 SWEEP_COUNT=20 JOBS=2``
and ``make sweep SWEEP_FIRST=60121 SWEEP_COUNT=10 JOBS=2`` then ran on
commit 54bc60f, whose RTL is the same. So every case ran once on each seed from
60000 to 60130.

.. list-table::
   :header-rows: 1
   :widths: 20 30 14 14 14

   * - Case
     - Seeds
     - Runs
     - Passed
     - Failed
   * - rand_a
     - 60000 to 60130
     - 131
     - 130
     - 1 (seed 60012)
   * - rand_b
     - 60000 to 60130
     - 131
     - 131
     - 0
   * - rand_c
     - 60000 to 60130
     - 131
     - 131
     - 0
   * - rand_d
     - 60000 to 60130
     - 131
     - 131
     - 0
   * - rand_e
     - 60000 to 60130
     - 131
     - 131
     - 0
   * - r16x4_rand
     - 60000 to 60130
     - 131
     - 131
     - 0

Every run gave a verdict, and 785 of the 786 passed. The one failure,
rand_a on seed 60012 in the first range, was a fault of the case
generator, and the seed is kept as rand_a_s60012. No run showed a fault
of the RTL, the testbench or the model, so nothing was added to
dv/tests/known_failures.txt.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Failure and outcome
   * - rand_a_s60012
     - The testbench's register compare stopped the run at cycle 59,180
       on firmware line 57 with "FAIL rand_a: register 00c read 0000000d,
       expected 0000000e under mask ffffffff". STATUS read BUSY, HALTED
       and FAULT where firmware expected IDLE, HALTED and FAULT. The
       completion write of a rejected descriptor (prb_count 274) was
       answered with SLVERR and halted the queue. The MMSE 64x2 job
       behind it, 3 PRBs of 4 symbols, had been submitted with it, started
       while the write waited for its response, as the interface
       specification allows, and at RD_LEAD 1 with 132-cycle read latency
       it was still running. Firmware had waited out only the halting
       entry, and a rejected one adds nothing to the margin of 8,960
       cycles. Run again after the queue reset, the same job reported
       11,284 cycles in its completion. This was a fault of the case
       generator. Its wait now also covers the entry behind the halting
       one when that was submitted, with the same allowance of four times
       the array work plus the read stall, which gives 43,672 cycles
       here. ``make top-rand_a_s60012`` (seed 1) now passes, and so does
       ``dv/tb/run_top.sh rand_a_s60012 60012`` on the case's own seed. With the old generator it failed on
       seed 1 the same way.

The fix changes the waits of two registered cases and no other.
rand_c_s13086 waits longer in five of its eight recoveries (the longest
from 89,250 to 175,506 cycles), and in rand_c_s50147 the second wait
grows from 89,934 to 392,606 cycles, because the SIC 32x12 job of 22
PRBs behind its halting job also reads one burst at a time at RD_LEAD 0.
``make top-rand_c_s13086`` and ``make top-rand_c_s50147`` both pass
with the new waits. The model test
test_halting_wait_covers_job_behind fails on the old generator and
passes on the new one.

CI run time
~~~~~~~~~~~

CI must end well inside its two hours on a machine with as few as two
cores. ``bash .ci/run`` runs ``make lint`` and ``make elab`` under bash's
``time``, which prints their wall, user and system seconds, and then
``make test`` with ``JOBS`` set to the number of cores. In ``make test``
the unit and top-level tests run once, ``JOBS`` at a time, in the
coverage build, while the model tests and the accuracy, formal and mutant
checks run one after another beside them. Each unit and top-level test
used to run twice, once in the plain builds of run_top.sh and of the
Makefile's unit rule and once more for coverage, so the plain builds and
the second runs are gone.

dv/run_tests.py prints the wall and CPU time of every test and ends with
a table of its steps: the tests (with their builds and the coverage
report), the model tests and each check. CPU time is the user plus
system time of a step's processes and of every child they waited for,
which hardly depends on the number of cores. Two cores therefore need at
least half the total CPU time. As long as the steps keep at least one
core busy, which they do, the whole CPU time is an upper bound, to which
the lint, elab and package install times are added. Every test keeps its
own limit of 2,400 s wall. The tests step as a whole has none, because
on two cores it runs far longer than that, and each other check has a
limit of 5,400 s, because on two cores the mutants share the machine with
the tests for most of their run.

The last full run took 32 minutes of wall time with ``JOBS=4`` on 8
cores that four layout runs shared (``bash .ci/run`` under
``/usr/bin/time``, commit 9b77142). The CPU time of its steps is given
below as ``make test`` reported it.

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Step
     - CPU time
   * - Tests, with their builds and the coverage report
     - 4,170 s
   * - Mutants
     - 2,394 s
   * - Formal
     - 130 s
   * - Accuracy
     - 74 s
   * - Model tests
     - 5 s
   * - ``make test`` in all
     - 6,773 s

Lint and elab took another 104 s of wall time. On two cores that bounds
the run to between 58 minutes and just under two hours of wall time, and
since the tests and the mutants each keep both cores busy for most of
their span we expect it near the lower end. The run has not been made
under ``taskset`` on two cores.

Gate-level and four-state checks
--------------------------------

Two release checks run outside the per-landing CI, like ``make pnr``.
Both use the netlist that ``make gate-netlist`` writes, at full size to
build/gate/64x16/gsic_top_netlist.v and at a reduced size
(``GATE_NUM_ANT``, ``GATE_MAX_LAYERS``) to a folder of its own. The release
runs use the 16 x 4 build. Yosys maps gsic_top from rtl/gsic.f to generic
gates and keeps the hierarchy and the RAM wrappers, which stay black boxes
with their parameters, so every simulation of the netlist uses the
wrappers' behavioural bodies from rtl/ (implementation document,
section Gate-level netlist). The netlist is rebuilt whenever a file
under rtl/ is newer, and is never committed.

``make gate-reset`` runs dv/gate/gsic_gate_reset_tb.v in Icarus Verilog,
where every flop starts at X, first on the RTL and then on the netlist.
The harness drives every input of gsic_top to a known idle value, holds
rst_n low for 8 cycles and releases it. It then idles for 32 cycles,
reads the whole register map back over AXI4-Lite and idles for 32 more,
and at every falling edge it checks the outputs below.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Outputs
     - Check
   * - Every valid and ready of the AXI4 master and the AXI4-Lite slave,
       and irq
     - Low while rst_n is low, and 0 or 1 at every edge after it rises
   * - s_axil_bresp and s_axil_rresp
     - 0 or 1 at every edge after rst_n rises
   * - AR, AW and W payloads (IDs, addresses, lengths, attributes, WDATA,
       WSTRB, WLAST) and s_axil_rdata
     - Known while their valid is high. AXI defines a payload only with
       its valid, so it may stay X while the valid is low, and the harness
       only counts those cycles
   * - s_axil_rdata with RVALID high
     - Equal to the register's reset value from the interface
       specification, with RRESP OKAY

The valids, readies and irq are sampled in every cycle, so an X on one of
them reaches the rest of the SoC, and we hold the AXI4-Lite response codes
to the same rule. A run fails on any X or Z on a control
output, on a read without a response within 64 cycles, and when Icarus or
the netlist is missing.

``make gate-test`` runs one top-level case on the netlist with Verilator
through dv/gate/gate_test.sh. The case must be of the netlist's build (its
setup.txt line ``build 16x4``, or none at 64 x 16), and ``GATE_CASE``
chooses it, by default ``r16x4_sic`` at 16 x 4 and ``small_smoke`` at
64 x 16. The script builds into build/gate/<size>/ the testbench of dv/tb/
at the same size, with the memory and firmware models, the scoreboard and
the two port checkers, unchanged, around dv/gate/gsic_gate_top.v. The unit
checkers look at signals inside the units, which the netlist no longer
has, so they are left out. As in the RTL runs, every flop starts random,
the seed is ``SEED`` and the case passes only when every completion and
LLR byte matches the model. The port checkers are the AXI4, AXI4-Lite and
read-cut checkers (dv/checkers/gsic_top_bind.sv, shared with the RTL runs). The RREADY checker of the
RTL runs is left out, because it also watches the y stream inside
gsic_top.

The release run on commit 40ba9bf gave these results. Its RTL differs
from that of the last full CI run (commit 9b77142) in comments only:

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Check
     - Result
     - Notes
   * - ``make gate-reset GATE_NUM_ANT=16 GATE_MAX_LAYERS=4``, RTL and
       netlist
     - pass
     - 134 edges checked in each, every control output known, every
       register (CAPS included) read back at its reset value
   * - ``make gate-test GATE_NUM_ANT=16 GATE_MAX_LAYERS=4`` (``r16x4_sic``,
       seed 1)
     - pass
     - 1 completion and 17,916 LLR bytes match the model

An earlier run, on RTL that carried the fixes for the 16 x 4 build (in
gsic_buf, gsic_ldl, gsic_order, gsic_rd and gsic_sic) but neither CAPS
nor gsic_core, gave the results below, the full-size reset check among
them.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Check
     - Result
     - Notes
   * - ``make gate-reset GATE_NUM_ANT=16 GATE_MAX_LAYERS=4``, RTL
     - pass
     - 131 edges checked
   * - ``make gate-reset GATE_NUM_ANT=16 GATE_MAX_LAYERS=4``, netlist
     - pass
     - 131 edges checked, every control output known, every register read
       back at its reset value
   * - ``make gate-reset`` (64 x 16), RTL and netlist
     - pass
     - 131 edges checked in each
   * - ``make gate-test GATE_NUM_ANT=16 GATE_MAX_LAYERS=4`` (``r16x4_sic``,
       seed 1)
     - pass
     - 1 completion and 17,916 LLR bytes match the model
   * - ``dv/gate/gate_test.sh 16x4 NAME`` on seven more cases
     - pass
     - ``r16x4_mmse``, ``r16x4_mod_mix``, ``r16x4_mod_each``,
       ``r16x4_order_change``, ``r16x4_err_rd_h_mid``,
       ``r16x4_reset_mid_job`` and ``r16x4_rand`` (16 completions), each
       with its own seed
   * - ``dv/gate/gate_test.sh 16x4 NAME`` on ``r16x4_caps`` and
       ``r16x4_limits``
     - fail
     - The RTL they ran on has no CAPS register and no descriptor limits
       of the build's size, so CAPS reads 0 and an oversized job is read

On the netlist, as on the RTL, the AR and W payloads of the AXI4 master
stay X while their valids are low, which AXI allows. No X came out of the
netlist that the RTL had hidden. The flops with an enable or a synchronous
reset are plain flops behind muxes in the netlist, so an X condition
reaches the flop there instead of keeping its old value.

We checked that both runs can fail. With the reset of ``bvalid_reg``
removed from gsic_regs_axil on a scratch copy of rtl/, the RTL run
reported s_axil_bvalid as X at every edge after reset. With the reset mux
of ``bvalid_reg`` taken off ``gsic_regs_axil_netlist`` on a scratch copy of
the 16 x 4 netlist, the netlist run reported s_axil_bvalid as X at all
130 edges after reset.

Not run: ``make gate-test`` on the 64 x 16 netlist. The release test is the
16 x 4 one, whose Verilator build alone took long (implementation document,
section Gate-level netlist), and the full-size netlist has about three
times its cells.

Coverage
--------

Coverage comes from Verilator's own instrumentation. ``make coverage``
runs dv/coverage/coverage.py, which builds the top-level testbench and
every unit testbench from their usual file lists with
``--coverage-line --coverage-user`` added, runs every case of
dv/tests/top_tests.txt and every unit test on seed 1, ``JOBS`` at a
time, and merges the data of the passing runs with ``verilator_coverage``.
A case whose setup.txt holds a ``build NxL`` line (NUM_ANT x MAX_LAYERS,
for example ``build 16x4``) runs on a top-level build of that size, made
with ``-GNUM_ANT=N -GMAX_LAYERS=L`` on gsic_tb_top into
build/coverage/top_NxL when the first such case needs it, and its data is
merged with the rest. A failing run writes no data, so it adds nothing to
the figures and fails the target by itself. Everything lands in
build/coverage, where uncovered.txt lists the missed points and
annotate/ holds the annotated sources.

``make test`` runs every unit and top-level test once, in this coverage
build, and takes each test's pass or fail from that run. The script then
writes the verdicts to a file instead of failing on them, and
dv/run_tests.py judges each one against dv/tests/known_failures.txt like
any other test, so a listed failure stays known and is not counted again
as a coverage failure. The coverage check itself still fails on a missed
target, on an exclusion that is hit or matches nothing, on a build that
fails and on a run of fewer tests than the full lists.

The target is 90% of the RTL's line points and 90% of its branch points,
with every cover property hit. Verilator puts a line point on each block
of statements (the body of an always block, or one arm of an if or a
case) and a branch point on each arm of an if, a case and a ``?:``
operator. We merge a point over every instance of its module and over
the unit and top-level builds of every size, so it counts as covered
when any instance reached it in any passing run. Only files under rtl/
enter the figures. gsic_top.v, gsic_core.v and gsic_rd.v hold only
wiring and instances, so they have no points, and code in a generate
branch that no build elaborates has none
either.

dv/coverage/exclusions.txt takes points out of the figures, one point a
line with its reason. Only points that no stimulus of the rated build can
reach belong there. The script fails when an excluded point is hit and
when an exclusion no longer matches a point, so the list can neither
hide reachable code nor go stale. It holds five points. Two are default
arms of fully decoded state registers, one is an engine mode that no
client issues, and two are conditions that the design rules out.

Cover points
~~~~~~~~~~~~

Next to the checker cover properties of the test plan, the coverage build
binds dv/checkers/gsic_cover.sv to gsic_top. It holds cover properties
only, on the inter-unit signals of gsic_top and gsic_core and on five
queue signals inside gsic_regs, and shows that the situations the test
plan aims at do occur inside the RTL.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Group
     - Cover properties
   * - Job shapes
     - A job starts at 16, 32 and 64 antennas, at 1 and 16 layers, in SIC
       and in MMSE, with 1 and 14 symbols, with 273 PRBs, with each
       modulation on layer 0, and with y above 4 GB
   * - Results
     - job_done with OK, ERR_RD and ERR_WR. Completion entries with
       ERR_DESC, with ERR_FETCH and with phase 0. A completion write error
       and a rising irq
   * - Queue (DR-6)
     - A validated job waits for a completion slot. A validated descriptor
       is held while a job runs. ENABLE is 0 while a job runs
   * - Resets (DR-9)
     - A queue reset starts. flush is high with reads outstanding, with
       writes outstanding, and while a completion response arrives.
       rst_n falls with reads outstanding. A register write and a
       register read are accepted in the first cycle after reset
   * - Read errors (DR-11)
     - A descriptor fetch error, an H landing with an error, and a cut
       that moves lower while set
   * - Streams (DR-1, DR-5)
     - The array holds off the y stream. The array writes a slot of the
       next z group in the cycle the sic takes a higher slot of the
       current group. A write burst of 1 to 3 beats ends on a 4 KB
       boundary
   * - Numerics (DR-2, DR-8)
     - A SIC stage whose layer is not its stage index, a stage with the
       zero flag, a saturated reciprocal, and an estimate with zero scale

Results
~~~~~~~

The last full run (section Status) passed ``make coverage``, and its
totals are in the README, section Measured results. Its per-file figures
were not recorded. The figures below come from an earlier
``make coverage`` run inside one ``make test`` on seed 1, when
dv/tests/top_tests.txt held 74 directed and random cases and there were
10 unit tests, all of which passed. It took 25 minutes on 8 cores shared
with the other checks. The line and branch targets were met and all 54
cover properties were hit (11 in the checkers and 43 in gsic_cover.sv).
Every RTL file not in the table reached 100% of its line and branch
points.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - RTL file
     - Line points
     - Branch points
   * - gsic_ldl.v, measured before gsic_ldl_seq.v was split from it
     - 54 of 54
     - 117 of 122 (95.9%)
   * - gsic_order_chain.v
     - 33 of 33
     - 46 of 47 (97.9%)
   * - gsic_order_filter.v
     - 32 of 32
     - 93 of 94 (98.9%)
   * - All files with points
     - 672 of 672 (100.0%)
     - 1,079 of 1,086 (99.4%)

The table gives each of the seven uncovered branch points with the
stimulus that would reach it. None of them is excluded, because none is
known to be unreachable.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Missed point
     - Why, and the stimulus that would reach it
   * - gsic_ldl_seq.v lines 446, 466, 507 and 518 (else)
     - The sequencer never stalls in the one-cycle states ST_LDL_HV,
       ST_W_SV, ST_T_ACC and ST_Q_SV. flush holds issue_fire low, so a
       queue reset that starts in one of those cycles reaches each of
       them. An engine unit test that sweeps the flush cycle over one
       inversion would.
   * - gsic_ldl_seq.v line 552 (else)
     - gsic_order always waits for the engine when it becomes ready. A
       flush in that cycle lowers cmd_ready and reaches it, as above.
   * - gsic_order_chain.v line 431 (cond_then)
     - No selected P diagonal is negative. A downdate whose rounding takes
       a small diagonal below zero would reach it. ident_l3_recip_sat
       saturates the reciprocal of E through a diagonal that rounds to
       zero, not below it.
   * - gsic_order_filter.v line 523 (if)
     - No est_shift above 63 is clamped. A layer with a channel of a few
       LSB beside full-scale layers would need it.

Not run: toggle, expression and FSM coverage, seeds other than 1, and any
coverage of the gate-level netlist.

Formal proofs
-------------

Four SymbiYosys proofs cover the handoffs where a simulation is least
likely to land on the bad cycle: who owns a buffer, the order of a stream,
and nothing lost or written twice. A fifth covers the two 32-bit counters
of gsic_regs, whose saturation no simulation reaches. Each harness
(dv/formal/gsic_fv_*.sv) instantiates one unit, plays its neighbours with
small models driven by free inputs, and states the properties as immediate
assertions, which is the form sby reads through read_slang. ``make
formal`` runs every .sby file in dv/formal, leaves each log in
build/formal and fails unless every proof ends in PASS.

.. list-table::
   :header-rows: 1
   :widths: 14 44 18 12 12

   * - Proof
     - What it proves
     - Size
     - Engine and kind
     - Result and CPU time (``make formal``)
   * - regs_axil
     - gsic_regs, AXI4-Lite slave. Nothing is accepted or answered in
       reset. At most two requests of each kind are open, and every B or
       R answers a request. Each write reaches the registers once with
       its own address, data and strobes, and each read samples its own
       address once, before its response. B and R hold until taken, carry
       OKAY, and come within two cycles once their channel is free.
     - Whole unit, register read data left free
     - abc pdr, unbounded
     - PASS, 3 s
   * - regs_counters
     - gsic_regs, cycle counters. BUSY_CYCLES grows by exactly one in
       each cycle that follows a busy one until it is all ones, and then
       holds, so only rst_n clears it and a queue reset keeps it. The
       job's count is 0 after a start, grows by one in each running cycle
       except the one in which the job ends, stops at all ones, holds
       while no job runs, and is the cycles field of the completion entry
       built from it.
     - Whole unit with the harness of regs_axil, counters at 32 bits,
       every input free, register read data left free
     - smtbmc yices, k-induction at depth 3, unbounded
     - PASS, 1 s
   * - sched_handoff
     - gsic_sched, PRB pipeline. An H bank is free only when no
       unfinished PRB sits in it, and every Gram and z op reads the
       landed, clean H and the coefficient set of its own PRB. The L ops
       of each RE follow in detection order into the slot of that RE, and
       the sic only takes a full slot holding the RE it expects. One Gram
       or inverse uses the Gram store at a time, and a set is refilled
       only after its release. Groups hold REs of one PRB in order.
       llr_end and job_done come only when every RE before the cut has
       gone through, with nothing outstanding and the right status. The
       sched never idles more than one cycle while no neighbour owes it
       anything.
     - 4 layers, 1 to 3 PRBs, 1 or 2 data symbols
     - smtbmc bitwuzla, k-induction at depth 4, unbounded
     - PASS, 111 s
   * - sic_reorder
     - gsic_sic_reorder, RE interleaver. Every estimate written is popped
       exactly once, in launch, slot and layer order, with its own
       layer's scalars and est_last. No cell or scalar entry is read
       before its write or written again before it is read, and the
       stage loop never writes a half the reorder has let go.
     - 4 layers, groups of 1 to 16 REs
     - smtbmc bitwuzla, k-induction at depth 4, unbounded
     - PASS, 17 s
   * - wr_burst
     - gsic_wr, AXI4 write channel. Every AW is an INCR burst of 1 to 4
       beats of 128 bytes on ID 0, aligned and inside one 4 KB page. Each
       W burst has exactly its AW's length with WLAST on its last beat, W
       runs at most one burst ahead of AW, and AW and W hold until taken.
     - 16-bit AXI address
     - smtbmc bitwuzla, k-induction at depth 4, unbounded
     - PASS, 4 s

None of the proofs is bounded, because every one ends in a passing
induction step or a pdr invariant. regs_counters needs no invariant,
because each of its assertions follows from the counters' own next-state
logic, and it runs at depth 3. We tried abc pdr on it first, and pdr was
still adding clauses after four minutes, because it has to learn a 32-bit
increment bit by bit. The three other smtbmc harnesses carry induction
invariants, which tie the harness records to the unit's registers so that
the step cannot start from a state that reset never reaches. They sit in an
``ifndef FV_PROPERTIES_ONLY`` block ahead of the properties. abc pdr finds
its own invariant.

Two of the proofs bound progress. regs_axil limits the wait for a
response. sched_handoff counts the cycles of a job in which nothing
happens at the ports of gsic_sched although no neighbour owes it
anything. gsic_rd owes a landing, and rd_done unless it waits for a free
bank. The array owes an accept or a result unless its next result waits
for a full slot, and the sic owes a take, a release or an LLR for what it
was given. The count never passes one. Because every kind of handshake
happens a bounded number of times per job, a job of the proof's size
whose neighbours answer always ends.

The harnesses assume what they do not check about the neighbours they
model, and these assumptions have no twin:

- regs_axil: the master holds AW, W and AR with their payload until taken.
- sched_handoff: the job's layers, PRB count and symbols stay fixed during
  a job, each inverse delivers a permutation of the layers, and gsic_rd
  sets the cut at or before any PRB whose H read failed. The models also
  fill and land H in PRB order, finish array results in order and take
  slots in order.
- sic_reorder: the layer count stays fixed, and each group has 1 to 16
  REs and a permutation of the layers.
- wr_burst: LLR transfers of 1 to 8 bytes held until taken, a 128-byte
  aligned LLR region fixed during a job, 16-byte aligned completion slots
  requested only between jobs, and B held until taken.

Each property also exists as concurrent SVA, which Verilator checks in
simulation at full size. The twins are the gsic_*_formal_checker modules
at the end of the unit checker files in dv/checkers (sched, sic and wr),
each bound to its unit and stated on its ports and named registers. The
twins of regs_axil and regs_counters sit in gsic_regs_checker itself,
after its own assertions.
They rebuild the harness records from the ports, and where the harness
follows one word or burst picked by the solver, the twin picks one with a
private LFSR. A few properties of regs_axil and wr_burst were already in
the unit checker, and the module's heading names them. For sched_handoff
the induction invariants that rest only on gsic_sched's registers and on
the twin's own records are twinned too. The other induction invariants
refer to the harness models and have none. The twins are compiled into
every unit build and the top-level testbench, so they run in ``make test``
through unit-regs, unit-sched, unit-sic, unit-wr and every top-level case.
When the twins were bound, those four unit tests and the 61 cases that
dv/tests/top_tests.txt then held passed (run_top.sh, seed 1) with no twin
firing, and the twins have run in every ``make test`` since. The
twins of regs_counters came later and have run in unit-regs,
unit-regs_16x4, regs_access, ring_wrap and err_desc_rules, where none
fires. A one-line change to either counter's increment makes
a_busy_cycles_step or a_job_cycles_step fire in unit-regs, and leaves
regs_counters undecided instead of PASS.

Traceability
------------

The tables map each requirement and each rule of the interface
specification that verification needs to what checks it. A top-level case
is named as in dv/tests/top_tests.txt and runs in ``make test``. A unit
testbench is named by its make target (``make unit-regs`` runs tb_regs).
Checker assertions are named by their label and file under dv/checkers,
and proofs by their .sby file under dv/formal, run by ``make formal``. An
entry counts only where we read what the check asserts. A rule that
nothing checks says so in the last column, and so does a check that is
weaker than its rule.

Requirements
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Requirement
     - Checked by
     - Gaps
   * - The three firmware calls, ERR_DESC for ant = 48, completions in
       ring order
     - req_sequence, req_sequence_full. The three-call sequence of
       tb_regs (``make unit-regs``)
     -
   * - Rated modes within 192,000 cycles at 100-cycle read latency and
       20% backpressure
     - ``cycles_max`` of sic_64x4_p273, mmse_64x4_p273, rated_64x16_p51,
       rated_64x8_p106, rated_mmse_64x16_p51 (every layer 256-QAM) and
       rated_mmse_64x8_p106 (modulations mixed per layer)
     - Each mode runs with one or two of the many modulation mixes
   * - Uncoded BER within 0.3 dB of double precision at 1e-2, and 99.5%
       hard-decision agreement at the float model's 1e-3
     - ``make accuracy``, which fails on a missed target
     -
   * - At most 300 multipliers wider than 8x8, at most 160 kbit of RAM
     - ``make synth-count`` prints both counts
     - ``make synth-count`` does not fail above either target, and it is
       not part of ``make test``
   * - Each job writes exactly layers times REs LLRs, in order, none lost
       or duplicated
     - Every top-level case (scoreboard byte compare, poison past the
       stream, address-order check). Proofs sched_handoff.sby and
       sic_reorder.sby, with their concurrent twins a_fv_pop_owed,
       a_fv_in_order and a_fv_no_rewrite in gsic_sic_checker.sv
     - The proofs run at 4 layers and up to 3 PRBs
   * - Each stage picks the smallest remaining diagonal, lowest index on
       ties
     - a_smallest_remaining (gsic_order_checker.sv). ``make unit-engine``
       compares the chosen layer of every stage with the model.
       sinr_tie_l4, sinr_tie_l16
     -
   * - After every downdate the inverse matches the model
     - ``make unit-engine`` compares P after the inversion and after every
       downdate with the model's trace, bit for bit
     -
   * - Corner cases: identical channels, an all-zero user, exact ties,
       layers = 1, an SLVERR on a channel read mid-job then a clean job
     - ident_sigma_small, ident_sigma_typical, ident_mmse, zero_ch_l1,
       zero_ch_l16, zero_user_l16, sinr_tie_l4, sinr_tie_l16,
       layers1_sic, layers1_mmse, err_rd_h_mid, ident_l3_recip_sat (a
       saturated reciprocal, cover_recip_saturated)
     -
   * - Every reset alone, in mid-traffic, and an access in the first cycle
       after each reset ends
     - reset_mid_job, qreset_mid_job, reset_read_first (a read in the
       first cycle after rst_n), qreset_enable_first (a DESC_TAIL write
       and a CTRL read in the first cycle after a queue reset, shown by
       the checker events qreset_end_write and qreset_end_read). The reset
       and queue-reset sequences of tb_regs
     -
   * - Coverage, formal and mutant sign-off
     - ``make coverage``, ``make formal``, ``make mutants``
     - See the README's known issues

Registers and interrupt
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Rule (interface specification)
     - Checked by
     - Gaps
   * - Reset values, RO registers, unmapped offsets, field masks, unused
       bits read 0
     - regs_access. The reset-value and access-type sequences of tb_regs
     -
   * - CAPS holds NUM_ANT in bits 7:0 and MAX_LAYERS in bits 15:8
     - caps_64x16, r16x4_caps
     - Only the 64x16 and 16x4 builds are run
   * - Byte strobes on RW registers, on W1C bits and on CTRL.QRESET
     - regs_strobes (RD_LEAD, both bases, IRQ_ENABLE, the merged ring
       sizes, DESC_TAIL, the W1C bits and QRESET, each lane alone and
       with no strobe). The byte-strobe sequence of tb_regs
     -
   * - DESC_SIZE and CPL_SIZE take only 2 to 256, judged on the merged
       word
     - regs_access. The ring-size and byte-strobe sequences of tb_regs
     -
   * - A write has taken effect by its B response
     - Every register read after a write in regs_access and tb_regs
     -
   * - Every access answered with OKAY, one response per request, each
       access reaches the registers once
     - regs_axil.sby, with a_fv_okay, a_fv_b_owed, a_fv_r_owed,
       a_fv_wr_match and a_fv_rd_match (gsic_regs_checker.sv). The
       firmware model fails on any other response
     -
   * - irq is the OR of IRQ_STATUS and IRQ_ENABLE, rises at most one cycle
       after the bit is set and falls at most one cycle after the clearing
       write
     - gsic_irq_checker.sv in every case: irq rises only after an event
       of an enabled bit at the ports of gsic_regs, after a read of
       IRQ_STATUS that shows an enabled bit irq is high at the R beat or
       one cycle later, after a read of JOB_COUNT, STATUS or CTRL that
       shows an owed event irq has risen by then, and irq is low one
       cycle after the B response of a write that clears every enabled
       bit or zeroes IRQ_ENABLE. gsic_status_checker.sv: irq rises only
       after the B response of a completion write at gsic_top.
       irq_w1c_collision requires irq_read_set and irq_fall_checked, and
       irq_read_bounds requires a close bound from each kind of read,
       irq_rise_after_event and irq_rise_after_cpl_response. tb_regs checks the level when the queue is
       quiet
     - The cycle in which a bit is set is seen at no port, so the rise is
       held between its event (exact, section The irq rise) and the first
       read that shows the set, which leaves the read's own latency. From
       the event alone it is held to 64 cycles, a limit of ours, because
       the specification bounds the step from the event to the set
       nowhere
   * - IRQ_STATUS set and W1C clear in one cycle: the set wins
     - irq_w1c_collision with gsic_irq_checker.sv. Firmware writes the
       W1C of CPL back to back while completions land, and the checker
       fails when a completion response reaches gsic_regs with CPL enabled
       and irq does not follow within 64 cycles. The case fails unless the
       W1C write reaches the registers (the hand-off of gsic_regs_axil) in
       every cycle from one before a completion response to three after
       it (11, 12, 11, 9 and 10 times at seed 1), so the collision is
       reached wherever in those cycles gsic_regs sets the bit. We chose
       the top level because a write stream reaches the collision there
       and a lost event shows at irq, with no view of the register
     -
   * - STATUS.IDLE, HALTED and FAULT
     - status_busy_idle reads STATUS in full during two jobs (BUSY
       alone), right after each doorbell (IDLE 0), while a job waits for
       a completion slot, after the last completion and with ENABLE 0
       (IDLE alone). status_doorbell_fetch reads IDLE 0 after each
       doorbell before the fetch (status_read_before_fetch), and
       gsic_status_checker.sv in every case requires IDLE 0 during any
       AXI4 transfer and BUSY 1 during a descriptor fetch or a
       completion write (section STATUS around a doorbell).
       cpl_err_next_job and rand_c_s13086 read 0xE on a
       halted queue. tb_regs after every quiet period and after the fault.
       The firmware model's ``qreset`` fails when QRESET still reads 1
       with IDLE set
     - BUSY between a doorbell's B response and its fetch's AR handshake
       is not checked, because the specification does not say when a
       fetch starts. The transfer rules leave the first two cycles after
       each handshake unchecked
   * - FAULT_INFO, FAULT_ADDR, JOB_COUNT
     - err_cpl_write. tb_regs after the fault and after every queue reset
     -
   * - BUSY_CYCLES counts busy cycles, saturates at 2\ :sup:`32` - 1
       and is kept by a queue reset
     - regs_counters.sby, with a_busy_cycles_step and
       a_busy_cycles_monotonic (gsic_regs_checker.sv). The BUSY_CYCLES
       sequence of tb_regs. status_busy_idle reads it unchanged over 500
       idle cycles and over a queue reset
     -
   * - CAPS reads NUM_ANT in bits 7:0 and MAX_LAYERS in bits 15:8, and
       ignores writes
     - The reset-value and access-type sequences of tb_regs at 64x16
       (``make unit-regs``) and at 16x4 (``make unit-regs_16x4``).
       caps_64x16 and r16x4_caps at the top level
     -
   * - RD_LEAD is taken when a job starts
     - tb_regs compares the job's read lead with RD_LEAD at every start
     -

Rings, descriptors and completions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Rule (interface specification)
     - Checked by
     - Gaps
   * - Descriptors fetched in ring order, never at or past DESC_TAIL, only
       while ENABLE is 1, at most two held
     - tb_regs checks every fetch address and fails on a fetch past the
       tail or with ENABLE at 0. a_desc_one_slot. ring_wrap,
       enable_toggle
     -
   * - A job starts only when it is the oldest and a slot is free,
       counting every started job not yet posted
     - tb_regs at every job start. The scoreboard fails a completion that
       overwrites an unread entry. req_sequence, req_sequence_full,
       ring_wrap
     -
   * - Completions in ring order, CPL_HEAD, IRQ_STATUS.CPL and JOB_COUNT
       only after the write's OKAY
     - The memory model lands a write only at its B response, and the
       firmware model fails an entry whose phase is not the expected one.
       tb_regs fails an interrupt that rises before the entry has landed.
       back_to_back, err_cpl_write
     -
   * - Phase 1 on the first pass, flipping at each wrap
     - The firmware model's phase check in every case. ring_wrap
     -
   * - Every validation rule gives ERR_DESC with its tag and no job
     - err_desc_rules. tb_regs breaks each rule at its limit and at
       random, keeps it just inside its limit, and fails if a rejected
       descriptor starts a job or an accepted one does not. It runs at
       64x16 (``make unit-regs``) and at 16x4 (``make unit-regs_16x4``),
       where ant above 16 and layers above 4 are among the rules.
       test_each_rule_alone (``make test-model``)
     -
   * - A reduced build rejects ant above NUM_ANT and layers above
       MAX_LAYERS with ERR_DESC
     - r16x4_limits, r16x4_rand. tb_regs at 16x4. test_reduced_build_limits and
       test_over_limit_descriptor_completes_in_ring_order_on_a_reduced_build
       (``make test-model``)
     - Only the 16x4 build is run
   * - Boundary values are accepted, strides of 0 included
     - test_boundaries_accepted (``make test-model``). stride_zero runs
       y_stride and h_stride of 0 at 64 and 32 antennas
     -
   * - Completion fields: bits 95:0
     - The scoreboard compares them in every case
     -
   * - Completion cycles field, 0 for ERR_DESC and ERR_FETCH
     - tb_regs compares the whole entry with the job's measured length.
       regs_counters.sby, with a_job_cycles_start, a_job_cycles_step,
       a_job_cycles_held and a_cpl_cycles (gsic_regs_checker.sv). The
       top-level scoreboard checks only ``cycles_max``
     -

Memory formats and the AXI4 master
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Rule (interface specification)
     - Checked by
     - Gaps
   * - Sample, channel and LLR layouts, job RE order, layer order and
       bit order within an RE
     - Every top-level case compares each LLR byte with the model.
       test_memory_formats and test_llr_byte_count_and_order
       (``make test-model``)
     -
   * - LLR bytes saturate to plus or minus 127
     - a_llr_symmetric (gsic_llr_checker.sv) and the byte compare
     -
   * - ARID and AWID 0, INCR, 128-byte beats, 1 to 4 beats, no 4 KB
       crossing
     - gsic_axi4_checker.sv and the memory model in every case.
       wr_burst.sby for the write bursts
     -
   * - ARCACHE 0011 and ARPROT 000
     - a_ar_attributes (gsic_axi4_checker.sv) on every AR in every case
     -
   * - AWCACHE 0011 and AWPROT 000
     - a_aw_attributes (gsic_axi4_checker.sv) on every AW in every case.
       ``make unit-wr``
     -
   * - Reads cover exactly the beats of each chunk, H of PRB i+1 before
       any y of PRB i+1, y in job order
     - ``make unit-rd`` matches every AR against the expected burst list.
       The memory model fails a read outside the declared regions.
       dr5_ant16_y, dr5_layers3_h, addr_hi, addr_wrap
     -
   * - At most 16 read and 8 write bursts outstanding, descriptor fetch and
       completion write included
     - gsic_axi4_checker.sv in every case, ``make unit-rd``
     -
   * - RREADY low only while the array stalls, with at most the read lead
       window less the 24 beats of the landing FIFO waiting
     - gsic_rready_checker.sv in every case, from the read ports of
       gsic_top and the y stream to the array. rready_stall fails unless R
       is held both ways (rready_low_stalled, rready_low_h_split).
       rready_window (RD_LEAD 320, a window of 40 beats) fails unless R is
       held with the full 16 beats waiting (rready_low_window_full), and
       a bound one beat lower fails it. r_stall_reason and
       r_ready_unless_stalled (gsic_rd_checker.sv) inside gsic_rd
     - The bound counts y beats only. H and descriptor beats queued behind
       them also wait, up to 61 beats in all in rready_stall, and the
       specification gives no figure for them. The array's progress and
       the job's configuration are taken from nets inside gsic_top, which
       no port shows, so the gate-level runs leave the checker out. The 16-antenna H beat holds the beat after it, in the
       cycle its second column is written
   * - The y window W from RD_LEAD
     - window_bound and window_limit_matches (gsic_rd_checker.sv).
       ``make unit-rd`` checks that the window reaches its limit and never
       passes it
     -
   * - LLR writes in address order, each beat once, strobes only on the
       stream's bytes
     - The scoreboard (address order, poison bytes past the stream, stray
       writes). ``make unit-wr`` checks every strobe lane
     -
   * - The completion write is one beat with exactly its 16 strobes, after
       every LLR write response
     - The scoreboard and ``make unit-wr``. tb_regs fails a completion
       before the job's end
     -

Errors, queue reset and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Rule (interface specification)
     - Checked by
     - Gaps
   * - Read-error cut: H at the PRB's first RE, y at the first RE of the
       beat, the lowest cut wins, LLRs for exactly the REs before it
     - err_rd_h_mid, err_rd_y_beat, err_rd_first_prb, err_rd_dr11.
       cut_only_lowers (gsic_rd_checker.sv). ``make unit-rd`` checks the
       cut's RE and PRB. The cut tests of ``make test-model``
     -
   * - No read at or past the cut except bursts whose ARVALID rises within
       two cycles of the error beat
     - gsic_cut_checker.sv in cut_fence_h (H error, 64 antennas) and
       cut_fence_y (y error, 16 antennas), where the case fences every
       beat that holds only REs at or past the cut. ``make unit-rd`` with
       a slack of two cycles
     - Only one read error per case, because the fences follow the
       final cut
   * - Write error: the job runs to its end with ERR_WR, ERR_RD wins
     - err_wr_llr, err_rd_wr_both
     -
   * - Descriptor fetch error: ERR_FETCH in ring order with tag 0
     - err_fetch. The fetch-error descriptors of tb_regs
     -
   * - Completion write error: halt, FAULT, no start and no completion
       until a queue reset
     - err_cpl_write, cpl_err_next_job (the next job runs while the
       failing write waits 2,000 cycles, and is never posted),
       rand_c_s13086. The fault sequence of tb_regs, a_halted_no_start
     -
   * - Queue reset drains every transaction and then zeroes the indices,
       the fault and JOB_COUNT, restores phase 1 and sets IRQ_STATUS.IDLE
     - qreset_mid_job, err_cpl_write, regs_access. The queue-reset
       sequences of tb_regs, a_flush_end, a_flush_quiet
     -
   * - W beats owed at a queue reset are sent, with WSTRB 0 for data not
       yet produced
     - The directed owed-W sequence of ``make unit-wr`` checks that a
       burst owing all its W beats at the flush still writes them, with
       data that was already produced. flush_wstrb and
       r16x4_qreset_w_owed fill each buffer with the job's expected LLRs
       before their queue resets, so a byte strobed with data that was
       not produced fails the compare. r16x4_qreset_w_owed writes
       CTRL.QRESET in the cycle after the block owes W beats (checker
       event w_owed) and fails unless a reset is answered with beats still
       owed (qreset_w_owed) and a beat without strobes is sent
       (w_no_strobe). gsic_axi4_checker.sv fails a strobed beat after one
       without strobes in the same burst, and WLAST off AWLEN
     - r16x4_qreset_w_owed fails. Seven of its eight resets were answered
       with 1 or 2 W beats owed, and the block sent them with strobes and
       the LLRs it had produced, so no beat without strobes was seen. The
       memory model writes only strobed bytes, so even such a beat could
       not show a write at the top level
   * - DESC_TAIL and CPL_TAIL ignored during a queue reset, other writes
       accepted
     - The drain sequence of tb_regs. qreset_enable_first writes ENABLE 1
       during the drain with three descriptors pending in ring beats the
       memory refuses to read, reads CTRL as 3, and starts the next job
       with a DESC_TAIL write alone after the reset
     -
   * - No valid or ready during rst_n, irq low
     - gsic_axi4_checker.sv and gsic_axil_checker.sv at every edge with
       rst_n low, a_reset_quiet (gsic_regs_checker.sv)
     -
   * - rst_n in mid-traffic abandons everything, no stale beat is taken
     - reset_mid_job. The mid-traffic reset of tb_regs
     -

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Row of the interface specification
     - Checked by
     - Gaps
   * - DESC_TAIL write and descriptor fetch in one cycle
     - tb_regs, which fails unless the collision is reached
     -
   * - CPL_TAIL write and completion post in one cycle
     - tb_regs, which fails unless the collision is reached
     -
   * - QRESET while a completion write is outstanding
     - tb_regs, which fails unless the collision is reached.
       qreset_cpl_drain and qreset_cpl_error, whose ``qreset_at_cpl``
       fails unless CTRL.QRESET is taken while the held response is
       outstanding
     -
   * - ENABLE written 0 while a job runs
     - enable_toggle, cover_enable_off_in_job
     -
   * - A rejected descriptor or failed fetch behind a running job, a job
       waiting for a slot
     - req_sequence, req_sequence_full, err_fetch. tb_regs
     -
   * - Read and write error in one job, H and y errors in either order
     - err_rd_wr_both, err_rd_dr11
     -
   * - rst_n during traffic
     - reset_mid_job. tb_regs
     -
   * - ENABLE 0 and QRESET 1 in one CTRL write
     - regs_access and tb_regs start queue resets this way with ENABLE
       at 0
     -
   * - Descriptor fetches beside job reads, a completion write beside the
       next job's LLR writes
     - The outstanding-burst limits of gsic_axi4_checker.sv in every case
     -
   * - IRQ_STATUS set and cleared in one cycle
     - irq_w1c_collision
     -
   * - QRESET during a queue reset
     - qreset_cpl_drain writes CTRL with QRESET during the drain and reads
       CTRL and IRQ_STATUS during and after it
     -
   * - DESC_TAIL while halted
     - halted_doorbell
     -
   * - A completion error while the next job runs
     - cpl_err_next_job, rand_c_s13086
     -
   * - A tail write in the first cycle after a queue reset
     - qreset_enable_first
     - Only DESC_TAIL is written in that cycle
   * - Rows whose outcome is undefined or free (bases and sizes while
       enabled, pending descriptors rewritten, tails moved backwards,
       overlapping buffers, register reads as the register changes)
     - Nothing to check
     -
