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
`make elab` and `make test`. Verilator, slang, Yosys and SymbiYosys come
with the machine image.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | model self-checks, every unit testbench and the top-level cases of `dv/tests/top_tests.txt` |
| `make unit-NAME` | one unit testbench from `dv/units/NAME` |
| `make top-CASE` | one top-level case from the case generator |
| `make accuracy` | the bit-accurate model against the double-precision MMSE-SIC |
| `make synth` | coarse Yosys synthesis of the full-size block, multiplier and memory counts |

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

The cycle counts run from job start to the last LLR write response, as the
block writes them into the completion. The per-stage word lengths and their
mean absolute errors are in the numerics specification, section
"Measured accuracy".
