# Grenaa-SIC

Grenaa-SIC is a massive-MIMO uplink detector IP block for up to 64 receive
antennas and 16 spatial layers. It runs ordered MMSE successive interference
cancellation with per-PRB SINR ordering and Sherman-Morrison downdates of the
inverse, and it writes QPSK to 256-QAM max-log LLRs. Firmware drives it
through a descriptor ring in shared memory, an AXI4-Lite register slave and
one interrupt. All data moves over one AXI4 master with a 1024-bit data bus.
The RTL is Verilog-2005 on one clock (384 MHz target in ASAP7), the
testbench is SystemVerilog, and the reference model is Python with NumPy.

This is release 1.1 of the block. Its VERSION register reads 0x00010100
and CAPS.SOFT is set, as `doc/gsic_regs.h` and the interface specification
give them. Release 1.1 adds op SOFT, the first item of the requirements'
later work: after the LDPC decoder has run on a job's LLRs, firmware posts
the slot again with the decoder's LLRs as priors, and the block cancels
every other layer's interference with soft symbols formed from them, keeps
the first pass's per-PRB MMSE filter and writes new, extrinsic LLRs. SIC
and MMSE jobs give the bytes of release 1.0.1 and keep its cycle counts to
within a few cycles. Release 1.0.1 had every feature of the requirements'
first release and no known data corruption or hang. What release 1.1
misses is in the known-issues list at the end.

```
            AXI4-Lite                                      AXI4 master
               |                                     AR/R |       | AW/W/B
          +----v------+  descriptors  +---------+         |       |
   irq <--| gsic_regs |<------------->| gsic_rd |<--------+       |
          +----+------+               +-+----+--+                 |
           job |  ^ done         H beats|    |y REs               |
          +----v--+---+---+        +----v-+  +v-----------+       |
          |  gsic_sched   |------->| gsic |<-| gsic_array |       |
          +--+--------+---+  ops   | _buf |  +------------+       |
             |        |            |      |<-- gsic_order         |
             |        |  Gram/S/z  |      |      |   ^            |
             |        +----------->|      |   gsic_ldl  gsic_recip
             | groups              +--+---+                       |
          +--v--------+  estimates +--v-------+  bytes  +---------v-+
          | gsic_sic  |----------->| gsic_llr |-------->|  gsic_wr  |
          +-----------+            +----------+         +-----------+
```

In op SOFT gsic_rd also reads the prior stream into a 12-beat buffer, and
gsic_soft (beside gsic_array in gsic_core) turns it into a soft symbol
per RE and layer for the array, which adds it to z, and a scale per group
and layer for gsic_sic, which also subtracts one correction per estimate.

## Ports and parameters

| Port | Width | Purpose |
|---|---|---|
| `clk` | 1 | the one clock, 384 MHz target |
| `rst_n` | 1 | synchronous active-low reset, also ARESETn of both AXI ports |
| `s_axil_*` | 12-bit address, 32-bit data | AXI4-Lite register slave |
| `m_axi_ar*`, `m_axi_r*` | `AXI_ADDR_W` address, 1024-bit data, one ID | reads of descriptors, channel matrices and samples, at most 16 bursts outstanding |
| `m_axi_aw*`, `m_axi_w*`, `m_axi_b*` | `AXI_ADDR_W` address, 1024-bit data, 128-bit strobes | writes of LLRs and completions, at most 8 bursts outstanding |
| `irq` | 1 | level interrupt, active high |

| Parameter | Default | Legal values |
|---|---|---|
| `NUM_ANT` | 64 | 16, 32, 64 (largest antenna count a job may use) |
| `MAX_LAYERS` | 16 | 4, 8, 16 (largest layer count a job may use) |
| `AXI_ADDR_W` | 40 | address width of the AXI4 master |

The interface specification (`doc/interface.rst`) gives every port, register,
descriptor field and error, and `doc/gsic_regs.h` is the register header
for firmware.

## Repository

| Folder | Contents |
|---|---|
| rtl/ | the RTL, one module per file, and the file list `rtl/gsic.f` |
| dv/ | testbenches, bound checkers, the reference model (`dv/model/gsic_model`), the case generator, formal harnesses and mutants |
| doc/ | the interface specification, the numerics specification, the design description, the verification plan, the design-review table and the C register header `doc/gsic_regs.h` |
| syn/ | Yosys scripts and the layout flow configuration |

