# Colonsay-FEC

Colonsay-FEC is a 5G NR polar codec subsystem in synthesizable SystemVerilog.
Software posts descriptors on request rings in system memory, and the block
fetches them and the channel LLRs over a 128-bit AXI4 master, recovers the
rate-matched codeword, runs a CRC-aided fast-node list decoder with L = 8,
checks the CRC against programmed RNTIs, and writes the payload and a
completion record back. Blind-search descriptors try up to 64 DCI candidates
each, and encode descriptors produce rate-matched codewords. LLRs may also
arrive on a 16-lane AXI4-Stream port. One clock, targeted at 320 MHz on
ASAP7.

This is release 1.1. The ID register reads 0xCFEC0101 (major 1, minor 1).
Release 1.1 adds bit-flip retries of decode jobs to release 1.0.

```
      AXI4-Lite                                       AXI4-Stream LLRs
          |                                                  |
   +------v------+  jobs  +-----------+  loads   +-----------v-----+
   | registers,  |------->| job rings |--------->| ingress, rate   |
   | interrupts, |        | (decode,  |  builds  | recovery, code- |
   | tail table  |        | blind,    +---+      | block split     |
   +-------------+        | encode),  |   |      +-------+---------+
                          | write-back|   |              | channel LLRs
                          +--^--+--^--+   |      +-------v---------+
                     results |  |  |  +---v---+  | decoder core:   |
                             |  |  |  | code  |->| sequencer, f/g  |
                             |  |  |  | const.|  | array, metric,  |
                             |  |  |  +---^---+  | sorter, tail,   |
                             |  |  |      |      | lazy-copy mems  |
                             |  |  |  +---+---+  +-------+---------+
                             |  |  +--|encoder|          | paths
                             |  +---->|       |  +-------v---------+
                             |        +-------+  | decision: CRC,  |
                             +-------------------|                 |
                                                 | PC, RNTI, pick  |
                                                 +-----------------+
          AXI4 master (DMA): descriptors, LLRs, tables, payloads, records
```

## Features

- AXI4-Lite register file with decode, blind-search and encode request rings,
  a completion ring with a phase bit, RNTI and tail tables, interrupt
  coalescing by count and timer, error capture and statistics.
- AXI4 DMA master: 128-bit bursts of up to 16 beats that never cross 4 KB,
  16 reads in flight, one ID per client, a 256-beat LLR read buffer in SRAM
  macros, errors routed to their own job.
- LLR ingress from memory or the stream port, with scaling, 6-bit
  saturation, channel and sub-block deinterleaving, puncture, shortening,
  saturating repetition combining, uplink code-block segmentation, and the
  stream tag and framing rules.
- Run-time code construction for downlink (CRC24C, input interleaving,
  N up to 512) and uplink (CRC11, CRC6 with parity-check bits, N up to 1,024),
  shared by the decoder and the encoder.
- CRC-aided fast-node list decoder at L = 8 (2 and 4 for bring-up) with
  Rate-0, Rate-1, repetition and SPC leaves of up to 64 bits, lazy path copy
  through per-stage pointers and reference counts, a pruned 2L-to-L sorter,
  and tail mode (parameter `TAIL`) with a per-code table of T, up to eight S
  indices and a fork cap for the S leaves, and one-cycle tail leaves.
- Decision unit that checks CRC, parity checks and RNTIs on every path,
  selects the best passing path and never returns an unchecked payload.
- Bit-flip retries of decode jobs: up to 8 retries a code block after a
  failed decision (RETRIES in the descriptor), each with shifted pruning at
  one step of a flip list of 8 steps built in the first attempt, through the
  unchanged sorter. A retry stops the next block within 64 cycles and
  restarts it afterwards, completions stay in ring order, and the record
  reports the attempt that passed.
- Blind DCI search: up to 64 candidates per descriptor, one result entry each.
- Encoder (parameter `ENCODER`) with CRC attach and RNTI scrambling, input
  interleaving, PC bits, polar transform, sub-block interleaving, bit
  selection, channel interleaving and segmentation.

The two shipped builds are the default build and the decoder-only build
(`ENCODER` = 0).

## Known issues

The known-issues list of the verification notes
([doc/verification.rst](doc/verification.rst), "Known issues") gives each
item with its reason and best figure. In short:

- Encoder throughput: one encode job at a time, 117 cycles for the DCI and
  150 for the UCI code at the top, against 13.5 and 32 cycles of transform.
- Segmented jobs: the second code block is decoded even when the first has
  failed, which costs one block's decode cycles.
- Whole-top synthesis margin: every build meets 3,125 ps in `make synth`,
  the decoder-only build by 57.8 ps (sorter into the flip list), and a small
  change elsewhere in the design moves these figures by 100 ps and more.
- Retries raise the UCI false-alarm rate tenfold at RETRIES = 8 (model), and
  the DCI count at RETRIES = 8 is above the rate predicted from its paths.
- Early termination of blind candidates is specified and modelled but not
  built in the RTL. Its search (`make etsearch`) finds next to no saving
  within the 0.1 dB bound at FER 1e-2, so every code keeps it off.
