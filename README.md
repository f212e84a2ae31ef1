# Comfrey-SCL

Comfrey-SCL is a run-time-configurable polar codec for the control channels
of a cellular modem. It decodes CRC-aided polar codes with an M-bit
symbol-decision successive-cancellation list (SCL) decoder, runs a queued
blind search over candidate lists, and contains a matching transmit encoder.
The RTL is SystemVerilog, and the testbenches are C++ on Verilator.

This is release 1.2, which the ID register reports as 0x43465912. It adds
fast nodes (rate-0, rate-1, REP and SPC subtrees decoded inside the list),
enabled per kind by the descriptor or the DEF_FAST register, and keeps up to
eight decode jobs in flight. Fast nodes decode bit-exact to the model in the
top-level tests and acceptance runs, and their mutants are in the table,
every row killed, proved or waived. At N = 1,024 they take the mean of the
parameter sweep from 2,948 to 1,187 cycles, and no configuration is slower
with every kind on at seeds 1 and 2. Their budget rows are missed in 26 of
72 configurations after two attempts, so the release figures of the fast
nodes are those measured, not the budget. The whole design, assembled from
its unit netlists, has positive setup slack at 450 MHz before placement, and
every unit decodes at the top level as a netlist of the final RTL. The units
laid out are timed with their reset recovery, removal and reset-to-data
paths, and with output hold checks that can fail. That, the other targets
missed and the checks that did not run are in the known issues at the end.

## Block diagram

