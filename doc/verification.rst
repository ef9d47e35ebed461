Verification
============

The block is verified against one bit-accurate NumPy model, written from
``doc/interface.rst`` by engineers who did not read the RTL. The model writes
a case file per test (registers, descriptors, LLRs, faults and the expected
completion and payload), and the SystemVerilog testbench runs the case
through ``cfec_top`` and compares. py3gpp checks the model's CRC, encoder and
rate matching where py3gpp implements them, and the model's floating-point
CA-SCL decoder is the reference for frame-error figures. The hardest units
have benches of their own.

Every check runs in CI through ``.ci/run``, which calls ``make lint``,
``make model``, ``make test``, ``make elab``, ``make mutants`` and
``make formal`` and ends with the count of passed and failed checks. Tests
listed in ``dv/tests/known_failures.txt`` still run and are reported as known
issues.

Testbench
---------

The testbench is module-based SystemVerilog with tasks (``dv/tb``):

* ``cfec_tb_axil_master``: AXI4-Lite master with random gaps;
* ``cfec_tb_axi_memory``: AXI4 memory slave with random latency per
  transaction (or a fixed nominal latency for measurements), SLVERR and
  DECERR injection by address range and by one-shot trigger, responses out of
  order across IDs, and protocol assertions on the master;
* ``cfec_tb_stream_source``: AXI4-Stream LLR source with random valid gaps,
  TID tags and framing faults;
* ``cfec_tb_harness``: reads a case file, builds the rings, drives the
  registers, doorbells and stream, collects completion records and compares
  them and the payloads in memory with the model's expectations. A cycle
  watchdog fails a test that stops making progress.

Every bench ends with a ``TEST PASSED`` line, or with ``TEST FAILED`` and a
non-zero exit.

Test plan
---------

Unit benches
~~~~~~~~~~~~

============== ==============================================================
Bench          What it checks
============== ==============================================================
``regs``       reset values, RW, RO and RW1C fields, SLVERR on every unmapped
               offset, the rules of "Where requests meet", ready and valid low
               in reset and in the first cycle after it, interrupt coalescing
               against a cycle-exact model
``dma``        burst splitting at 16 beats and 4 KB, 16 reads in flight,
               per-client buffer room, errors routed to their own client,
               write strobes, done after the last B, reset in mid-traffic
``jobq``       ring order per ring, PHASE over many laps, a full completion
               ring, descriptor, payload and record write errors with retry,
               every PARAM_ERR rule, load errors, the two code blocks of a
               segmented job, the encode path, the tail entry copied at fetch
               with rewrites around the fetch edge, builds without the
               encoder and without tail mode
``blind``      the table reader and result entries: entry addresses and
               count, TABLE_ERR fill, the record after every entry's B
               response, CAND_PASS and CAND_ERR, turn-taking with the decode
               ring, no idle decoder cycle between candidates, reset in
               mid-search
``ingress``    channel buffer contents against a position model for both
               target codes, puncture, shorten, the boundary, repetition, all
               saturated LLRs, scaling, each stream fault, read errors, the
               block split of segmented jobs inside a beat
``codecon``    information and PC maps, the interleaver and every leaf read
               against the model's fast-leaf schedule for random codes of
               every N, mode and link, tail marks, the encoder's context port
``array``      f/g and lazy copy against an eager-copy model with random
               forks and kills
``metric``     every leaf kind and size from 1 to 64 at L = 2, 4 and 8
               against the model's own leaf code: survivor parents, codeword
               bits, live flags and metrics; the least-reliable search alone;
               repetition ties, SPC parity flips and saturated Rate-0 leaves
``decmem``     the polar transform of multi-bit leaves into u rows, the PC
               register over whole leaves, and the G operand of the partial
               sums, against the model's functions
``core``       decided bits, metrics and live flags of every path at decode
               end against the model's fast-node decoder at L = 2, 4 and 8,
               in list and tail mode with random tail entries
``encoder``    every output bit against the model for random K, E, links and
               segmentation, CRC, interleaving, transform, sub-block
               interleaving and repetition against py3gpp, read and write
               errors, reset in mid-encode
``sorter``     selection against a plain sort, exhaustive at L = 2 and 4,
               random at L = 8
