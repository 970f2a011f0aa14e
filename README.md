# Grenaa-SIC

Grenaa-SIC is a massive-MIMO uplink detector IP block for up to 64 receive
antennas and 16 spatial layers. It runs ordered MMSE successive interference
cancellation with per-PRB SINR ordering and Sherman-Morrison downdates of the
inverse, and it writes QPSK to 256-QAM max-log LLRs. Firmware drives it
through a descriptor ring in shared memory, an AXI4-Lite register slave and
one interrupt. All data moves over one AXI4 master with a 1024-bit data bus.
The RTL is Verilog-2005 on one clock (384 MHz target in ASAP7), the
testbench is SystemVerilog, and the reference model is Python with NumPy.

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

## Layout of the repository

| Folder | Contents |
|---|---|
| rtl/ | the RTL, one module per file, and the file list `rtl/gsic.f` |
| dv/ | testbenches, bound checkers, the reference model (`dv/model/gsic_model`), the case generator, formal harnesses and mutants |
| doc/ | the interface specification, the numerics specification, the design description, the verification plan, the design-review table and the C register header `doc/gsic_regs.h` |
| syn/ | Yosys scripts and the layout flow configuration |

## Running it

The test command is `make test`. CI runs `bash .ci/run`, which installs the
Python packages it needs (numpy, py3gpp, pytest) and then runs `make lint`,
`make elab` and `make test`. `make test` also runs `make accuracy`,
`make formal`, `make coverage` and `make mutants` as checks beside the
tests, and a failure listed in `dv/tests/known_failures.txt` is reported
without failing the run. Verilator, slang, Yosys and SymbiYosys come
with the machine image.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | model self-checks, every unit testbench and the top-level cases of `dv/tests/top_tests.txt` |
| `make test-model` | the self-checks of the transaction-level and numerics models (pytest) |
| `make unit-NAME` | one unit testbench from `dv/units/NAME` |
| `make top-CASE` | one top-level case from the case generator |
| `make accuracy` | the bit-accurate model against the double-precision MMSE-SIC |
| `make synth` | coarse Yosys synthesis of the full-size block, multiplier and memory counts |
| `make formal` | SymbiYosys proofs at small sizes |
| `make coverage` | line, branch and cover-point coverage of the RTL over every test |
| `make mutants` | the deliberate one-line RTL faults of `dv/mutants/table.tsv`, each on a copy against its test |
| `make mutant-proofs` | the equivalence proofs of the surviving mutants in `dv/mutants/proved.txt` and of the bounded miter of M07 (about 30 minutes, outside CI) |
| `make pnr PNR_UNIT=gsic_recip` | one unit through the layout flow (release step, not in CI) |

## Features that work today

Every item below runs in `make test` at the top level against the
transaction-level reference model, bit for bit, with 100-cycle memory
latency, 20% random backpressure on every AXI channel, every bound checker
on and a random initial state.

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
* The corner cases of the requirements: identical channels at small and
  typical sigma2, an all-zero channel at 1 and 16 layers, exact SINR ties,
  one layer, and an SLVERR on a channel read in mid-job followed by a clean
  job.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| 64x4, 273 PRBs, 12 symbols, SIC | 173,570 cycles | 192,000 | `make test` (top-sic_64x4_p273) |
