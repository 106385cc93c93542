# Arverne-SD

Arverne-SD is a soft-output MIMO sphere detector for the uplink of a 5G
baseband. It detects one to four layers over two to eight receive ports,
QPSK to 256-QAM per layer, and writes one word of 8-bit max-log LLRs per
resource element (RE). The word of RE k of a symbol strobed on cycle T leaves
on cycle T + L + floor(k * P), whatever the channel, because every search has
a node budget cut to the time left before that cycle. The design is
hand-written SystemVerilog for one 333 MHz clock on ASAP7.

## Block diagram

```
            APB4                       sym_strobe
              |                            |
        +-----------+   staged cfg   +-----------+  slots, symbol table,
        | asd_regs  |--------------->| asd_timing|  flush and abort to all units
        +-----------+                +-----------+
          | descriptors                    |
          v                                v
  AXI4  +----------------+   +--------+   +----------------+
 <----->| asd_chan_fetch |-->| asd_qr |-->| asd_chan_store |  R, Q^H, noise (2 banks)
        +----------------+   +--------+   +----------------+
                                                  |
 AXI-S  +---------------+    RE buffer    +------------+
 ------>| asd_re_ingest |---------------->| asd_rotate |  y~ = Q^H y, job or erasure
        +---------------+                 +------------+
                                             |       |
                                   jobs      v       | erasures
                                  +--------------+   |
                                  | asd_dispatch |   |  ready queue, node budgets
                                  +--------------+   |
                                         |           |
                                  +--------------+   |
                                  | asd_pe_array |   |  NUM_PE x 4 search contexts
                                  +--------------+   |
                                         | results   |
                                  +--------------+   |
                                  |   asd_llr    |   |
                                  +--------------+   |
                                         | words     v
                                  +-------------------+
                                  |    asd_egress     |----> AXI-S LLR words
                                  +-------------------+      on their fixed cycles
```

## Features

- Sorted MMSE QR per channel group on a CORDIC Givens array, one 8x4
  matrix every 8 cycles, with the layer permutation recorded.
- Rotation of one RE every two cycles on 48 multipliers with the
  three-multiplier complex product.
- Depth-first single-tree search with soft output, or K-best (K up to 8), on
  four interleaved contexts per PE. The regularization bias sigma^2 |s|^2 is
  removed from the leaf metric.
- Node budgets from a per-RE allowance and a pooled surplus with floor, cap
  and carry-over, cut by the time left before each RE's output slot.
- Reorder buffer addressed by a running sequence number, fractional pacing,
  64-entry output FIFO, erasures for late samples, late channels and search
  deadline misses, overlap flush, abort and a configuration arm bit.
- `NUM_PE` is a parameter (24 by default). The RTL is in `rtl/` with file
  lists, and the register header for software is `sw/asd_regs.h`.

The specification is `doc/interface.rst` with the sections it includes, the
test plan and file formats are in `doc/verification.rst`, and the design
review with the test that covers each case is in `doc/design_review.rst`.
Known failures, missed targets and open weaknesses are listed in
`doc/known_issues.rst`.

## Running the tests

```
make lint test elab
```

This is the command that CI runs through `.ci/run`. It needs Verilator 5,
slang, Yosys with `read_slang`, Verible and Python 3 with NumPy.
`make test` runs every line of `dv/tests.list`: unit tests against the
reference model's vectors, model self-tests and the top-level tests, each
of which compares every output word, its cycle and its `tuser` with the
bit-exact model in `dv/model/`. Tests listed in `doc/known_issues.rst` are
run and reported as known.

Other targets: `make accuracy` (the requirements' accuracy figures),
`make formal` (bounded proofs of the dispatcher and the egress),
`make mutants` (the one-line faults of `dv/mutants/table.tsv`, each run on
a copy of `rtl/` against its test),
`make syn-unit UNIT=<module> FILES=<file list>` (ASAP7 synthesis of one unit
to the floorplan stage at 3.0 ns, slow corner).

## Measured results

| Figure | Target | Measured | How |
|---|---|---|---|
| Top-level tests, every word, cycle and `tuser` as the model gives | all pass | 29 of 29 pass | `make test` |
| Throughput at 4 layers, 8 ports, 256-QAM, 20 symbols at NR strobe spacing, four per SNR point from 15 to 35 dB | 91.7 M RE/s, zero deadline misses | no deadline miss, no flush, no erasure at P = 3.625 | `make test` (`top_throughput`) |
| 4x4 16-QAM hard decision, gap to exhaustive ML at VER 1e-2 | <= 0.5 dB | 0.05 dB | `make accuracy` |
| 4-layer 256-QAM hard decision, gap to a floating-point sphere decoder | <= 1.0 dB | 0.00 dB | `make accuracy` |
| Default-budget LLRs within 2 LSB of clipped max-log (15 to 35 dB pooled) | >= 95% of bits | 80.7% (missed) | `make accuracy` |
| Channel fetch rate with bursts outstanding 256 cycles | 0.5 beat per cycle | 0.500 (0.469 with 256 cycles to the first beat) | `make unit-chan_fetch` |

The accuracy figures are computed on the bit-exact reference model with the
default registers. The model matches the RTL word for word in the top-level
tests, but the accuracy runs themselves are not simulated in RTL.

Unit synthesis at 3.0 ns on the ASAP7 slow corner (`make syn-unit`,
floorplan stage, before placement):

| Unit | Worst setup slack | Cells |
|---|---|---|
| `asd_regs` | +1.43 ns | 7,645 |
| `asd_timing` | +0.68 ns | 37,751 |
| `asd_re_ingest` | +0.63 ns | 78,282 and 4 RAM macros |
| `asd_chan_fetch` | +0.54 ns | 33,164 and 4 RAM macros |
| `asd_qr_level` (largest level of the QR array) | +1.17 ns | 318,507 |
| `asd_chan_store` | +0.38 ns | 27,610 and 54 RAM macros |
| `asd_rotate` | +1.05 ns | 150,955 |
| `asd_dispatch` | +0.29 ns | 30,968 and 48 RAM macros |
| `asd_pe` (one PE, with K-best) | +0.58 ns | 298,767 |
| `asd_llr` | +0.55 ns | 123,534 |
| `asd_egress` | +1.15 ns | 76,050 and 25 RAM macros |

Not run yet: synthesis of the whole QR engine, of the PE array and of the
full design (`make synth`), place and route (`make pnr`), the coverage
target, and gate-level simulation. These targets do not exist yet.
