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
     - Module gsic_tb_top: gsic_top at 64 antennas, 16 layers and 40
       address bits, the clock, rst_n, the devices below and the cycle
       watchdog. It reads the case folder given by ``+case=DIR``.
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
response comes ``wr_latency`` cycles after its last W beat. Written data
lands in memory only when its B response is taken. We do this on purpose,
because a block that shows a completion before its write response (design
review DR-7) then lets firmware read a slot that still holds the old
contents.

A read beat inside an ``rd_error`` window returns that response with
inverted data. A write burst with any beat inside a ``wr_error`` window
gets that response, and its beats in the window are not written. While
rst_n is low the memory drops every outstanding transaction and keeps its
contents. The memory fails the run at once on any of these:

* a burst longer than 4 beats, a size other than 128 bytes or a burst type
  other than INCR
* a burst that crosses a 4 KB boundary
* a read of any byte outside the declared regions
* a write beat outside the writable regions, a strobed byte outside them,
  or WSTRB set below the start of an unaligned burst
* WLAST on the wrong beat

The firmware model
~~~~~~~~~~~~~~~~~~

A register write raises AWVALID and WVALID after independent random
delays of 0 to 3 cycles, and BREADY 0 to 3 cycles after both were taken,
so a response can be held off. A read does the same with ARVALID and
RREADY. An access fails the run on a response other than OKAY or on a
response before its request was taken. The command after ``reset`` starts with both valids high in the
first cycle after rst_n rises, with no delay. Firmware keeps its own copy
of the completion ring's base, size and tail and of the expected phase.
These follow its own register writes and return to their reset values
after ``reset`` and to tail 0 and phase 1 after a queue reset.

``wait_cpl N`` reads CPL_HEAD until N new entries are posted. With
``irq 1`` it waits for irq between reads and clears IRQ_STATUS.CPL, and it
sets IRQ_ENABLE.CPL first if the program has not. With ``irq 0`` it polls
every 16 to 31 cycles. It then reads each entry straight from memory,
fails unless its phase is the expected one, hands it to the scoreboard and
writes CPL_TAIL past it. ``qreset`` writes CTRL.QRESET with the current
ENABLE, polls STATUS until IDLE and then fails if CTRL.QRESET still reads 1.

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
       0 to 3, and inside one 4 KB page. ARID, AWID, RID and BID are 0. At
       most 16 read bursts from AR to the last R beat, and at most 8 write
       bursts from AW to B. WLAST ends each write burst at AWLEN, whether
       W leads AW or follows it. RLAST ends each read burst at ARLEN. R
       only with a read outstanding, B only with a write whose address and
       data are both complete.
   * - AXI4-Lite slave
     - No valid or ready high and irq low while rst_n is low. No X on the
       handshakes, nor on read data while RVALID is high. Valid held until
       ready with its payload stable on all five channels. B only for a
       write whose address and data were both taken, R only for a read
       taken.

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
     - ``seed N``, ``rd_latency N``, ``wr_latency N``, ``backpressure N``
       (percent), ``watchdog N`` (decimal cycles), ``poison BYTE``,
       ``irq 0|1``, ``region BASE SIZE r|rw``, ``rd_error`` and
       ``wr_error BASE SIZE slverr|decerr``. The watchdog, the poison byte
       and at least one region are required.
   * - memory.hex
     - ``ADDR DATA``: a 128-byte beat as one little-endian number of 256
       digits. Beats not listed are zero, or poison in rw regions.
   * - fw.txt
     - ``write OFF VALUE``, ``read OFF VALUE MASK``, ``doorbell TAIL``,
       ``wait_cpl N``, ``wait_idle``, ``delay N``, ``reset N``,
       ``qreset``, ``zero BASE SIZE``, ``write_desc ADDR HEX128``, run in
       order.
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

The script writes the case into build/top/cases/NAME, builds the
testbench once into build/top/obj (again when a file under rtl/ or in
dv/tb/top.f is newer than the binary) and runs it with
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

Every case runs at 64 antennas unless named otherwise, with 100-cycle
latency on reads and writes and 20% backpressure on every channel, from a
random initial state, with assertions on and on fixed seeds. The CI list
is dv/tests/top_tests.txt. The design-review column names the finding of
the design review that the case would catch if its fix were missing.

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
     - rst_n in mid-job, a doorbell in the first cycle after reset, then
       a clean job
     - DR-9
   * - qreset_mid_job
     - A queue reset in mid-job with a job waiting, then a clean job
     - DR-9, R2-3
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
   * - the other cases of top_tests.txt
     - Antenna counts, layer counts, ties, addresses above 4 GB and
       wrapping, the other error kinds, ring wrap, ENABLE during a job,
       the register map, and 50% backpressure at 300-cycle latency
     -

Cover points
~~~~~~~~~~~~

The checkers carry cover properties on the traffic shapes that the tests
are meant to reach. They are counted only in the coverage build of ``make coverage``
(``--coverage-user``), which runs every case of top_tests.txt with the
case seeds. The
counts below are cycles in which the property held, summed over all 61
cases.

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