## Running it

The test command is `make test`. CI runs `bash .ci/run`, which installs the
Python packages it needs (numpy, py3gpp, pytest) and then runs `make lint`,
`make elab` and `make test` with `JOBS` set to the number of cores.
`make test` runs every unit and top-level test once, in the coverage
build, so the same run gives the verdicts and `make coverage`. Beside it
the model tests and `make accuracy`, `make formal`, `make mutants` and
`make checkers` run as checks. A failure whose every failing line is listed in
`dv/tests/known_failures.txt` is reported as known, without failing the run (verification document, section Known
failures). The run ends with the wall and CPU time of
each step. Verilator, slang, Yosys and SymbiYosys come with the machine
image.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang at all nine legal sizes, `JOBS` at a time, and a check that an illegal size is refused |
| `make elab` | Yosys reads the whole design at all nine legal sizes and fails on a latch, a combinational loop, an undriven or a multiply driven net, or an illegal size that is not refused |
| `make test` | model self-checks, every unit testbench and the top-level cases of `dv/tests/top_tests.txt` |
| `make test-model` | the self-checks of the transaction-level and numerics models (pytest) |
| `make unit-NAME` | one unit testbench from `dv/units/NAME` |
| `make top-CASE` | one top-level case from the case generator |
| `make sizes` | one short top-level case at each of the nine legal sizes, each on its own testbench build (release step, outside CI) |
| `make sweep` | the random cases over a range of seeds (`SWEEP_CASES`, `SWEEP_FIRST`, `SWEEP_COUNT`), `JOBS` runs at a time (outside CI) |
| `make accuracy` | the bit-accurate model against the double-precision MMSE-SIC, and its op SOFT pass against the double-precision SOFT pass, the matched-filter bound and the MMSE op, the SNR points and runs over `JOBS` worker processes |
| `make accuracy-code-blocks` | every op SOFT target at 64x8 64-QAM, with the code-block run of a quarter of the symbols perfect on 32,768 PRBs (`QUARTER_PRBS`) instead of 8,192, outside CI |
| `make checkers` | the bus checker of the prior stream and the port checker of gsic_soft against traces that keep their rules and traces that break one each, run by `make test` |
| `make pnr`, `make pnr-hier` | one unit through the layout flow (`PNR_UNIT`, `PNR_PARAMS`), and a unit whose lanes are placed as macros from an earlier lane run (`PNR_BLOCK`, `PNR_BLOCK_BUILD`), outside CI |
| `make timing` | one unit through synthesis and the floorplan repair, timed before layout at both corners, outside CI |
| `make synth` | the full-size block: multiplier, RAM-wrapper and flop-store counts from Yosys, each against its limit (`make synth-count`), then every unit through the layout flow's synthesis and timed before layout (`make synth-timing`, several hours, not in CI) |
| `make formal` | SymbiYosys proofs at small sizes |
| `make coverage` | line, branch and cover-point coverage of the RTL over every test |
| `make mutants` | the deliberate one-line RTL faults of `dv/mutants/table.tsv`, each on a copy against its test |
| `make mutant-proofs` | the equivalence proofs of the surviving mutants in `dv/mutants/proved.txt` (outside CI) |
| `make lint-tb` | Verilator `-Wall` on the unit testbenches, the top-level testbench and the bound checkers, run by `make lint` |
| `make format-check` | the RTL, the checkers and the testbenches against verible-verilog-format at its default settings, run by `make lint` |
| `make pnr PNR_UNIT=gsic_recip` | one unit through the layout flow (release step, not in CI) |
| `make timing PNR_UNIT=gsic_rd` | one unit through synthesis and floorplan in the layout flow, timed without wires (not in CI) |
| `make gate-netlist`, `make gate-reset`, `make gate-test` | the generic-gate netlist with its hierarchy kept (64x16, or the size `GATE_NUM_ANT` and `GATE_MAX_LAYERS` give), the reset check from X in Icarus on the RTL and on the netlist, and one top-level case on the netlist in Verilator (release steps, not in CI, run at 16x4, 32x8 and 64x16 for the release) |

