# Colonsay-FEC

Colonsay-FEC is a 5G NR polar codec subsystem in synthesizable SystemVerilog.
Software posts descriptors on request rings in system memory, and the block
fetches them and the channel LLRs over a 128-bit AXI4 master, recovers the
rate-matched codeword, runs a CRC-aided successive-cancellation list decoder,
checks the CRC against programmed RNTIs, and writes the payload and a
completion record back. LLRs may also arrive on a 16-lane AXI4-Stream port.
One clock, targeted at 320 MHz on ASAP7.

```
      AXI4-Lite                                       AXI4-Stream LLRs
          |                                                  |
   +------v------+  jobs  +-----------+  loads   +-----------v-----+
   | registers,  |------->| job rings,|--------->| ingress, rate   |
   | interrupts  |        | write-back|  builds  | recovery        |
   +-------------+        +--^-----+--+---+      +-------+---------+
                     results |     | jobs |              | channel LLRs
                             |  +--v------v--+   +-------v---------+
                             |  | job        |-->| decoder core:   |
                             |  | pipeline   |   | sequencer, f/g  |
                             |  +------------+   | array, sorter,  |
                             |  +------------+   | lazy-copy       |
                             |  | code       |-->| memories        |
                             |  | construct. |   +-------+---------+
                             |  +------------+           | paths
                             |                   +-------v---------+
                             +-------------------| decision: CRC,  |
                                                 | PC, RNTI, pick  |
                                                 +-----------------+
          AXI4 master (DMA): descriptors, LLRs, payloads, records
```

## Features

What this release builds and tests:

- AXI4-Lite register file with decode, blind-search and encode request rings,
  a completion ring with a phase bit, RNTI and tail tables, interrupt
  coalescing by count and timer, error capture and statistics.
- AXI4 DMA master: 128-bit bursts of up to 16 beats that never cross 4 KB,
  16 reads in flight, one ID per client, errors routed to their own job.
- LLR ingress from memory or the stream port, with scaling, 6-bit
  saturation, channel and sub-block deinterleaving, puncture, shortening and
  saturating repetition combining, and the stream tag and framing rules.
- Run-time code construction for downlink (CRC24C, input interleaving,
  N up to 512) and uplink (CRC11, CRC6 with parity-check bits, N up to 1,024).
- CRC-aided list decoder for L = 2, 4 or 8 with lazy path copy through
  per-stage pointers and reference counts, a pruned 2L-to-L sorter, and a
  decision unit that checks CRC, parity checks and RNTIs on every path and
  never returns an unchecked payload.

Not yet built: fast-node leaves, tail mode, blind search, the encoder and
code-block segmentation. Their descriptors complete with the UNSUPPORTED
status. The full list, with missed targets, is the known-issues list in
[doc/verification.rst](doc/verification.rst).

## Measured results

Measured at L = 2 and L = 8 with single-bit leaves, the only leaf type of this
release. Decode cycles do not depend on L, because every step runs on all
paths at once.

| Quantity | DCI (A = 40, E = 432) | UCI (A = 200, E = 1,024) | Target | Measured by |
|---|---|---|---|---|
| Latency, last LLR to completion record | 3,073 cycles | 6,416 cycles | 1,200 / 3,500 | `make test` (`top_latency_dci`, `top_latency_uci`) |
| Decode cycles | 3,002 | 6,279 | | `make test` (`unit_core`) |
| Model fixed point against float CA-SCL at FER 1e-2, L = 8 | 0.02 dB | 0.00 dB | 0.25 dB | `make fer` (model only) |

Both latency targets are missed until fast nodes are built. The model predicts
798 and 1,887 cycles with them (`make budget`).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, file list `rtl/cfec.f`, lint waivers `rtl/cfec.vlt`, table generator `rtl/gen/` |
| `dv/` | testbench, unit benches, NumPy model, tests, mutants, macro simulation models |
| `doc/` | interface specification, design, design review, verification plan and known issues, model |
| `formal/` | proofs |
| `syn/` | timing constraints and layout settings |
| `sw/` | C register header `cfec_regs.h` |
| `tools/` | everything that names the tools, see [tools/README.rst](tools/README.rst) |

## Building and testing

The test command is `make lint model test elab mutants`, which `.ci/run`
calls after installing the Python packages of `dv/model/requirements.txt`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default and the decoder-only build |
| `make model` | pytest of the model, with the py3gpp cross-checks |
| `make test` | unit benches and top-level tests of `dv/tests/tests.txt` in the simulator |
| `make elab` | synthesis lint of both builds: no latch, loop, undriven or multiply driven net |
| `make mutants` | the 30 one-line faults of `dv/mutants/mutants.tsv` against their tests |
| `make formal` | proofs of `formal/` (outside CI) |
| `make budget`, `make fer`, `make tailsearch` | the model's figures (outside CI) |

py3gpp has no list decoder, no puncturing or shortening and no channel
interleaver, so the model's own code stands alone there. Its floating-point
CA-SCL decoder is the reference for frame-error figures.
