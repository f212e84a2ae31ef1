# Comfrey-SCL

Comfrey-SCL is a run-time-configurable polar codec for the control channels
of a cellular modem. It decodes CRC-aided polar codes with an M-bit
symbol-decision successive-cancellation list (SCL) decoder, runs a queued
blind search over candidate lists, and contains a matching transmit encoder.
The RTL is SystemVerilog, and the testbenches are C++ on Verilator.

This is version 1.0, which the ID register reports as 0x43465910. The
release has every feature listed below. The targets it misses, and the
checks that did not run, are in the known issues at the end.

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
- The first g after each decision computed for every source path while
  pruning runs, and selected by the survivors, so that it costs no cycle.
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
and runs the command below. Test (whose models count line and branch
coverage) and then the coverage report, formal, mutants, and lint with elab
run side by side, and each step's wall time is printed.

```
make lint elab test coverage-report formal mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/cfy_top.f`) and on each common cell |
| `make test` | Model tests, unit benches and top-level tests listed in `dv/tests.txt`, built with coverage counts (`COVERAGE=0` for plain builds) |
| `make elab` | Yosys `read_slang` elaboration with latch, loop and driver checks |
| `make coverage-report` | Line and branch coverage of the RTL per unit, and the cover points, from the last `make test` |
| `make coverage` | `make test` on fresh counts, then the report |
| `make formal` | SymbiYosys proofs in `dv/formal/`, three at a time |
| `make mutants` | The mutation table of `dv/mutants/` (deliberate test bugs, applied to copies) |
| `make accept` | The use cases at acceptance size, outside CI |
| `make synth`, `make synth-unit UNIT=...` | Synthesis and timing on ASAP7, whole design or one unit (`REDUCED=1` for the reduced capacity) |
| `make pnr` | Layout of the units in `PNR_UNITS`, one at a time, with the routed-report and gate-level reset checks |
| `make gate-reset NETLIST=...`, `make gate-decode` | Reset from X of a synthesized netlist in Icarus, and one decode test on the flattened netlist |
| `make gate-core NETLIST_UNITS=...`, `make gate-path` | The decode-core and path benches with unit netlists in place of their RTL |
| `make model-accuracy` | Fixed-point against floating-point frame error rates |

## Measured results