- PBCH soft combining across bursts is specified and modelled
  (`make fer-pbch`) but not built in the RTL.
- Later features not built: a second decode pipeline and a run-time list
  size of 16.
- Independent check of puncturing, shortening, channel interleaving and PC
  bits: partly open, sionna has no PC bits and no segmentation.
- Margin of the tail entries: DL 60/864 loses 0.098 dB on one seed in the
  model, against the 0.1 dB limit.
- CI: the latest runs took 86 to 98 minutes of CPU time against a target
  of 120 (44 minutes of wall time on 2 cores), on a machine that ran the
  ring proof in half the time of the release 1.0 runs, which took 117 to 140
  minutes. The ring proof takes 292 to 719 s of its 900 s time-out.
- Checks left out or limited: KLayout DRC of the GDS, the scope of the ring
  and memory ownership proofs, fork caps of 2 and 3 at the top level, the
  tail entry of block 0 in segmented jobs, encoder output against py3gpp at
  the top level, descriptor reads in flight at a ring clear, the point at
  which a job takes LLR_SCALE, and the limits of the cover points.

## Measured results

At L = 8 with tail mode off, unless stated.

| Quantity | DCI (A = 40, E = 432) | UCI (A = 200, E = 1,024) | Target | Measured by |
|---|---|---|---|---|
| Latency, last LLR to completion record, idle decoder | 543 cycles | 1,392 cycles | 1,200 / 3,500 | `make test` (`top_latency_dci`, `top_latency_uci`) |
| Latency of a job queued behind another | 948 cycles | 2,437 cycles | | `make test` (`top_latency_queued_dci`, `top_latency_queued_uci`) |
| Decode cycles | 445 | 1,170 | | `make test` (`top_latency_dci`, `top_latency_uci`) |
| Model fixed point against float CA-SCL at FER 1e-2 | 0.02 dB | 0.00 dB | 0.25 dB | `make fer` (model only) |
| RTL frame-error gap to float CA-SCL at FER 1e-2 | 0.02 dB | 0.00 dB | 0.25 dB | `make fer-rtl` (outside CI) |
| RTL frame-error loss of tail mode at FER 1e-2, configured entries | 0.06 dB | 0.06 dB | 0.1 dB | `make fer-rtl` (outside CI) |
| Tail-mode saving, mean over the configured code set | 13.5% (RTL and model) | | 10% | `make test` (`top_tail_saving`), `make budget` |
| Blind search, cycles per DCI candidate | 452 (445 decode) | | | `make test` (`top_blind_throughput`) |
| Latency of a job failing all 8 retries, last LLR to record | 4,627 cycles | 11,770 cycles | 6,160 / 14,860 | `make test` (`top_retry_latency_dci`, `top_retry_latency_uci`) |
| Extra latency of the job queued behind it | 4,104 cycles | 10,408 cycles | 5,080 / 11,560 | `make test` (`top_retry_latency_dci`, `top_retry_latency_uci`) |
| Decode cycles of a DCI retry (first attempt 445) | 448 | | 3 above the first attempt | `make test` (`unit_core_retry_l8`) |
| RTL frames with RETRIES = 8 equal to the model (status, payload, ATTEMPT, CYCLES, counters) | 32,000 of 32,000 (4 points, tail off and on) | 32,000 of 32,000 (4 points, tail off and on) | every frame | `make fer-rtl` (outside CI) |
| FER 1e-2 gain of RETRIES = 8 over RETRIES = 0, model fixed point | 0.10 dB | 0.03 dB | | `make fer` (model only) |
| False alarms on noise-only input, RETRIES 0 and 8, model | 0 and 8e-5 (8 RNTIs, 100,000 frames) | 3.9e-3 and 3.4e-2 (CRC11, 30,000 frames) | | `make fer` (model only) |
| Whole top at 3,125 ps, ASAP7 slow corner, default / decoder-only / no tail mode | 708,900 cells, +148.2 ps / 620,047 cells, +57.8 ps / 676,107 cells, +163.5 ps | | no negative slack | `make synth` |
| Top-level tests on the synthesized netlist of the default build (708,900 cells) | 14 of 14 runs pass, the 13 runs named after a regular test cycle for cycle with the RTL | | a top-level test passes | `make gls` (outside CI) |
| Control outputs known after a reset from unknown state, RTL and netlist | 14 of 14 | | all 14 | `make test` (`top_reset_from_x`), `make gls` (`gls_top_reset_from_x`) |
| Layout of the whole top at 3,125 ps, default / decoder-only / no tail mode, WC and BC | setup +487.3 / +620.6 / +648.6 ps (WC) and +844.7 / +930.4 / +980.6 ps (BC), hold +68.4 / +87.1 / +85.4 ps (WC) and +26.3 / +8.8 / +11.2 ps (BC), reset timed at both corners with no exception, final clock 3,125 ps, 0 router DRC violations, every net with wires, 0 wiring faults (opens); default 560 x 560 um at 46% | | no negative slack at either corner, no DRC violation, no open | `make pnr` (outside CI) |
| Netlists of `make synth` proved equal to the RTL | the whole top in all three builds (6,246 points each, 159 to 331 s, up to 13.3 GB), and 18 units of the default build alone, each from a synthesis run of its own | | | `make eqcheck`, `make eqcheck-units` (outside CI) |
| Whole-top netlist with its units kept, default build of release 1.0, proved against the RTL in pieces | the glue of `cfec_top` and `cfec_dec_core` and 16 of 17 units pass; `cfec_metric` had 486 points open after 30 minutes | | | `make eqcheck-top` (outside CI) |
| Routed netlists against the netlists their layouts started from, which are those of `make synth` | equal in all three builds, 191,392 to 215,690 points in 13 to 14 s | | | `make eqcheck` (outside CI) |
| Line and branch coverage of `rtl/`, all builds, with retries | 99.4% lines (5,074 of 5,106), 98.5% branches (1,757 of 1,784) | | 90% each | `make coverage` |
| Mutants | 73 rows on the RTL with retries: 62 killed, 9 proved equivalent, 2 waived (the 55 rows of release 1.0 as before: 46, 7 and 2) | | every row killed or proved, at most 2 waived | `make mutants` |
| Proofs | sorter selection (L = 4), memory ownership (L = 4) and job rings (default build, four entries a ring) unbounded | | | `make formal` |