Before the RTL was complete we tested the testbench against a stand-in
gsic_top kept outside the repository. The stand-in answers the registers,
fetches descriptors, copies beats of y to the LLR buffer and posts
completions. Three hand-written cases (clean jobs with a 4 KB split, read
and descriptor errors on a two-slot ring with 300-cycle B latency, and a
reset, a completion SLVERR and a queue reset) pass with it on seeds 1 to
8, and so does a copy of the first at 80% backpressure. We then planted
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

Status
------

The testbench self-test above has run and passes. Every case of
dv/tests/top_tests.txt runs in ``make test`` against the RTL through
run_top.sh, with seed 1 for the random initial state and the backpressure
streams, and all 61 pass. An earlier run found irq high at the first
clock edge of the power-on reset on some initial states, and gsic_regs now
holds irq low while rst_n is low. The rated slots, with 100-cycle read
latency and 20% backpressure, took these cycles in ``make test``:

.. list-table::
   :header-rows: 1
   :widths: 34 22 22

   * - Case
     - Block's count
     - Limit
   * - sic_64x4_p273
     - 173,570
     - 192,000
   * - mmse_64x4_p273
     - 173,522
     - 192,000
   * - rated_64x16_p51
     - 129,558
     - 192,000
   * - rated_64x8_p106
     - 132,144
     - 192,000

The block's count runs from job start to the last LLR write response, as
written into the completion. The four-state reset run and the gate-level
case are described in the next section.

Gate-level and four-state checks
--------------------------------

Two release checks run outside the per-landing CI, like ``make pnr``.
Both use the netlist that ``make gate-netlist`` writes to
build/gate/64x16/gsic_top_netlist.v at full size, or to a folder of its
own at a reduced size (``GATE_NUM_ANT``, ``GATE_MAX_LAYERS``). Yosys
synthesizes gsic_top from rtl/gsic.f to its generic gates
(``synth -flatten``) and leaves the RAM wrappers as black boxes with
their parameters, so every simulation of the netlist uses the wrappers'
behavioural bodies from rtl/. The netlist is rebuilt
whenever a file under rtl/ is newer, and is never committed.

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
the netlist is missing. We checked that the harness can fail by removing
the reset of ``bvalid_reg`` in gsic_regs_axil on a scratch copy of rtl/.
The RTL run then reported s_axil_bvalid as X at every edge after reset.

``make gate-test`` runs one top-level case on the netlist with Verilator
through dv/gate/gate_test.sh, by default ``small_smoke`` (``GATE_CASE``
chooses another). It builds into build/gate/ with the testbench of
dv/tb/, the memory and firmware models, the scoreboard and the two port
checkers, unchanged, around dv/gate/gsic_gate_top.v, which gives the
netlist gsic_top's ports and parameters. The unit checkers look inside
the units and cannot bind to a flattened netlist, so they are left out.
As in the RTL runs, every flop starts random and the seed is ``SEED``.

``make gate-reset`` passes on the RTL at full size and at 16 antennas and
4 layers. All 13 control outputs were known at every one of the 131
checked edges, and every register read back its reset value, so no RTL
change was needed. The AR and W payloads of the AXI4 master stay X while
their valids are low, which AXI allows.

Not run yet: ``make gate-test``, and the reset run on a netlist. The
full-size netlist has about a million gates and the 16 x 4 one about
300,000 (see Grenaa-SIC implementation, section "Gate-level netlist"),
and neither Icarus nor Verilator finished building a simulation of them
in our runs. The top-level testbench runs at 64 antennas and 16 layers
only, so a reduced netlist cannot stand in for it in ``make gate-test``.

Coverage
--------

Coverage comes from Verilator's own instrumentation. ``make coverage``
runs dv/coverage/coverage.py, which builds the top-level testbench and
every unit testbench from their usual file lists with
``--coverage-line --coverage-user`` added, runs every case of
dv/tests/top_tests.txt and every unit test on seed 1, at most three at a
time, and merges the data of the passing runs with ``verilator_coverage``.
A failing run writes no data, so it adds nothing to the figures and fails
the target by itself. Everything lands in build/coverage, where
uncovered.txt lists the missed points and annotate/ holds the annotated
sources.

The target is 90% of the RTL's line points and 90% of its branch points,
with every cover property hit. Verilator puts a line point on each block
of statements (the body of an always block, or one arm of an if or a
case) and a branch point on each arm of an if, a case and a ``?:``
operator. We merge a point over every instance of its module and over
the unit and top-level builds, so it counts as covered when any instance
reached it in any passing run. Only files under rtl/ enter the figures.
gsic_top.v and gsic_rd.v hold only wiring and instances, so they have no
points, and code in a generate branch that no build elaborates has none
either.

dv/coverage/exclusions.txt takes points out of the figures, one point a
line with its reason. Only points that no stimulus of the rated build can
reach belong there. The script fails when an excluded point is hit and
when an exclusion no longer matches a point, so the list can neither
hide reachable code nor go stale. It holds six points. Two are default
arms of fully decoded state registers, one is an engine mode that no
client issues, two are conditions that the design rules out, and one is
the filter-sum path that only builds with fewer than 16 layers take.