Each figure below names the make target that measured it. Timing figures
before placement come from `make synth` of the whole design and from
`make synth-unit` on each unit. Layout runs alone per unit, because the
whole design (about 1,000,000 cells) is past what can be laid out here.
`cfy_seq`, `cfy_regs`, `cfy_pcms` and `cfy_crc` are laid out whole,
`cfy_seq` on the current RTL and the others on earlier RTL, and the other
units are not laid out. The reduced capacity
(`CFY_REDUCED`: NMAX 256, LMAX 4, 64 lanes) brings `cfy_mpu`, `cfy_enc`,
`cfy_path` and `cfy_lpn` under 40,000 cells.

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| (1024, 480) CRC32, L=4, M=4, q=4, last LLR to result, 2,000 frames at Eb/N0 1.35 dB | ≤ 2,000 cycles | worst 1,735, mean 1,728.7 cycles, bit-exact, 460 frames fail the CRC | `make accept` (`long_codeword`) |
| Blind search, 32 candidates with rate recovery, L=8, M=4, 20 lists, early termination on | ≤ 36,000 cycles | worst 6,240, mean 4,817 cycles, all three frames found in every list | `make accept` (`blind_rate`) |
| Same lists, early termination off | ≤ 36,000 cycles | worst 18,157, mean 15,736 cycles | `make accept` (`blind_rate_full`) |
| Parameter sweep, 1,000 jobs over N, K, E, L, M, q and CRC length | bit-exact | 1,485 candidates exact, 16 of 72 configurations over the per-unit budget, all at M = 1, worst by 294 cycles | `make accept` (`param_sweep`) |
| Soft combining, 200 pairs | bit-exact | 400 candidates exact | `make accept` (`comb_sweep`) |
| Encoder and noiseless loopback, 1,000 jobs, both streams under backpressure | bit-exact, payload back | every payload decoded back | `make accept` (`enc_loopback`) |
| LLR beats accepted per cycle through combined candidates | 1 | 1.000 in each of the four combined cases | `make accept` (`comb_ingest`) |
| LLR beats accepted per cycle with a bank free, 32 candidates at N = E = 128, own tables and buffers | 1 | 0.39 to 0.47 over the first two packets of each list (missed) | `make test` (`tb_stream_rate`) |
| Combining buffer load at N = 512, 12-cycle read latency, E = N, 2N and 4N (read and write-back) | | 0.306, 0.545 and 0.856 beats per cycle over all cycles | `make test` (`unit_llrin_comb_rate`) |
| Candidate tokens at N = 128, own frozen set and map per candidate | one per 8 cycles or better | mean interval 7.1 cycles | `make test` (`unit_jobq_token_rate`) |
| Fixed point against floating point at FER 1e-2, (1024, 480), 20,000 frames per point | ≤ 0.2 dB | 0.010 dB | `make model-accuracy` |
| Same, N=512, K=140, L=8, q=16 and q=4 | ≤ 0.2 dB | 0.004 dB and 0.002 dB | `make model-accuracy` |
| LLR ingest, N=512 and 1,024, 8x repetition and unaligned puncture | 16 LLRs per cycle | 16.00 and 15.88 LLRs per cycle | `make test` (`unit_llrin_rate`) |
| Worst setup slack, slow corner, 450 MHz, whole design before placement, release 1.0 RTL | ≥ 0 ps, 333 ps aim | 376.8 ps, every unit above 333 ps | `make synth` |
| Same, with the g look-ahead | ≥ 0 ps, 333 ps aim | not measured: the run was stopped in Yosys before it finished | `make synth` |
| Worst setup slack of each unit alone, final RTL where re-run | ≥ 333 ps aim | 1.5 ps (`cfy_mpu`, a port path through shared adders) to 1,040.2 ps (`cfy_pcms`), none negative | `make synth-unit` |
| Routed units, WC and BC, 450 MHz | no negative slack, no DRC | `cfy_seq` of the current RTL 238.1 and 589.7 ps setup, 8.3 and 18.2 ps hold, 0 DRC; `cfy_regs`, `cfy_pcms` and `cfy_crc` clean on earlier RTL | `make pnr` |
| Decode on unit netlists | bit-exact | decode-core bench with the `cfy_crc` and `cfy_mask` netlists, path bench with `cfy_crc`, seeds 1 to 3 pass | `make gate-core`, `make gate-path` |
| Reset from X of the reduced top netlist | every control output known | 11 of 11 known (earlier RTL) | `make gate-reset` |
| Cells, whole design (release 1.0 RTL) | | 1,002,760, 127,971.1 um2, 86,941 flops | `make synth` |
| Formal proofs | pass | 9 tasks pass: pointer manager by k-induction, job completion and result requests unbounded, pruning network bounded at depth 10, result order and summary at depth 12 | `make formal` |
| Mutants killed | 30, at most two waived | 28 killed, 2 waived (m28, m38) | `make mutants` |
| Line and branch coverage | ≥ 90% | whole suite: 99.3% lines, 98.3% branches, 101 of 101 cover points | `make test` then `make coverage-report` |
| CI wall time, all steps | ≤ 30 min aim | 25 min 31 s on this machine kind, otherwise idle | `.ci/run` |

## Known issues

The full list, with reasons, is in `doc/known_issues.rst`.

- The whole design meets 450 MHz before placement on release 1.0, but has
  not been synthesized with the g look-ahead and the later front-end and
  `cfy_lpn` changes, which are timed unit by unit only. `cfy_mpu` alone
  stays below the 333 ps aim on a port path.
- 16 of 72 configurations of the parameter sweep exceed the per-unit cycle
  budget, all at M = 1, where the stage-one costs take one registered cycle.
- Eight units are not laid out, three of the four routed units are of
  earlier RTL, and no top-level test has run on a netlist.
- The first two packets of a job of short packets wait for the job's first
  reads (`tb_stream_rate`, a known failure).
- After a failed combining write-back the buffer is undefined, and a later
  candidate that combines on it gets no error.