## Repository layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, file list `rtl/cfec.f`, lint waivers `rtl/cfec.vlt`, table generator `rtl/gen/` |
| `dv/` | testbench, unit benches, NumPy model, tests, mutants, macro simulation models |
| `doc/` | interface specification, design, design review, verification plan and known issues, model |
| `formal/` | proofs |
| `syn/` | timing constraints, layout settings and hooks, layout report script |
| `sw/` | C register header `cfec_regs.h` |
| `tools/` | everything that names the tools, see [tools/README.rst](tools/README.rst) |

## Building and testing

The test command is `make -j$(nproc) lint model test elab mutants formal
coverage`. `.ci/run` installs the Python packages of
`dv/model/requirements.txt` and runs `make cases` and these targets as
sub-makes of one make graph, so that they share one jobserver and together
never run more jobs than there are cores. Every test, mutant row, proof task,
case generator call and coverage build or run is one job. It ends with the
count of passed and failed checks. Its wall and CPU time are given in
[doc/verification.rst](doc/verification.rst) under "CI run".

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default, decoder-only and no-tail builds |
| `make model` | pytest of the model, with the py3gpp cross-checks |
| `make cases` | the model's case files, made once and kept until a generator changes |
| `make test` | unit benches and top-level tests of `dv/tests/tests.txt` in the simulator |
| `make elab` | synthesis lint of the three builds: no latch, loop, undriven or multiply driven net |
| `make mutants` | the one-line faults of `dv/mutants/mutants.tsv` against their tests |
| `make formal` | proofs of `formal/`: sorter selection at L = 4, job rings, LLR and decision memory pointers |
| `make coverage` | line, branch and cover-point coverage of `rtl/` in Verilator, each bench and parameter set built once |
| `make synth`, `make synth-units` | whole-top and unit synthesis at 3,125 ps (outside CI) |
| `make pnr` | layout of the synthesized whole top of each build under OpenROAD-flow-scripts, one PASS or FAIL line per check (outside CI, 7.5 to 8.4 minutes a build on 8 threads, up to 10.5 GB) |
| `make eqcheck`, `make eqcheck-units` | equivalence with the RTL of the synthesized and routed netlists of the three builds, and of the default build's units alone (outside CI) |
| `make synth-hierarchical`, `make eqcheck-top` | the whole top of the default build synthesized with its units kept, and that netlist proved against the RTL unit by unit and between the units, with the units as black boxes (outside CI) |
| `make eqcheck-top-routed` | the routed netlist of a layout of that netlist (`make pnr PNR_BUILDS=default_L8_hierarchical`) against the netlist it started from (outside CI, not yet run) |
| `make fer-rtl` | frame-error rate of the RTL in Verilator (outside CI) |
| `make gls` | top-level tests on the synthesized netlist (or `GLS_NETLIST`), compared with their RTL runs (outside CI) |
| `make budget`, `make fer`, `make tailsearch`, `make etsearch` | the model's figures (outside CI) |
| `make crosscheck` | the model's encoder and rate recovery against sionna, and both frame-error rates, in a virtual environment of its own (outside CI) |

py3gpp cross-checks the model's CRC attach, input interleaving, polar
transform and frozen set where its construction applies, sub-block
interleaving and repetition (`make model`, `unit_encoder`). sionna 2.2.0
covers the rest of the unsegmented encoder outside CI (`make crosscheck`).
On 3,536 codes it matches the model's codewords and rate recovery bit for
bit, puncturing, shortening and the channel interleaver included, and its
CA-SCL decoder reaches FER 1e-2 within 0.02 dB of the model's floating-point
CA-SCL on both target codes. sionna has no PC bits, so the cross-check
script compares them with its own reading of TS 38.212, and segmentation has
no independent check (known-issues list). The model's floating-point CA-SCL
decoder stays the reference for frame-error figures.