## Features

Every item below runs in `make test` at the top level against the
transaction-level reference model, bit for bit, with every bound checker
on and a random initial state. Unless a case says otherwise, the memory
answers reads after 100 cycles and holds 20% of the cycles on every AXI
channel.

* SIC and MMSE detection at 16, 32 and 64 antennas and 1 to 16 layers,
  with per-PRB ordering by the smallest diagonal of P (lowest index on
  ties), downdates, the placement pass and RE interleaving over groups of
  16.
* QPSK, 16-QAM, 64-QAM and 256-QAM, mixed per layer, with max-log LLRs in
  3GPP bit order, saturated to plus or minus 127.
* The descriptor ring with prefetch and validation, the completion ring
  with phase bits, ERR_DESC, ERR_FETCH, ERR_RD (lowest cut wins), ERR_WR,
  the completion-write fault that halts the queue, the queue reset, and a
  reset in mid-job.
* Constrained-random firmware sessions (rand_a to rand_e) that draw jobs,
  doorbells, ring sizes, buffer placements, read, write and fetch errors,
  resets, latency and backpressure from a fixed seed.
* Every legal build (`NUM_ANT` of 16, 32 or 64 and `MAX_LAYERS` of 4, 8
  or 16), each with a CAPS register that gives firmware the build's size
  and ERR_DESC for a descriptor beyond it. 16x4 and 32x8 have their own
  top-level cases in `make test`, op SOFT among them (priors, the prior
  stream next to 4 KB boundaries, in place, prior read errors, SOFT
  descriptors over the build's limits and a random SOFT session at each),
  and `make sizes` runs one case at each of the nine builds.
* Op SOFT (release 1.1): the second pass with soft-symbol cancellation at
  each rated mode with the example modulations and with every layer at
  256-QAM, perfect priors at every modulation, all-zero priors whose LLR
  bytes equal the MMSE op's, priors at a-priori information 0.5 and 0.9,
  every prior_exp, 16 layers of 64-QAM and 256-QAM whose chunk priors
  exceed the prior buffer, prior streams next to 4 KB boundaries, one
  layer, identical and all-zero channels, in place (llr equal to prior),
  SOFT beside SIC and MMSE jobs, prior read errors (the cut at the first RE
  of the bad beat, the lowest cut winning over H and y), a queue reset and
  rst_n with prior reads outstanding, and the new descriptor rules. A bus
  checker holds the prior stream to its read rules at the AXI ports, and a
  port checker holds gsic_soft to its handshakes.
* The corner cases of the requirements: identical channels at small and
  typical sigma2, an all-zero channel at 1 and 16 layers, exact SINR ties,
  one layer, and an SLVERR on a channel read in mid-job followed by a clean
  job.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| 64x4, 273 PRBs, 12 symbols, SIC | 173,575 cycles | 192,000 | `make test` (top-sic_64x4_p273) |
| 64x4, 273 PRBs, 12 symbols, MMSE | 173,527 cycles | 192,000 | `make test` (top-mmse_64x4_p273) |
| 64x4, 273 PRBs, SIC, read latency drawn per burst from 80 to 120 cycles | 173,454 cycles | 192,000 | `make test` (top-sic_64x4_p273_spread) |
| 64x16, 51 PRBs, 16-QAM, SIC | 129,573 cycles | 192,000 | `make test` (top-rated_64x16_p51) |
| 64x8, 106 PRBs, 64-QAM, SIC | 132,167 cycles | 192,000 | `make test` (top-rated_64x8_p106) |
| 64x16, 51 PRBs, 256-QAM, MMSE | 129,276 cycles | 192,000 | `make test` (top-rated_mmse_64x16_p51) |
| 64x8, 106 PRBs, mixed modulations, MMSE | 132,059 cycles | 192,000 | `make test` (top-rated_mmse_64x8_p106) |
| 64x4, 273 PRBs, QPSK, SOFT | 173,527 cycles | 192,000 | `make test` (top-soft_rated_64x4_p273) |
| 64x16, 51 PRBs, 16-QAM, SOFT | 129,339 cycles | 192,000 | `make test` (top-soft_rated_64x16_p51) |
| 64x8, 106 PRBs, 64-QAM, SOFT | 132,050 cycles | 192,000 | `make test` (top-soft_rated_64x8_p106) |
| The same three SOFT slots with every layer at 256-QAM | 173,526, 129,339 and 132,050 cycles | 192,000 | `make test` (top-soft_rated_*_q256) |
| Inverse chain per PRB at 4, 8 and 16 layers (largest) | 375, 725, 1,658 cycles; in SOFT, with the weight rows, 326, 622 and 1,431 on the budget PRBs | within the periods of 586, 1,188 and 2,440 cycles | `make unit-engine` |
| SNR gap at BER 1e-2, 64x16 16-QAM | +0.008 dB | at most 0.3 dB | `make accuracy` |
| SNR gap at BER 1e-2, 64x8 64-QAM | -0.001 dB | at most 0.3 dB | `make accuracy` |
| Hard-decision agreement at float BER 1e-3, 64x16 16-QAM | 99.984% | at least 99.5% | `make accuracy` |
| Hard-decision agreement at float BER 1e-3, 64x8 64-QAM | 99.985% | at least 99.5% | `make accuracy` |
| Op SOFT, SNR gap to the double-precision pass at BER 1e-2, priors at a-priori information 0.5 and 0.9 | +0.013 and +0.026 dB at 64x16 16-QAM, +0.008 and +0.011 dB at 64x8 64-QAM | at most 0.3 dB | `make accuracy` |
| Op SOFT, hard-decision agreement where the double-precision pass reaches BER 1e-3, I_A 0.5 and 0.9 | 99.987 and 99.984% at 64x16, 99.983 and 99.984% at 64x8 | at least 99.5% | `make accuracy` |
| Op SOFT with perfect priors, SNR gap to the matched-filter bound at BER 1e-2 | +0.085 dB at 64x16 16-QAM, +0.184 dB at 64x8 64-QAM | at most 0.3 dB | `make accuracy` |
| Op SOFT with code-block priors (a quarter or three quarters of the symbols perfect, every choice of block), slot BER over the MMSE op's at its BER 1e-2 | at most 0.9924 at 64x16, at most 0.9993 at 64x8 | at most 1 | `make accuracy`, `make accuracy-code-blocks` |
| Op SOFT, gain over the MMSE op at BER 1e-2, I_A 0.5, 0.9 and perfect priors | +0.054, +0.243 and +1.061 dB at 64x16, +0.001, +0.016 and +0.326 dB at 64x8 | reported | `make accuracy` |
| Multipliers wider than 8x8 | 299 (294 in release 1.0.1) | at most 300 | `make synth-count` (commit 1dbb398) |
| Bits in RAM wrappers | 159,520 (144,160 in release 1.0.1) | at most 160 kbit | `make synth-count` (commit 1dbb398) |
| Largest flop store outside the RAM wrappers | 4,096 bits (the write buffer of gsic_wr and the y output beats of gsic_rd), 26,919 bits of flop stores in all | at most 4,096 bits each | `make synth-count` (commit 6c270c9) |
| RTL line coverage over all tests | 99.9% (1,054 of 1,055) | at least 90% | `make coverage` (in `bash .ci/run` on commit da160fd) |
| RTL branch coverage over all tests | 99.6% (1,447 of 1,453) | at least 90% | `make coverage` (as above) |
| Test-plan cover points hit | 91 of 92, the 31 of op SOFT included; cover_y_freed_by_prior_cut is reached only by soft_err_prior_y_held, which fails (known issues) | all | `make coverage` (as above) |
| Formal proofs (AXI4-Lite slave, counter saturation, PRB handoff with a progress bound, RE interleaver with the scales of op SOFT, write bursts, and in release 1.1 the xbar queue and slot sums of gsic_soft and the prior buffer of gsic_rd) | 7 of 7 pass, none bounded; every one has a concurrent twin run in `make test`, those of the xbar queue and the prior buffer also asserting the proofs' assumptions on the real neighbours; the PRB handoff and RE interleaver proofs take every op, SOFT included | all | `make formal` |
| Mutants (39 deliberate one-line RTL faults, nine of them in the logic of op SOFT) | 34 killed, 3 proved equivalent (M24, M26, M31), 1 waived (M16), and M30 not killed: its simulation aborts before any check runs (known issues). M26 and M31 were proved again on the release 1.1 RTL, and so was the proof that M07 (which an internal assertion kills) is equivalent on the outputs; M24 was proved on the release 1.1 prior buffer during integration and its last rerun was stopped by the machine's memory | every survivor proved or waived, at most 2 waived | `make mutants`, `make mutant-proofs` |
| Worst WC setup slack before layout over all eleven units at full size, release 1.0.1 | +89 ps (gsic_ldl, a path to its output port, timed before that output was registered), and +450 ps on the worst register-to-register path (gsic_array) | no negative slack | `make timing` for each unit, `make synth-timing` for all |
| Worst WC setup slack before layout of the units that release 1.1 changes or adds, at full size | +296.0 ps (gsic_sic, a port path into a lane); gsic_soft +763.3 ps, gsic_rd +433.2, gsic_order +445.5, gsic_buf +799.4; gsic_array not timed again | no negative slack | `make timing PNR_UNIT=<unit>` (implementation document, section Pre-layout timing) |
| Worst WC setup slack before layout of gsic_top at 16x4, and of its worst path from one unit to another | +426.3 ps (inside gsic_array), +666.8 ps (gsic_ldl to gsic_recip, timed before gsic_ldl registered its request) | no negative slack | `make timing PNR_UNIT=gsic_top PNR_PARAMS="NUM_ANT 16 MAX_LAYERS 4"` |
| Reset from X in Icarus on the netlist: every control output known, every register at its reset value | release 1.1: pass at 16x4, 32x8 and 64x16 not run (known issues); release 1.0.1: pass at all three | pass | `make gate-reset GATE_NUM_ANT=16 GATE_MAX_LAYERS=4` on the RTL of commit a9e8fbd; release 1.0.1 on b0de42a |
| One top-level case on the netlist, bit for bit against the model | release 1.1: not run (known issues); release 1.0.1: r16x4_sic, r32x8_sic and small_smoke pass | pass | `make gate-test` (release 1.0.1 on commit b0de42a) |

Each cycle count is the cycles field of the job's completion, defined in
the interface specification, section Rated modes. The per-stage word
lengths and their mean absolute errors are in the numerics specification,
section Measured accuracy.

## Layout

Layout runs unit by unit from one config and one SDC (`syn/orfs/`),
because the block is far past the 40,000 cells that one layout run
handles on our machines. A unit under that size goes at full size, and a
larger one at its smallest legal size given in `PNR_PARAMS`, which keeps
every pipeline stage, RAM wrapper and control path and cuts only antennas,
lanes or layers. gsic_array, gsic_ldl and gsic_sic are over 40,000 cells
at every legal size, so each is laid out hierarchically: its lane first
with `make pnr`, then the unit's own logic with every lane instance placed
as a macro from that layout (`make pnr-hier`). Each unit times its ports
against its own clock tree, from a sink of the unit with the least clock
insertion. A pass means every net routed, no router DRC violation and no
negative setup or hold slack at the slow (WC) and fast (BC) corners. The
implementation document, section Layout, gives the cells, area, slack,
clock insertion and port reference of every run at both corners, and the
stage each unfinished run reached.

| Unit | Size laid out | How | Result | WC setup slack |
|---|---|---|---|---|
| gsic_regs | full | flat | PASS (release 1.1) | +754.5 ps |
| gsic_sched | full | flat | PASS (release 1.1) | +918.2 ps |
| gsic_soft | full | flat | PASS (release 1.1, 43,897 cells) | +375.7 ps |
| gsic_recip | full, three users (`USERS 3`) | flat | PASS (release 1.1) | +619.4 ps |
| gsic_wr | full | flat | PASS | +686.4 ps |
| gsic_llr | full | flat | PASS | +771.2 ps |
| gsic_order | `MAX_LAYERS 4` | flat | PASS (release 1.1, with the weight unit) | +202.7 ps |
| gsic_rd | `NUM_ANT 16 MAX_LAYERS 4` | flat | release 1.1: clock tree synthesis passes (6,568 hold buffers), stopped in global routing for memory; release 1.0.1: global routing passes, detailed routing not finished | +398.1 ps after global routing (release 1.0.1) |
| gsic_buf | `NUM_ANT 16 MAX_LAYERS 4` | flat | release 1.0.1: clock tree synthesis passes, routing not finished; not run on release 1.1 |  |
| gsic_array | `NUM_ANT 16 MAX_LAYERS 4` | hierarchical, 16 gsic_array_lane macros | release 1.0.1: clock tree synthesis and global routing pass, detailed routing not finished; not run on release 1.1 | +207.7 ps after global routing (release 1.0.1) |
| gsic_ldl | `MAX_LAYERS 4` | hierarchical, 4 gsic_ldl_lane macros | clock tree synthesis and global routing pass (second run, request registered), detailed routing not finished | +54.5 ps after global routing |
| gsic_sic | `MAX_LAYERS 4` | hierarchical, 4 gsic_sic_lane macros | release 1.1: clock tree synthesis and global routing pass, detailed routing stopped for memory | +75.2 ps after global routing (release 1.1), +226.6 ps (release 1.0.1) |
| gsic_array_lane | one lane | lane of gsic_array | PASS | +972.7 ps |
| gsic_ldl_lane | one lane | lane of gsic_ldl | PASS | +38.4 ps |
| gsic_sic_lane | one lane | lane of gsic_sic | PASS (release 1.1) | +464.3 ps |
| H bank segment | gsic_ram_sp `WIDTH 1024 DEPTH 16 ADDR_W 4` | one H bank store of the full-size gsic_buf, 4 fakeram7_64x256 | first run routed, BC hold -28.4 ps; third run in hold repair after global routing, not finished | +946 ps (first run) |

## Known issues

Each line is a failing check, a missed target or a feature not yet built,
with its reason.

| Item | Status and reason |
|---|---|
| Op SOFT layout | on the release 1.1 RTL (commit a9e8fbd), gsic_regs, gsic_sched and gsic_sic_lane pass `make pnr` at full size and gsic_recip with its three users and gsic_order at `MAX_LAYERS 4`, and gsic_soft, new in release 1.1, passes at full size with 43,897 cells (section Layout). The rest were stopped or not started because the machine ran short of memory with four layout runs, the helpers' simulations and CI on it: gsic_sic at `MAX_LAYERS 4` with the new lane as 4 macros passed clock tree synthesis (423 hold buffers) and global routing at +75.2 ps WC and was stopped 24 minutes into detailed routing, gsic_rd at 16x4 passed clock tree synthesis (6,568 hold buffers, no setup violation) and was stopped in global routing, and gsic_buf at 16x4 and gsic_array with its lane macros were not laid out. gsic_array, the one changed unit not timed at full size on release 1.1, was not timed either: its run was stopped for CI in the previous attempt and held back for memory in this one (`make timing PNR_UNIT=gsic_array`). Every other changed unit meets timing at full size before layout, the least margin +296.0 ps in gsic_sic (`make timing`, implementation document, section Pre-layout timing) |
| Release checks of release 1.1 | run on the release 1.1 RTL (commit a9e8fbd) only in part, because layout runs held most of the machine's memory: `make gate-reset` passed at 16x4 on the RTL and the netlist, the 16x4 testbench build of `make gate-test` was stopped twice by the out-of-memory killer, and the 32x8 and 64x16 gate-level checks did not start. `make sizes` passed at 64x16, 64x8, 64x4, 32x16 and 32x8 and was not run at 32x4, 16x16, 16x8 and 16x4; it runs SIC jobs only. `make sweep` passed 70 of 70 runs (rand_a to rand_f and r32x8_rand on seeds 62000 to 62009), rand_f on seeds 62010 to 62039 as well, and r16x4_rand_f and r32x8_rand_f on case seeds 1 to 10; r16x4_rand was not swept on release 1.1 (verification document, sections Gate-level and four-state checks, The reduced builds and Seed sweeps). Release 1.0.1 passed every one of these at every size |
| Cover points of op SOFT | gsic_cover.sv has 31 cover points of op SOFT (92 in the plan in all). One, a y burst let go by the cut clause of the order rule, is reached only by soft_err_prior_y_held, which fails (next row), so `make coverage` still misses it and lists it as a known failure. A job start with the previous job's priors still in the prior buffer (DR-17) is reached once in the whole run (verification document, section Cover points) |
| Read past a prior cut | in soft_err_prior_y_held (16x16, every layer 256-QAM, an SLVERR on prior beat 121 while the y burst of REs 120 to 127 waits for its priors) the cut clause of the order rule lets that y burst go, and the block issues all 4 of its beats three cycles after the error beat. Its beats of REs 122 to 127 lie wholly past the cut, one cycle after the two-cycle slack of the interface specification, section Read errors, so gsic_cut_checker fails the case; it is listed as a known failure. The RTL must shorten a burst let go by the cut to the beats before it, or the specification must allow that one burst whole (verification document, section Cover points) |
| Mutant M30 | M30 makes a for loop in gsic_ldl_pipe endless, so the simulation of tb_engine aborts with `std::bad_alloc` in its first clock edge, before any check or the cycle watchdog can run, and the synthesis frontend refuses the mutated file. An abort is not a kill, so `make mutants` fails on M30 and lists it as a known failure (verification document, section Mutants) |
| Layout of release 1.0.1 | the runs of release 1.0.1 that did not finish, for machine time and memory, are in the implementation document, section Layout: gsic_rd and gsic_buf at 16x4 passed clock tree synthesis (6,175 and 33 hold buffers) and gsic_rd global routing at +398.1 ps; the three hierarchical units passed clock tree synthesis and global routing (gsic_array +207.7 ps, its detailed routing needing more than 15 GB; gsic_sic +226.6 ps; gsic_ldl +54.5 ps in its second run, after the first missed setup into its `recip_req_data` output, which is now registered), and the H bank segment routed completely in its first run but missed BC hold by 28.4 ps. So no run of a hierarchical unit, gsic_rd, gsic_buf or the macro store has been routed to sign-off |
| Timing margin | before layout, gsic_array keeps 93 ps from its `cfg_sigma2` input against the SDC's 781 ps port budget (`make timing`). gsic_ldl kept 89 ps to its `recip_req_data` output, and a layout run of it at MAX_LAYERS 4 missed that budget after global routing, so the request now leaves gsic_ldl from flops, one cycle later per pivot (design description, section Reciprocal). gsic_ldl has not been timed again since. Timed whole at 16x4 with their real far sides and before that change, the ldl-to-recip path kept 666.8 ps, and every path out of gsic_regs keeps at least 739.5 ps (implementation document, section The block timed whole), but wires are not in these figures
| Paths across units | the two chains that ran combinationally through more than one unit now start or end at flops: `y_valid` and the new `y_cut` of gsic_rd_ybuf are registers, and gsic_wr takes its LLR input into a two-entry skid buffer with a registered ready. The rated cycle counts moved by at most one cycle (`make test`). gsic_sched holds every array op until it is taken, and gsic_array takes and drops a pop that a read cut has overtaken, with the valid/ready rule asserted in both units' checkers and in the sched_handoff proof. gsic_top timed whole at 16x4 before layout (416,130 cells) keeps +426.3 ps at WC, and its worst path from one unit to another kept +666.8 ps before gsic_ldl registered its reciprocal request (gsic_ldl to gsic_recip, `make timing PNR_UNIT=gsic_top PNR_PARAMS="NUM_ANT 16 MAX_LAYERS 4"`). gsic_top was not laid out, so these figures have no wires
| Rated cycle counts | the completion's count leaves out the descriptor fetch before a job and the completion write after it. Counted by the testbench from the doorbell to the completion landing in memory, the 64x4 slot took 173,685 cycles, the 64x8 slot 132,278 and the 64x16 slot 129,684 (`make test`) |
| 64x4 margin | the 273-PRB slot is inside 192,000 cycles but above the design budget of 165,000, because each group waits about 5 cycles between its last z write and the sic's first take |
| Read lead at spread latency | with latency drawn from 80 to 120 cycles and heavy descriptor traffic, 16 bursts cover about 128 cycles and a 16-PRB 64x4 run took about 11% longer in `make unit-rd`. At the top level one job has little descriptor traffic, and the 273-PRB 64x4 slot with that spread stays inside 192,000 cycles (results above) |
| RREADY at 16 antennas | R is held for one cycle on each 16-antenna H beat whose second column is used, because the H bank takes one column a cycle. The interface specification states it, and the port-level checks allow exactly that |
| Flop storage | `make synth-count` checks the 4,096-bit limit on the arrays that Yosys sees, and a store written as a plain register vector escapes it, as release 1.1's 1,024-bit assembly register in gsic_wr did (five beats, 5,120 bits, now four). The design description names every store with its bits, and the count checks the arrays among them. Beside the RAM wrappers Yosys sees 26,919 bits of flop stores and 10,880 of constant tables in release 1.2, 37,807 bits of arrays in release 1.1 and 27,220 in release 1.0.1 (implementation document, section Synthesis) |
| Rules checked only in part | BUSY between a doorbell's B response and its fetch, which the specification leaves open (IDLE 0 there is checked), and the irq rise, whose set is seen at no port, so it is held from below by its event and from above only by the first read that shows the set, loose by that read's latency, or else to 64 cycles from the event. The beats that wait while RREADY is low are bounded for y only, because the interface specification gives no figure for the H and descriptor beats queued behind them (verification document, sections Traceability, The irq rise and STATUS around a doorbell) |
| Rules not checked | JOB_COUNT's wrap at 2^32, which no run reaches, and the master's disregard of RID, BID and RLAST, which only a memory that breaks AXI4 could show (verification document, section Traceability) |
| Verible | `make format-check` holds rtl/, dv/checkers/, dv/tb/ and the unit testbenches to the formatter, but the formal harnesses, the gate-level files and the mutant miters are neither formatted nor checked. The formatter still puts every argument of a long `$sformatf` on its own line, and it spreads a `$stable` or `$past` call over three lines in a named property and in an assertion longer than a line, which leaves 38 such calls in the checkers. `verible-verilog-lint` with its default rules, which is not run in CI, reports several hundred findings on the RTL and on the testbench (counted in the verification document), most of them SystemVerilog forms that Verilog-2005 cannot use, typed parameters and constant names in the tool's own case style (verification document, section Lint and formatting) |
| Reduced builds | every legal pair is linted and elaborated in CI, and `make sizes` (outside CI) passed one short SIC case at each of the nine, at ant = NUM_ANT and layers = MAX_LAYERS. Beyond that, 16x4 runs unit and top-level tests, and 32x8 eleven top-level cases (five of them op SOFT) but no unit test. The other six builds have no unit test, no random case in CI and no seed sweep |
| Seed sweep | on release 1.1 (commit a9e8fbd), rand_a to rand_f and r32x8_rand each ran once on every seed from 62000 to 62009 through `make sweep SWEEP_FIRST=62000 SWEEP_COUNT=10`, and all 70 passed, as did rand_f on seeds 62010 to 62039; r16x4_rand was not swept on release 1.1. On release 1.0.1 (commit b0de42a), rand_a to rand_e, r16x4_rand and r32x8_rand each ran on every seed from 61000 to 61014, and all 105 passed. Release 1.0's sweep, seeds 60000 to 60199 of the first six cases (1,199 of 1,200 passed, the failure a fault of the case generator, kept as rand_a_s60012) and seeds 70000 to 70019 of r32x8_rand (20 of 20), ran on RTL from before the registered y flags, the held array op, the LLR skid buffer, gsic_sic_lane and the lane port of gsic_ldl_lane, and was not run again (verification document, section Seed sweeps) |
| CI time | the last `bash .ci/run` of this release ran on a clean clone of commit da160fd with an empty HOME and `JOBS=4`, on 8 cores shared with two layout runs, and took 65 minutes: lint and elab at all nine sizes, then `make test` with 192 of 194 tests passing in 3,786 s wall and 16,010 s of CPU time, of which the mutants took 2,161 s wall. Its two failures were make-mutants (M30, listed) and make-coverage, whose one unhit cover point was listed afterwards with the exact line of that run's log. The full CI was not run again after that change to dv/tests/known_failures.txt, nor after the known-failure rule changed to ask that every failing line of a log be listed. On 47634e8, with nothing else on the 8 cores, `JOBS=6` took 35 minutes for 13,704 s of CPU time; at that rate the 16,010 s of CPU time of this release come to about 40 minutes, an estimate, not a measurement. That is past the half-hour aim, and most of the time goes to the Verilator builds of the coverage testbenches and to the mutants |