Cover points
~~~~~~~~~~~~

Next to the checker cover properties of the test plan, the coverage build
binds dv/checkers/gsic_cover.sv to gsic_top. It holds cover properties
only, on the inter-unit signals of gsic_top and on five queue signals
inside gsic_regs, and shows that the situations the test plan aims at do
occur inside the RTL.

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

The figures below come from one run of dv/coverage/coverage.py on seed 1
over the RTL as it stood when this section was written. All 61 top-level
cases and all 10 unit tests passed. On a shared machine a run that builds
all eleven binaries took 15 to 20 minutes, and a run with the binaries up
to date took under 3 minutes. The line and branch targets are met. Every
RTL file not in the table reached 100% of its line and branch points.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - RTL file
     - Line points
     - Branch points
   * - gsic_ldl.v
     - 54 of 54
     - 117 of 122 (95.9%)
   * - gsic_order_chain.v
     - 33 of 33
     - 46 of 47 (97.9%)
   * - gsic_order_filter.v
     - 31 of 32 (96.9%)
     - 93 of 94 (98.9%)
   * - gsic_regs.v
     - 31 of 31
     - 73 of 74 (98.6%)
   * - gsic_sched.v
     - 33 of 34 (97.1%)
     - 95 of 96 (99.0%)
   * - All 32 files with points
     - 667 of 669 (99.7%)
     - 1,075 of 1,084 (99.2%)

Counted by source line instead (``verilator_coverage``'s lines with all
their points covered), the figure is 98.0% (3,452 of 3,494). Merged on
their own once, the top-level cases reach 99.4% of the line points and
98.5% of the branch points, and the unit tests 99.5% and 99.1%, so
either half alone would meet the line and branch targets.

The cover-point part of the target is missed. 51 of the 54 cover
properties were hit (all 11 in the checkers and 40 of 43 in
gsic_cover.sv), so ``make coverage`` fails. The table gives each miss
and each of the eleven uncovered RTL points with the stimulus that would
reach it. None of these RTL points is excluded, because none is known to
be unreachable.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Missed point
     - Why, and the stimulus that would reach it
   * - cover_flush_cpl_response
     - No queue reset is written while a completion write is
       outstanding, a colliding request that the interface specification
       settles. A case that writes CTRL.QRESET right after a job ends,
       with long B latency, reaches it.
   * - gsic_regs.v line 593 (if)
     - No queue reset lands while the completion request waits for
       gsic_wr, which takes it in the next cycle unless flush is high. A
       CTRL.QRESET write in the cycle the request is raised reaches it,
       and the gsic_regs unit test can place one there.
   * - cover_read_first_cycle
     - Every reset in fw.txt is followed by a register write, so no read
       is taken in the first cycle after reset. A ``reset`` followed at
       once by a ``read`` reaches it.
   * - cover_recip_saturated
     - No reciprocal input is zero at the top level. The pivot clamp and
       the one-LSB floor of sigma2' keep every pivot and E above zero,
       and mu = 0 skips its reciprocal, so only a P diagonal clamped up
       from below zero could reach it (the condition of
       gsic_order_chain.v line 430). We have found no case that does,
       and the identical-channel cases saturate nothing. The saturation
       itself is checked by the gsic_recip unit test on every input.
   * - gsic_ldl.v lines 569, 589, 630 and 641 (else)
     - The sequencer never stalls in the one-cycle states ST_LDL_HV,
       ST_W_SV, ST_T_ACC and ST_Q_SV. flush holds issue_fire low, so a
       queue reset that starts in one of those cycles reaches each of
       them. An engine unit test that sweeps the flush cycle over one
       inversion would.
   * - gsic_ldl.v line 675 (else)
     - gsic_order always waits for the engine when it becomes ready. A
       flush in that cycle lowers cmd_ready and reaches it, as above.
   * - gsic_order_chain.v line 430 (cond_then)
     - No selected P diagonal is negative. A downdate whose rounding takes
       a small diagonal below zero would reach it, for example a strong
       orthogonal layer beside two identical ones. We have not shown
       that such a case exists.
   * - gsic_order_filter.v line 517 (if)
     - No stage's 1/mu overflows the estimate range (est_shift below 0).
       Two nearly, not exactly, identical channels at small sigma2 would
       make mu a few LSB.
   * - gsic_order_filter.v line 522 (if)
     - No est_shift above 63 is clamped. A layer with a channel of a few
       LSB beside full-scale layers would need it.
   * - gsic_sched.v line 280 (elsif)
     - No cut withdraws a z pop that waits at the array. A y read error
       on the very RE whose data the array is waiting for reaches it.
   * - gsic_sched.v line 392 (if)
     - No Gram finishes for a PRB that the cut has already passed. A y
       read error in PRB p while the Gram of PRB p+1 runs reaches it.

Not run: toggle, expression and FSM coverage, seeds other than 1, and any
coverage of the gate-level netlist.