| 64x4, 273 PRBs, 12 symbols, MMSE | 173,522 cycles | 192,000 | `make test` (top-mmse_64x4_p273) |
| 64x16, 51 PRBs, 16-QAM, SIC | 129,558 cycles | 192,000 | `make test` (top-rated_64x16_p51) |
| 64x8, 106 PRBs, 64-QAM, SIC | 132,144 cycles | 192,000 | `make test` (top-rated_64x8_p106) |
| Inverse chain per PRB at 4, 8 and 16 layers (largest) | 371, 718, 1,644 cycles | within the period: 586, 1,188, 2,440 | `make unit-engine` |
| SNR gap at BER 1e-2, 64x16 16-QAM | +0.008 dB | at most 0.3 dB | `make accuracy` |
| SNR gap at BER 1e-2, 64x8 64-QAM | -0.001 dB | at most 0.3 dB | `make accuracy` |
| Hard-decision agreement at float BER 1e-3, 64x16 16-QAM | 99.984% | at least 99.5% | `make accuracy` |
| Hard-decision agreement at float BER 1e-3, 64x8 64-QAM | 99.985% | at least 99.5% | `make accuracy` |
| Multipliers wider than 8x8 | 294 | at most 300 | `make synth` |
| Bits in RAM wrappers | 144,160 | at most 160 kbit | `make synth` |
| Bits in all storage arrays, flop FIFOs included | 177,556 | at most 160 kbit | `make synth` |
| RTL line coverage over all tests | 99.7% | at least 90% | `make coverage` |
| RTL branch coverage over all tests | 99.2% | at least 90% | `make coverage` |
| Test-plan cover points hit | 51 of 54 | all | `make coverage` |
| Formal proofs (AXI4-Lite slave, PRB handoff, RE interleaver, write bursts) | 4 of 4 pass | all | `make formal` |
| Layout of gsic_recip and gsic_llr, worst setup slack at WC | +628 ps and +620 ps, no DRC violation | no negative slack | `make pnr` |

The cycle counts run from job start to the last LLR write response, as the
block writes them into the completion. The per-stage word lengths and their
mean absolute errors are in the numerics specification, section
"Measured accuracy".

## Known issues

Each line is a failing check, a missed target or a feature not yet built,
with its reason.

| Item | Status and reason |
|---|---|
| Mutant M31 | survives its test `unit-engine` (`make mutants`). Its loop starts two lanes past the mask, and the reads past the mask never take the if, so it is likely equivalent, but it has neither a proof nor a killing test. Both waivers are taken by M07 (proved to depth 40 only) and M16 (equivalent by reading), and M24 and M26 are proved equivalent (`make mutant-proofs`), so `make-mutants` is listed in `dv/tests/known_failures.txt` |
| Cover points | 3 of the test plan's 54 cover points are not hit by any test (`make coverage`): a queue reset during a completion write, a register read in the first cycle after reset, and a saturated reciprocal at the top level, which the pivot clamp and the sigma2 floor may make unreachable; `make-coverage` is listed in `dv/tests/known_failures.txt` |
| Storage bits | the RAM wrappers hold 144,160 bits, but every storage array counted together, flop FIFOs and the sic's 9,832-bit z ring included, is 177,556 bits, over 160 kbit if flop arrays count as RAM (`make synth`) |
| Layout | only gsic_recip and gsic_llr have been through `make pnr` (both routed with no DRC violation and no negative slack at either corner); the other units have not been laid out, and gsic_rd at full size (55,658 cells) needs a reduced-size run |
| Timing | no unit other than gsic_recip and gsic_llr has been synthesized and timed, so the 2.604 ns pipelining of the rest is checked by reading only |
| Gate-level check | the synthesized netlist has not been simulated from X in Icarus; it needs simulation models for the platform's RAM macros, whose shipped models do not overwrite on write |
| Four-state simulation | Verilator simulates two states, so the checkers' X checks cannot fire; no four-state run has been made |
| RREADY rule | "R is back-pressured only while the array stalls" is not checked at the ports, where the array cannot be seen |
| Read lead at spread latency | with latency drawn from 80 to 120 cycles and heavy descriptor traffic, 16 bursts cover about 128 cycles and a 16-PRB 64x4 run took about 11% longer in `make unit-rd`; at the specified 100 cycles nothing is lost |
| 64x4 margin | the 273-PRB slot takes 173,570 cycles (`make test`), inside 192,000 but above the design budget of 165,000, because each group waits about 5 cycles between its last z write and the sic's first take |
| Write buffer | gsic_wr holds five beats in flops instead of the four first budgeted, to keep 8 bytes per cycle across burst boundaries |
| Testbench lint | testbench and checker files are built with `-Wno-lint -Wno-style` and are not Verible-formatted, because Verible splits every `$sformatf` call |
| Reduced builds | the engine and the sic were simulated only at MAX_LAYERS = 16, and gsic_sic needs MAX_LAYERS to be a power of two |
| Reset cases | `reset_mid_job` and `qreset_mid_job` assume the job is still running 8,000 cycles after the doorbell |
| gsic_regs size | gsic_regs.v is about 800 lines, near the 600-line split guide |