``decision``   CRC, RNTI, PC checks and selection: ties, all fail,
               unprogrammed and masked RNTIs, PC violation, empty jobs,
               two-block decisions with the filler removed
``dma``        (also) 16 LLR bursts in flight and one beat per cycle at 150
               cycles of memory latency
============== ==============================================================

Top-level cases
~~~~~~~~~~~~~~~

Each case is generated by ``dv/model/gen_cases.py`` for L = 8, and a few
also for L = 2 and 4. The suite runs them with random memory latency and
stream backpressure unless a test says otherwise:

===================== =======================================================
Case                  Content
===================== =======================================================
dci_noiseless         DCI jobs (A = 40, E = 432 and others) without noise
dci_noisy             DCI jobs on AWGN
uci_noiseless         UCI jobs (A = 200, E = 1,024 and others) without noise
uci_noisy             UCI jobs on AWGN
puncture, shorten     each rate-matching mode
boundary              E at the puncture and shortening boundary
repetition_n_plus_1   E = N + 1
all_fail              no path passes
equal_metric_tie      two paths pass with equal metrics on two RNTIs
unprogrammed_rnti     a CRC that matches an RNTI not programmed
saturated_llrs        every channel LLR saturated
back_to_back          jobs that switch N
random                mixed downlink and uplink codes
stream_basic          stream jobs
stream_faults         descriptor read error on a stream job, a frame without
                      TLAST, a wrong tag, short and long frames, a lost frame,
                      a missing frame ended by the timeout
bus_errors            errors on a descriptor fetch, an LLR read, a payload
                      write and a completion-record write
param_error           out-of-range fields on memory and stream jobs
unsupported           encode and tail-mode descriptors, run in the
                      decoder-only build without tail mode and in the full
                      build
fast_*                directed fast-leaf conditions (``doc/model.rst``)
blind_mixed_codes     candidates of different A, E and N back to back, with
                      two paths of one candidate passing on different RNTIs
blind_llr_error       the LLR read of candidate 10 of 64 fails
blind_table_error     the table read fails in mid-table, on entry 0 and on
                      the first entry of the second burst
blind_rnti            candidates on unprogrammed, disabled and masked RNTIs
blind_two_pass        two candidates pass
blind_param           descriptor and entry range errors, SCALE_OVR, TAIL_EN,
                      descriptor read and result write errors
blind_interleaved     blind and decode descriptors between stream jobs
blind_random          random blind descriptors with table and LLR errors
seg_sizes             odd and even A, odd E, both thresholds, A = 1,706
seg_noisy             segmented jobs on AWGN
seg_block_fail        one block failing, and the trailing odd LLR
seg_mixed             segmented jobs between unsegmented, stream and blind
seg_back_to_back      segmented jobs only
enc_codewords         encode jobs of both links, segmented and of largest size
enc_loop              every codeword decoded again, from memory and stream
enc_errors            encode range, address, read and write errors
enc_mixed             encode, decode and blind completions interleaved
tail_random           random codes on both links with random tail entries (T
                      up to 2,047, S in and around the tail, unused S slots)
                      and AWGN, jobs with and without TAIL_EN interleaved
tail_pc_uplink        UCI A = 16, E = 216 with its PC bits in the tail, a PC
                      leaf held in list mode by S, and noise-only frames whose
                      wrong payload passes CRC6
tail_code_set         every code of the configured code set without and then
                      with its tail entry, back to back
tail_blind            blind descriptors with TAIL_EN and the same candidates
                      without it, between decode jobs
tail_reset            tail-mode jobs only, for the reset test
tail_rewrite          two files with the same jobs whose tail entry 5 differs
                      in T
===================== =======================================================

The tail cases run in the default build and in the build with ``TAIL`` = 0,
where every TAIL_EN descriptor must complete with UNSUPPORTED.

The directed top-level tests reuse these cases:

============================= ==================================================
Test                          Check
============================= ==================================================
``top_blind_throughput``      44 DCI candidates at nominal latency: CYCLES is
                              44 times one candidate's, and the result entries
                              are spaced no wider than back-to-back decode jobs
                              of the same code (no idle cycle)
``top_blind_reset``           reset with result entries of a blind descriptor
                              written and two or more still to come, and an
                              access in the first cycle after it
