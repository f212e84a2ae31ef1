# Comfrey-SCL

Comfrey-SCL is a run-time-configurable polar codec for the control channels
of a cellular modem. It decodes CRC-aided polar codes with an M-bit
symbol-decision successive-cancellation list (SCL) decoder, runs a queued
blind search over candidate lists, and contains a matching transmit encoder.
The RTL is SystemVerilog, and the testbenches are C++ on Verilator.

## Block diagram

```
 APB4 ─► cfy_regs ──(rings, defaults, abort)──► cfy_jobq ◄──► AXI4 master (128)
                                                  │  candidates, tables, results
 AXIS LLR (128) ─► cfy_llrin ─► banks A/B ─► cfy_pcms ─► cfy_lmem (level-1 store)
                                                  │
       cfy_seq ─► cfy_mpu (128 PUs) ◄──► cfy_lmem ─► cfy_mask ─► cfy_lpn
          ▲                                 ▲                      │
          └──────── cfy_crc ◄──── cfy_path ◄────── survivors ──────┘
 AXIS enc in (64) ─► cfy_enc ─► AXIS enc out (64)        irq_o ◄── cfy_regs
```

## Features

- Code length N from 32 to 1,024, received length E up to 8,192 with
  repetition, puncturing or shortening through a firmware-loaded map of 32
  sub-blocks.
- List size L of 1, 2, 4 or 8, symbol size M of 1, 2 or 4 bits, and q from 1
  to 2^M first-stage survivors, chosen per job.
- Two-stage list pruning (all-pairs ranking, then bitonic merging) with a
  total-order tie-break, and pre-computation of every level-1 message so
  that channel LLRs are not kept during decoding.
- CRC of 0 to 32 bits with any polynomial and initial value, a 16-bit
  identifier XORed into the last CRC bits, CRC-aided final selection and
  path-metric early termination.
- Decode and encode rings in system memory, candidate lists of up to 64
  entries with results in list order, soft combining against a stored
  buffer, abort by ring index, and a job status word per job.
- APB4 registers (`include/cfy_regs.h`), a 128-bit AXI4 master, a 128-bit
  LLR stream, 64-bit encoder streams and one interrupt.

The datasheet is in `doc/`: `specification.rst` (algorithm and arithmetic),
`interface.rst` (ports, registers, memory formats, errors),
`microarchitecture.rst`, `design_review.rst`, `verification_plan.rst`,
`width_study.rst`, `timing.rst`, `mutants.rst` and `known_issues.rst`.

## Running the checks

The checks need Verilator, slang, Yosys and SymbiYosys on PATH, a C++17
compiler, Python 3 with NumPy and galois. `.ci/run` installs what is missing
and runs the same command as below.

```
make lint test elab mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/cfy_top.f`) and on each common cell |
| `make test` | Model tests, unit benches and top-level tests listed in `dv/tests.txt` |
| `make elab` | Yosys `read_slang` elaboration with latch, loop and driver checks |
| `make formal` | SymbiYosys proofs in `dv/formal/` |
| `make mutants` | The mutation table of `dv/mutants/` |
| `make synth` | Synthesis and timing of the whole design on ASAP7 |
| `make model-accuracy` | Fixed-point against floating-point frame error rates |

## Measured results

Each figure below names the make target that measured it. Timing figures
come from a synthesis before placement, on an earlier snapshot of the RTL.

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| (1024, 480) CRC32, L=4, M=4, q=4, last LLR to result | ≤ 2,000 cycles | 1,981 cycles (worst of 4 frames) | `make test` (`tb_long_codeword`) |
| Blind search, 32 candidates, L=8, M=4 | ≤ 36,000 cycles | 4,374 cycles, 26 candidates stopped early | `make test` (`tb_blind_search`) |
| One N=512, K=140, L=8, M=4 candidate, no early termination | | 939 cycles | `make -f dv/unit/core/core_int.mk run` with `--perf` |
| Fixed point against floating point at FER 1e-2, (1024, 480), 20,000 frames per point | ≤ 0.2 dB | 0.010 dB | `make model-accuracy` |
| Same, N=512, K=140, L=8, q=16 and q=4 | ≤ 0.2 dB | 0.004 dB and 0.002 dB | `make model-accuracy` |
| LLR ingest, N=512 and 1,024, 8x repetition and unaligned puncture | 16 LLRs per cycle | 16.00 and 15.88 LLRs per cycle | `make test` (`unit_llrin_rate`) |
| Worst setup slack, slow corner, 450 MHz | ≥ 0 ps | -1,048.0 ps | `make synth` |
| Cells, whole design | | 912,481 | `make synth` |
| Mutants killed | 30, at most two waived | 28 killed, 2 waived | `make mutants` |

## Known issues

The full list, with reasons, is in `doc/known_issues.rst`.

- The 450 MHz clock is not met: -1,048.0 ps worst slack before placement.
- `make pnr` and `make coverage` are not written.
- `make formal` is not yet part of CI.
- CI takes about 12 minutes for lint, test and elab, above the ten-minute
  aim, plus about 15 minutes of mutants.