```
 APB4 ─► cfy_regs ──(rings, defaults, abort)──► cfy_jobq ◄──► AXI4 master (128)
                                                  │  candidates, tables, results
 AXIS LLR (128) ─► cfy_llrin ─► banks A/B ─► cfy_pcms ─► cfy_lmem (level-1 store)
                                                  │
       cfy_seq ─► cfy_mpu (128 PUs) ◄──► cfy_lmem ─► cfy_mask ─► cfy_lpn
                      └──► cfy_node (fast nodes) ──────────────────▲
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
- Fast decoding of rate-0, rate-1, REP and SPC subtrees of 2M to N/2
  positions inside the list, each kind enabled per job, with the node
  classes computed as a frozen set is loaded (see the known issues).
- CRC of 0 to 32 bits with any polynomial and initial value, a 16-bit
  identifier XORed into the last CRC bits, CRC-aided final selection and
  path-metric early termination.
- Decode and encode rings in system memory, with up to eight decode jobs
  fetched ahead, so that a job's descriptor, first entries and tables are
  read while the jobs ahead are still decoding, candidate lists of up to 64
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
| `make gate-top REDUCED=1 NETLIST_UNITS=...` | The reduced top-level harness with unit netlists in place of their RTL, test `gate_top` |
| `make model-accuracy` | Fixed-point against floating-point frame error rates |

## Measured results

Each figure below names the make target that measured it, and is of the
release 1.1 RTL unless the row says otherwise. Timing figures before
placement come from `make synth`, which synthesizes every unit alone,
assembles the whole design from the unit netlists and times it, and from
`make synth-unit` on each unit. Layout runs alone per unit, because the
whole design (about 1,000,000 cells) is past what can be laid out here.
`cfy_seq`, `cfy_regs`, `cfy_pcms` and `cfy_crc` are laid out whole and
`cfy_node` reduced, all on the shipped RTL, the reduced `cfy_lpn` and
`cfy_mpu` were stopped in detailed routing by the memory limit on both
attempts, and the other units are not laid out. The reduced capacity (`CFY_REDUCED`:
NMAX 256, LMAX 4, 64 lanes) brings `cfy_enc` (22,084 cells) and `cfy_lpn`
(30,144) under 40,000 cells, `cfy_path` to 45,160 and `cfy_mpu` to 45,879
(`make synth REDUCED=1`, commit a648ed6, whose RTL of these four units ships).

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| (1024, 480) CRC32, L=4, M=4, q=4, last LLR to result, 2,000 frames at Eb/N0 1.35 dB | ≤ 2,000 cycles | worst 1,735, mean 1,728.7 cycles, bit-exact, 425 frames fail the CRC; two runs from the same seed gave the same frames (digest 31f72f6bfee4dfbf), count and cycles | `make accept` (`long_codeword`) |
| Blind search, 32 candidates with rate recovery, L=8, M=4, 20 lists, early termination on | ≤ 36,000 cycles | worst 6,173, mean 4,851 cycles, all three frames found in every list | `make accept` (`blind_rate`) |
| Same lists, early termination off | ≤ 36,000 cycles | worst 18,024, mean 16,410 cycles | `make accept` (`blind_rate_full`) |
| Parameter sweep, 1,000 jobs over N, K, E, L, M, q and CRC length | bit-exact, per-unit budget | 1,000 first candidates measured (a job with an early-termination threshold decoded again without it and timed), 72 of 72 configurations measured, every configuration within budget (worst margin +36 cycles), seed 1 (commit 256cc04, the RTL before the abort status change). Earlier, 1.2 RTL before the fast nodes: worst margin +40 cycles | `make accept` (`param_sweep`) |
| Soft combining, 200 pairs | bit-exact | 400 candidates exact in 307 jobs | `make accept` (`comb_sweep`) |
| Encoder and noiseless loopback, 1,000 jobs, both streams under backpressure | bit-exact, payload back | every payload decoded back, 171.3 cycles per encode job (worst 487) | `make accept` (`enc_loopback`) |
| LLR beats accepted per cycle while a bank is free, jobs of 1, 2 and 32 candidates back to back, N 32 to 1,024, read latency 1, 12 and 30 cycles | 1 | every counted beat taken on seeds 1 to 7 (1.2 RTL with the combining read split into body and tail) | `make test` (`tb_jobs_back_to_back`) |
| Same, two lists of 32 candidates at N = E = 128 in one doorbell, own tables and buffers | 1 | 1.000 in all four cases, lane collisions below N = 512 allowed as the interface states | `make test` (`tb_stream_rate`) |
| LLR beats accepted per cycle through combined candidates, four (N, E) pairs from (512, 2,048) to (1,024, 8,192) | 1 | 1.000 in every case | `make accept` (`comb_ingest`) |
| Candidate token interval across a job boundary, N = 128, own tables, after a job of 32 | as within a list | 7.8 cycles at 1-cycle latency (7.3 within a list), 10.0 at 12 cycles (9.1) | `make test` (`unit_jobq_boundary_l1`, `_l12`) |
| Candidate tokens at N = 128, own frozen set and map per candidate, 12 cycles of read latency | mean below 8 cycles | 7.13 to 7.40 cycles at the ports on seeds 1 to 6 (1.2 RTL with eight jobs in flight, before the three-beat entry read) | `make test` (`tb_jobs_token_rate`) |
| Jobs of 1 and 2 candidates queued in time, N 32 to 128, L = 1, read latency 1, 12 and 30 | no first packet waits for its own reads | passes on seeds 1 to 6 (1.2 RTL before the three-beat entry read) | `make test` (`tb_jobs_short_chain`) |
| Combining buffer load at N = 512, 12-cycle read latency, E = N, 2N and 4N (read and write-back) | | 0.306, 0.545 and 0.856 beats per cycle over all cycles | `make test` (`unit_llrin_comb_rate`) |
| Fixed point against floating point at FER 1e-2, (1024, 480), 20,000 frames per point | ≤ 0.2 dB | 0.010 dB | `make model-accuracy` |
| Same, N=512, K=140, L=8, q=16 and q=4 | ≤ 0.2 dB | 0.004 dB and 0.002 dB | `make model-accuracy` |
| Same three with every fast-node kind in the fixed-point model, against the floating-point walk | ≤ 0.2 dB | 0.010, 0.004 and 0.002 dB | `make model-accuracy` |
| Fast nodes at the top level, every kind alone and together, N 32 to 1,024, L 1 to 8, M 1, 2, 4 | bit-exact | `tb_fast_sweep` (40 jobs, 56 or 57 candidates), `tb_fast_cases` (53 jobs, 122 candidates) and `tb_fast_jobs` (41 jobs, 119 candidates) pass on seeds 1 to 6 (1.2 RTL, commit 9884695) | `make -f dv/tb/tb.mk tb-fast_sweep tb-fast_cases tb-fast_jobs TB_SEED=1` to `6` |
| Same sweep at acceptance size, 1,000 jobs | bit-exact | 1,396 candidates exact, with 5,515 rate-0, 3,159 rate-1, 4,799 REP and 1,778 SPC nodes decoded fast in the model (commit 9884695) | `make accept-fast` (`fast_sweep`) |
| (1024, 480) CRC32, L=4, M=4, q=4, last LLR to result, the 2,000 frames of `long_codeword` with every fast-node kind off and then on | ≤ 2,000 cycles | kinds off worst 1,734, mean 1,728.6 cycles, 425 frames fail the CRC; every kind worst 1,296, mean 1,288.8 cycles, 422 fail; bit-exact both ways, frame digest 31f72f6bfee4dfbf (commit 9884695) | `make accept-fast` (`long_codeword_fast`) |
| Blind search, 32 candidates with rate recovery, L=8, M=4, 20 lists, early termination on, every fast-node kind off and then on | ≤ 36,000 cycles | kinds off worst 6,035, mean 4,654 cycles; every kind worst 5,930, mean 4,520 cycles; all three frames found in every list both ways (commit f3cc1ad). Commit 9884695 gave 6,006 and 5,003 off, 6,708 and 5,061 on. Each pass has its own threshold, and the lists differ from those of `blind_rate`, because their valid frames must decode both ways | `make accept-fast` (`blind_rate_fast`) |
| Same lists, early termination off | ≤ 36,000 cycles | kinds off worst 19,447, mean 16,137 cycles; every kind worst 18,887, mean 15,672 cycles (commit 9884695) | `make accept-fast` (`blind_rate_full_fast`) |
| Parameter sweep, 1,000 jobs, each decoded with every fast-node kind off and then on | bit-exact both ways, per-unit budget with fast nodes, no configuration slower with fast nodes | 1,000 first candidates measured both ways in 72 of 72 configurations, exact both ways; no configuration slower with every kind, but 26 configurations miss the budget, so the run fails; worst by 436 cycles at N = 1,024, L = 1, M = 1 (seed 1, commit 256cc04, the RTL before the abort status change; the same figures as commit 921425c, which measured 961 first candidates). Seed 2 on commit 921425c: 955 measured, none slower, 24 over the budget, worst by 468 cycles. Commit fa9c0ae missed in 41 (worst 589) and was slower in (32, 8, 4) at seed 2 | `make accept-sweep-fast` |
| Combining reads of aborted candidates on the AXI read port, 48 rounds of three jobs, N 256 to 1,024 | as Interface, Section 7.3 allows | 131 to 146 aborted candidates judged per seed, 34 to 38 with the body read and no tail, seeds 1 to 10 pass (commit fa9c0ae) | `make test` (`tb_abort_comb_reads`) |
| LLR ingest, N=512 and 1,024, 8x repetition and unaligned puncture | 16 LLRs per cycle | 16.00 and 15.88 LLRs per cycle | `make test` (`unit_llrin_rate`) |
| Worst setup slack, slow corner, 450 MHz, whole design assembled from unit netlists, before placement | ≥ 0 ps, 333 ps aim in every unit | 313.7 ps on commit 613ade9, whose RTL ships but for the ring index and request hold changes of `cfy_jobq` and `cfy_regs`, no TNS; every unit group at or above the aim but `cfy_mpu` (313.7 ps, look-ahead select); `cfy_node` 336.1 ps, `cfy_lmem` 438.1 ps, `cfy_lpn` 453.3 ps, `cfy_path` 493.5 ps; BC hold -2.0 ps (`cfy_path`, register to RAM macro, ideal clocks); 1,214,377 cells. The same worst figure on commit e3f6f72, before the abort status change. Earlier: 212.9 ps on commit e1fff04, 117.1 ps on 4ecf250, release 1.1 -444.8 ps | `make synth` |
| Worst setup slack of each unit alone | ≥ 333 ps aim | `cfy_jobq` 462.8 ps and `cfy_regs` 418.9 ps on commit 9451996, the shipped RTL (`make synth-unit`). On commit 613ade9: `cfy_seq` 366.7 ps, `cfy_lpn` 382.5 ps, `cfy_mpu` 352.0 ps, `cfy_mask` 587.3 ps, the others 386.6 ps (`cfy_regs`) to 1,040.2 ps (`cfy_pcms`); below the aim `cfy_node` -202.2 ps (capture width port into the search) and `cfy_path` -113.9 ps (node-end bypass, port to port), 336.1 ps and 835.2 ps in the assembled design | `make synth` (alone column) |
| Routed units, WC and BC, 450 MHz | no negative slack, no DRC | Shipped RTL, every net routed, 0 DRC, recovery, removal and reset-to-data paths included: `cfy_seq` 215.5 and 576.6 ps setup, 15.0 and 15.0 ps hold; `cfy_regs` 168.6 and 550.5 ps setup, 35.8 and 30.8 ps hold; `cfy_pcms` 986.7 and 1,292.0 ps setup, 43.3 and 31.4 ps hold; `cfy_crc` 484.6 and 694.5 ps setup, 28.4 and 29.9 ps hold; reset check of the four 12, 4, 4 and 2 of as many control outputs known. Reduced `cfy_node` -179.5 ps setup at WC on its port paths from `cap_width_log2_i` (336.1 ps in the assembled design), 731.2 ps at BC, 41.1 and 23.4 ps hold | `make pnr`, `make pnr REDUCED=1` |
| Reduced `cfy_lpn` and `cfy_mpu`, after the clock tree and global route | no negative slack | `cfy_lpn` on its second attempt (commit e3f6f72, its shipped RTL) 258.6 ps setup and 37.8 ps hold after the clock tree, 214.9 ps and 39.6 ps after global routing, detailed routing stopped by the memory limit at 9.4 GB with 1,113 violations left; its first attempt 63.3 ps and 14.5 ps. `cfy_mpu` -6.0 ps setup (3 end points) and 20.8 ps hold on its first attempt, 99.1 ps setup and 16.9 ps hold on its second (commit d1c6900), whose detailed routing was stopped by the memory limit at 12.9 GB | `make pnr REDUCED=1` |
| Top-level decode with unit netlists, reduced top, 46 candidates at N ≤ 256, L ≤ 4, M = 1, 2, 4, fast nodes of every kind, two early terminations, and 3 encode jobs | bit-exact | every unit as a netlist of the final RTL, in six builds (commit 9451996 for `cfy_jobq` and `cfy_regs`, 613ade9 for `cfy_seq` and `cfy_llrin`, e3f6f72 for `cfy_node` and a648ed6 for the eight others, whose RTL is unchanged since), seeds 1 to 10 of `gate_top` and `tb_reduced_smoke` pass with results and cycles equal to the RTL run | `make gate-top` |
| Reset from X of the reduced top netlist | every control output known | 11 of 11 known (earlier RTL) | `make gate-reset` |
| Formal proofs | pass | 9 tasks pass: pointer manager by k-induction, job completion and result requests unbounded, pruning network with the fast-node inputs bounded at depth 10, result order and summary at depth 12 (commit 98270af, the shipped RTL) | `make formal` |
| Mutants killed | 30, at most two waived | 56 rows: 53 killed, 1 proved equivalent by a miter (m59), 2 waived by reasoning (m38, m45); m65 to m78 drawn from the lines changed since commit 095166b and committed as drawn, all killed (commit c2b39d8, and the same 56 rows again on commit 98270af) | `make mutants` |
| Line and branch coverage | ≥ 90% | whole suite: 99.5% lines, 98.8% branches, 112 of 112 cover points and 94 of 94 required RTL cover properties (commit 98270af, the shipped RTL) | `make test` then `make coverage-report` |
| CI wall time, all steps | ≤ 30 min aim | 15 min 21 s on commit 98270af (the shipped RTL) without other load on eight cores, every step passing, 106 tests, 56 mutants; 32 min 52 s on commit 6af6777 with gate-level builds and a layout beside it at its start | `.ci/run` |

The parameter sweep with fast nodes decodes every job with every kind off
and then with every kind on. Its first candidates, measured from the later
of the last LLR and the last table read to the result, are summarized by N
in the table below, over the twelve configurations of L and M of each N
(`make accept-sweep-fast`, seed 1, commit 921425c). Every one of the 72
configurations is at least as fast with the kinds on, at seed 1 and at
seed 2.

| N | Candidates | Mean cycles, kinds off | Mean cycles, every kind | Mean budget with fast nodes |
|---|---|---|---|---|
| 32 | 161 | 150.2 | 126.3 | 184.3 |
| 64 | 166 | 238.4 | 173.5 | 228.4 |
| 128 | 165 | 430.9 | 273.3 | 321.6 |
| 256 | 157 | 793.3 | 426.8 | 455.7 |
| 512 | 145 | 1,700.4 | 786.0 | 781.6 |
| 1,024 | 167 | 2,948.3 | 1,186.9 | 1,112.8 |

## Known issues

The full list, with reasons, is in `doc/known_issues.rst`.

- The whole design, assembled from its unit netlists (`make synth`), has
  positive setup slack, 313.7 ps worst on commit 613ade9, before the ring
  index and request hold changes of `cfy_jobq` and `cfy_regs`, which were
  synthesized alone afterwards (462.8 and 418.9 ps). Every unit group
  is at or above the 333 ps aim except `cfy_mpu` (313.7 ps, the look-ahead
  select, after two attempts). BC hold is -2.0 ps on a register to RAM
  macro path before clock tree synthesis. Alone, `cfy_path` (-113.9 ps)
  and `cfy_node` (-202.2 ps) miss on port paths that have 835.2 ps and
  336.1 ps in the design.
- Fast nodes: no configuration of the parameter sweep is slower with
  every kind on, but the capture of a node's messages (3 cycles after its
  last chunk) is in no budget row, so `param_sweep_fast` misses its budget
  in 26 of 72 configurations, by up to 436 cycles, after two attempts.
- At M = 1 the traceback takes more than the 100 cycles of its budget row
  for K above about 400 (139 cycles at K = 512).
- `cfy_seq`, `cfy_regs`, `cfy_pcms` and `cfy_crc` are routed and clean on
  the shipped RTL. The reduced `cfy_node` is routed on the shipped RTL and
  fails setup at WC by 179.5 ps on the port paths that also miss in its
  synthesis alone. The reduced `cfy_lpn` and `cfy_mpu` stopped in detailed routing on both attempts, by
  the memory limit, and stay listed with their figures after global
  routing. `cfy_mask`, `cfy_path`, `cfy_lmem`, `cfy_llrin` and `cfy_jobq`
  were not started, and the detailed routing of the reduced `cfy_enc` was
  stopped.
- Two mutants are waived as equivalent by reasoning only (m38, m45), and
  m59 is proved equivalent by a bounded miter with an induction lemma. No
  mutants were drawn from the lines of the abort status change or of the
  ring index rule and the held descriptor requests.
- `c_token_across_jobs` is reached at the top level only behind a first
  candidate that fails its entry check.
- After a failed combining write-back the buffer is undefined, and a later
  candidate that combines on it gets no error.