``top_blind_completion_full`` a blind record held behind a full completion ring
``top_seg_completion_pause``  write-back held for 30,000 cycles with three
                              segmented jobs loaded behind it
``top_seg_load_overlap``      the job behind a segmented job is loaded before
                              the segmented job's record
``top_enc_reset``             reset while an encode job is between its payload
                              read and the end of its codeword
``top_enc_throughput``        cycles per encode job of the two target codes,
                              printed against 32 bits per cycle
``top_enc_decoder_only``      encode descriptors in the decoder-only build
``top_tail_rewrite``          TAIL_T rewritten while jobs that use the entry
                              are queued: a queued job may show either entry,
                              and a job posted after the rewrite the new one
``top_tail_saving``           CYCLES of every code of the configured code set
                              with tail mode off and on, failing below a 10%
                              average saving
``top_latency_dci``,          latency of an idle-decoder job against 1,200 and
``top_latency_uci``           3,500 cycles, and its CYCLES
============================= ==================================================

Planned cases
~~~~~~~~~~~~~

* encoder output against py3gpp at the top level (the model's encoder is
  checked against py3gpp in ``make model`` and ``unit_encoder``).

Cover points
~~~~~~~~~~~~

The cases above are built to reach these points, and the generator refuses
to write a case that misses its purpose (for example a noiseless job that
fails, or a tie case without two passing paths of equal metric):

* every rate-matching mode on both links, N from 32 to 1,024, through the
  decoder and the encoder;
* every status code, TABLE_ERR and CAND_ERR included;
* a completion ring that is full and one that wraps, with blind, encode and
  segmented records;
* a stale stream frame, a lost frame and a frame ahead of the waiting job;
* two passing paths of equal metric, and a path that passes on an RNTI that
  is not the transmitted one;
* a blind descriptor of 64 candidates, of one candidate, and one whose table
  read fails on its first entry;
* segmented jobs at both thresholds, with odd A and odd E, and with either
  block failing.

Invariants
~~~~~~~~~~

The four invariants of the decoder are checked by assertions in every test
that runs the decoder:

* survivors are exactly the L smallest candidates under the tie-break
  (``cfec_sorter`` assertions, its proof at L = 4, and the model's own check);
* no metric wraps or goes negative (``cfec_metric``);
* no pointer names a row that another live path is about to overwrite
  (``cfec_llr_mem``, against the reference counts on every write, and its
  proof at L = 4);
* re-encoding a path's decisions reproduces its partial sums
  (``cfec_psum``, every live path at decode end, with multi-bit leaves
  transformed as the decision memory does).

Proofs
------

``make formal`` runs SymbiYosys on every ``formal/*/*.sby``, ``FORMAL_JOBS``
files at a time (every core by default). Each file bounds its tasks with a
time-out, and a time-out or an undecided proof fails. The harnesses read the
RTL with ``-DSYNTHESIS``, so each property is written as a clocked assertion
of one expression for the prover and again as concurrent SVA for the
simulator (``unit_sorter``, ``unit_rings_sva`` and ``unit_ownership_sva``).
The induction invariants of the ring proof run in ``unit_rings_sva`` too.

=================== ============================ ================ ==========
Proof               Engine                       Result           Wall time
=================== ============================ ================ ==========
``sorter``          SMT k-induction (Bitwuzla)   depth 6          7 s
``rings`` prove     SMT k-induction (Bitwuzla)   depth 3          4 min 26 s
``rings`` cover     SMT BMC (Bitwuzla)           7 covers by 22   36 s
``llr_mem`` prove   SMT k-induction (Yices)      depth 2          38 s
``llr_mem`` cover   SMT BMC (Yices)              2 covers by 3    13 s
``decmem`` prove    PDR (ABC)                    unbounded        9 s
``decmem`` cover    SMT BMC (Yices)              1 cover at 7     1 s
=================== ============================ ================ ==========

Every proof in the table is unbounded, and the cover tasks show that the
harness reaches the cases the properties speak about. The times are from one
run of ``make formal FORMAL_JOBS=1`` on a shared machine, which took 5 min
21 s with the files one after another and the tasks of a file side by side.
With the files side by side the ring proof sets the time.

Sorter
~~~~~~

``formal/sorter`` proves the sorter's selection at L = 4: sorted survivors,
exactly min(L, valid) of them, each a valid input and nothing smaller left
out.

Job rings
~~~~~~~~~

``formal/rings`` proves ``cfec_jobq`` in the default build, with the encoder
and tail mode, at four entries on every ring. Encode descriptors go to the
encoder and TAIL_EN descriptors carry their copied tail entry, as in the
product. The harness is the environment:

* software posts to all three request rings into the slots it sees free
  through CONS, consumes completions, clears and sets the ring enables and
  acknowledges a halted completion ring, and the unit is reset in
  mid-traffic;
* the descriptor memory answers each read with one of four descriptor kinds
  (downlink or one candidate, uplink or two candidates, a parameter error,
  TAIL_EN set) or with a read error, and the tail table holds a different
  entry in each slot;
* the table memory serves good, out-of-range and failed candidate entries;
* the decoder returns the jobs in dispatch order with a status of its own
  choosing, and the encoder holds one job and returns it with OK,
  LLR_READ_ERR or WRITE_ERR;
* the write memory fails payload and record writes;
* every channel may hold off its answer for any number of cycles.

The 23 properties:

* each descriptor is fetched once, in ring order and never beyond PROD, and
  CONS follows the fetch;
* each decode job and blind candidate reaches the decoder once, in ring and
  table order, with its own tag, addresses, A, status and tail entry, and
  each checked encode descriptor reaches the encoder once, in ring order;
* each write goes to a payload buffer, a result entry or the completion
  ring, and payloads and entries are written only for jobs that owe them, in
  table order and with their sizes;
* each completion is the next finished descriptor of its ring, written once
  into a free slot with the right index, tag, status, pass count and PHASE,
  and only after the write responses of its payload or entries;
* a failed record write halts the ring and is written again, unchanged,
  into the same slot.

k-induction closes at depth 3 with 20 invariants. They tie the unit's
queues, pipeline registers and record state to the harness's counters, and a
checker bound into each of the 13 queues (``cfec_fifo``) keeps its pointers
and count in agreement. The invariants read internal signals of
``cfec_jobq_fetch``, ``cfec_jobq_table``, ``cfec_jobq`` and
``cfec_jobq_cpl``. Their names appear once, in the harness's probe assigns,
and must follow changes inside those units.

The cover task, run without resets and enable changes, reaches a second
blind candidate at the decoder (cycle 13), an encode completion (14), a
TAIL_EN completion (16), a record write that fails and is written again (17),
a stall on every channel (20), a blind completion (20) and a full lap of the
completion ring (22).

The proof leaves out ring clears, changes of ring size and base while a ring
runs, stream jobs, segmented jobs, descriptors of more than two candidates,
payload contents and LLR_SCALE. The decoder, the encoder and the DMA are
modelled by the harness. The bounded wait of a tracked descriptor under a
fair environment (``progress_a``) is checked in ``unit_rings_sva`` only.

Path memories
~~~~~~~~~~~~~

``formal/llr_mem`` proves the lazy copy of ``cfec_llr_mem`` at L = 4 for all
ten stages:

* the reference count of every stage and bank equals the number of live
  paths that name the bank;
* a write never lands on a bank that a live path outside the write names at
  that stage;
* every live path reads back, at a stage held for the whole run, the LLRs
  its own line of paths wrote there, checked on the first and last lane of
  each half.

The inputs are free within the unit's contract, each item an assumption:
stage 0 is never written and the macros hold stages 7 to 9, every live path
writes in the same step, a survivor update meets no macro access, the macro
port does one thing at a time, and every new live path descends from a live
path. The second property follows almost directly from the write-mask
item, and the read-back is the stronger check. It is proved for stages 1 to
5, whose vectors fit one row, so the data of codes up to N = 64 is covered.
The SRAM macros of stages 7 to 9 are black boxes, which leaves their data
out, and stage 6 is written in two rows and not read back.

``formal/decmem`` proves the row pointer copy of ``cfec_decmem`` at L = 4
and N = 256, four rows of 64 u bits. A token stands for the data of each row
write, and the harness keeps the tokens of every path's line:

* a row write lands in the decode's slot on the bank of a live path, and
  every path names its own bank for that row;
* every live path's completed rows still hold its own line's tokens;
* a captured row reads back, through the decision read port, from the bank
  that holds its path's token.

The contract: aligned leaves of up to 64 bits inside the code, survivors of
live paths, the capture after the last row write, the decode slot held from
one init to the next, no update between the capture and the next init, a
read path below L, and no init while a row write is pending. The RTL
assertion ``init_after_write_a`` checks the last item in simulation, because
a row write takes ``i_dm_slot`` of its own cycle and would otherwise land in
the next decode's slot. The row memories are black boxes, so the u bits
themselves, the polar transform and the PC registers are left to
``unit_decmem``.

Copying the parent's pointer without the write of the same cycle in
``cfec_llr_mem``, or leaving a completed row's pointer at the parent's bank
in ``cfec_decmem``, makes both proofs and ``unit_ownership_sva`` fail.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults on lines drawn with
``shuf`` across the units by ``dv/mutants/draw_mutants.py``, which takes each
line's fault from a fixed operator list. These are deliberate test bugs. The
first draw gave 30 rows, and later draws added rows for the metric unit, the
partial sums and decision memory, the encoder, the blind-search table reader
and the tail unit. Rows leave the table only when their line is gone, and
six have (M11, M18, M28, M29, M41 and M42). Each mutant is
applied to a copy of ``rtl/`` and run against the test named in its row, and
it counts as killed only when a check fails (a test check, an assertion or
the cycle watchdog). Two rows are waived in ``dv/mutants/waivers.txt`` with
their reasons. Two more survive because they only add a loop turn that
writes past the end of an array, and ``dv/mutants/equivalent.txt`` lists
them: ``dv/mutants/prove_equivalent.sh`` proves each mutated module equal to
the original with a sequential equivalence check, at L = 2, every time the
mutants run.

Coverage
--------

``make coverage`` runs the unit benches and the top-level cases in Verilator
with line and user coverage, merges the data of the passing runs with
``verilator_coverage`` and prints a PASS or FAIL line for lines, branches and
cover points. The target is 90% of the lines and 90% of the branches of
``rtl/``, and every cover point of the test plan. The runs are listed in
``dv/coverage/runs.txt`` and take their arguments from ``dv/tests/tests.txt``.
They are the tests at L = 8 and the benches without a size, plus one top-level
run without tail mode. The top level is built with the default parameters,
with ``ENCODER`` = 0 and with ``TAIL`` = 0, so the branches of the other build
values are measured rather than excluded. Random-state tests are left out
because Verilator cannot start one module alone from random values, and the
array bench is left out because it runs at L = 4.

Branches are the if and else arms, the arms of ``?:`` and the case items,
merged over instances and builds. Only code that cannot run in a shipped
build is excluded, each exclusion with its reason in
``dv/coverage/exclusions.txt``. These are the functions that build constant
tables at elaboration. The cover points are cover properties bound into
``cfec_jobq_cpl``, ``cfec_codecon``, ``cfec_ingress_stream`` and
``cfec_decision_select`` in the top-level builds.

The one measurement so far ran on the tree before the top-level tests of
blind search, segmentation, the encoder and tail mode were added, and before
the last RTL timing changes. It has not been repeated on the current tree.

=========================== ============== ======
Figure (``make coverage``)  Measured       Target
=========================== ============== ======
Lines of ``rtl/``           98.0%          90%
Branches of ``rtl/``        96.1%          90%
Test-plan cover points      7 of 8 items   all
=========================== ============== ======

Frame-error rate of the RTL
---------------------------

``make fer-rtl`` measures the frame-error rate of ``cfec_top`` itself at
L = 8, outside CI. Verilator builds the top with the behavioural macro
models, and a C++ testbench in ``dv/fer`` plays the software and a memory of
fixed latency. Every frame is posted as a decode descriptor with its LLRs in
memory and tail mode off, and its completion record and payload are read
back through the rings. The frames are those of ``make fer`` (same channel,
quantization, seeds and chunks), so the floating-point CA-SCL, the model's
fixed point and the RTL decode the same noise. A frame is correct only when
its record holds OK and the written payload equals the transmitted one. The
points run from one clearly above FER 1e-2 to the first point where all three
curves are below it.

Es/N0 at FER 1e-2, 4,000 frames per point, seed 1:

====== ========= ========= ========= ======= ======
Code   Float     Fixed     RTL       Gap     Result
====== ========= ========= ========= ======= ======
DCI    -7.29 dB  -7.26 dB  -7.26 dB  0.02 dB PASS
UCI    -6.05 dB  -6.05 dB  -6.05 dB  0.00 dB PASS
====== ========= ========= ========= ======= ======

The gap is taken between the RTL and the floating-point CA-SCL, and its limit
is 0.25 dB. The RTL decided every one of the 24,000 frames exactly as the
fixed-point model did. Stream input, blind search, encoding, tail mode, bus
backpressure and error paths are not part of this measurement and are
covered by ``make test``. The run takes about 42 minutes on three processes
after a build of about 14 minutes.

Known issues
------------

This is the one list of failing tests, missed targets and features not yet
built.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Tail-mode saving of 10% (``top_tail_saving``)
     - Missed. The RTL saves 6.9% on average over the configured code set
       at L = 8 (``make test``, ``top_tail_saving``, listed in
       ``dv/tests/known_failures.txt``). The model's budget predicts 7.2%
       (``make budget``). The whole-leaf rule saves more than splitting fast
       nodes (7.4% against 6.7% in the model search, ``make tailsearch``), and
       neither reaches 10% on this code set.
   * - Tail-mode frame-error loss of 0.1 dB
     - Missed in the model: with the table that the search found on 16,000
       frames, the loss at FER 1e-2 reaches 0.14 dB (DL A = 40, E = 216) and
       exceeds 0.1 dB on four codes of the set (``make fer``). The RTL's own
       loss in tail mode is not measured, because ``make fer-rtl`` runs with
       tail mode off.
   * - Encoder throughput
     - One encode job runs at a time, and the next payload read waits for
       the previous write. At the top a DCI job takes 117 cycles and a UCI job
       150 (``top_enc_throughput``), against 13.5 and 32 cycles at 32 bits per
       cycle. The transform itself runs at 32 bits per cycle.
   * - Segmented jobs
     - The second code block of a segmented job is built into its own context
       with the same code as the first, and it is still decoded when the
       first block fails. Both cost cycles and a context, not results.
   * - Proof of the job rings
     - Proved unbounded in the default build (``make formal``), but without
       ring clears, changes of ring size or base, stream and segmented jobs,
       or blind descriptors of more than two candidates. ``unit_rings_sva``
       runs the same properties with clears left out as well. The induction
       invariants name signals inside the job queues and must follow changes
       there.
   * - Whole-top synthesis margin
     - All three builds meet 3,125 ps at L = 8 (``make synth``): the default
       build by 178 ps and, in the run before the last ingress change, the
       decoder-only build by 11 ps and the build without tail mode by 68 ps.
       Runs of the same design have differed by about 80 ps, and paths within
       that margin remain in the decoder dispatch, the ingress walk and the
       metric unit. The reset is left untimed in synthesis (``syn/cfec.sdc``).
   * - Layout and equivalence
     - ``make pnr`` (placement, routing, both corners, hold) and the
       equivalence check of routed netlists are not run, and no synthesized
       netlist has run a top-level test.
   * - Coverage in CI
     - ``make coverage`` takes about 35 to 40 minutes from a clean tree, so it
       runs outside CI, and its one measurement predates the latest tests and
       RTL (see Coverage). In that run no passing run wrote the status codes
       UNSUPPORTED, TABLE_ERR or CAND_ERR, so the status-code cover point was
       missed there. Package functions and continuous assigns get no line
       points in Verilator.
   * - Independent check of puncturing, shortening, channel interleaving and
       PC bits
     - py3gpp lacks these steps, so the encoder and decoder are checked
       against the model's own code there. The served package sionna
       implements 5G polar rate matching with the channel interleaver, but it
       needs PyTorch and has not been tried.
   * - Blind descriptor word 3 and the odd trailing codeword bit
     - The specification does not say whether word 3 of a blind descriptor is
       reserved, or which value the trailing bit of a segmented codeword with
       odd E takes. The design and the model write 0 for the bit.
