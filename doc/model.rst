Reference model
===============

The reference model is a bit-accurate NumPy model of the decoder, the encoder
and the job-level behaviour seen at the ports. It is written from the interface
specification and TS 38.212, and it produces the expected values of every
testbench case. py3gpp checks its CRC, encoder and rate matching where py3gpp
implements them. sionna checks the unsegmented encoder and the rate recovery
outside CI, and its list decoder gives a second frame-error figure
(``make crosscheck``, see ``doc/verification.rst``). The model lives in
``dv/model``.

Organization
------------

=========================== =============================================================
Module                      Contents
=========================== =============================================================
``cfec_model/code.py``      N, K, mode and segmentation per code block, reliability
                            sequence, frozen set with the rate-matching exclusions,
                            parity-check positions, interleaver patterns, polar transform
``cfec_model/crc.py``       CRC24C, CRC11 and CRC6, RNTI scrambling
``cfec_model/encoder.py``   CRC attach, input interleaving, PC bits, polar transform,
                            bit selection, channel interleaving, segmentation
``cfec_model/ratematch.py`` LLR scaling, channel and sub-block deinterleaving, puncture
                            and shorten fill, saturating repetition combining
``cfec_model/schedule.py``  node classification and the depth-first leaf schedule
``cfec_model/decoder.py``   fixed-point list decoder, batched over frames and paths
``cfec_model/decision.py``  CRC, RNTI and PC checks per path, path selection
``cfec_model/job.py``       job-level result: status, path, metric, RNTI fields, payload,
                            blind-search entries, encode completions
``cfec_model/stream.py``    stream-tag rules: which frame each stream job loads
``cfec_model/float_scl.py`` floating-point CA-SCL reference at any L
=========================== =============================================================

The reliability sequence is taken from py3gpp's table when the package is
imported, so no copy of it is kept in the project.

The fixed-point decoder walks the leaf schedule recursively. Every leaf is
applied to all paths of all frames at once, and the LLR and partial-sum
vectors use a row pointer per path and stage, so a fork copies pointers and
not vectors. The decided u bits are kept per leaf with the parent map of the
leaf and traced back at the end, as the decision memory does.

The decoder has two schedule modes. Fast-node mode cuts the tree into Rate-0,
Rate-1, repetition and SPC leaves of up to 64 bits under the rules of the
interface specification, section "List decoding". It is the product's
schedule and the default of the case generator. Single-bit mode splits every
node down to single bits. It decodes a noiseless frame to the same payload,
and we keep it for comparisons and for bring-up of a decoder without fast
leaves. Tail mode applies to both.

For cycle counting, the SPC step 0 counts as a fork step, so an SPC leaf
takes ``min(L, S)`` steps and a Rate-1 leaf ``min(L - 1, S)``.

The model also carries a fork-step cap C for the S leaves of tail mode, which
is not in the specification or the RTL yet (``fork_cap`` of
``build_schedule`` and ``FixedDecoder``). A Rate-1 or SPC leaf that starts at
or past ``N - T`` and holds an index of S is decoded in list mode with at
most C fork steps, taken on its least reliable bits in the usual order. An
SPC leaf keeps its one-candidate parity step. The capped decode is therefore
exactly the first C fork steps of the full one. C = 0 means no cap, so a
table without C keeps its meaning, and a leaf that crosses ``N - T`` is
decoded in full. ``test_fork_cap.py`` checks the cap on hand-computed leaves
and against the fork trace of the full decode.

Three invariants are asserted inside the decoder while it runs (``check``
on, which is the default except in the frame-error runs):

* every survivor set equals the one obtained by counting pairwise wins in the
  (metric, candidate index) order, the way the sorter ranks candidates;
* no live metric is negative or above 1,023 after normalization;
* the polar transform of each live path's u bits equals its root partial sums.

Where the specification leaves an order free, the model adds repeated LLRs in
arrival order, so on the uplink the order is that of the channel-interleaved
stream.

Descriptors
~~~~~~~~~~~

``job_precheck`` gives the status of a descriptor that never reaches the
decoder or the encoder, in the order of the interface specification
(PARAM_ERR before UNSUPPORTED). Address and reserved-field errors are
modelled as faults on the job, because the model has no addresses. The
defaults describe the full build, and the testbench turns the expected status
into UNSUPPORTED for a build without the encoder or without tail mode.

``blind_search`` decodes every candidate of a blind descriptor as a downlink
decode job with the descriptor's RNTI_MASK, scaling and tail fields, and
returns one entry per candidate with the descriptor's status and CAND_PASS. A
table read error is given as the first entry read with an error, and that
entry and every later one get TABLE_ERR. A candidate out of range gets
PARAM_ERR, a candidate whose LLR read fails gets LLR_READ_ERR, and the
descriptor completes with CAND_ERR when any entry holds neither OK nor
CRC_FAIL. A result write error makes the descriptor WRITE_ERR and leaves
CAND_PASS counting the entries with OK.

``encode_job`` returns the codeword of an encode descriptor as its payload,
or LLR_READ_ERR or WRITE_ERR for a payload read or codeword write fault.

Floating-point reference
~~~~~~~~~~~~~~~~~~~~~~~~

``FloatListDecoder`` is an LLR-domain CA-SCL decoder with single-bit leaves.
It uses the exact check-node function
``2 atanh(tanh(a/2) tanh(b/2))`` and the exact path metric
``log(1 + exp(-(1 - 2u) llr))``, keeps the L smallest metrics at every
information bit and returns the passing path of smallest metric. Rate
recovery adds repeated LLRs in floating point, punctured positions are 0 and
shortened positions are +60. It shares only the code construction and the
decision with the fixed-point path.

Running
-------

All commands run from the repository root.

=============================================== ==========================================
Command                                         Result
=============================================== ==========================================
``python3 -m pytest -q dv/model/tests``         unit tests, py3gpp cross-checks, noiseless
                                                loops, invariants (under two minutes)
``python3 dv/model/gen_cases.py [DIR] --L 8``   one case file per named case into DIR,
                                                ``build/cases`` by default
``python3 dv/model/budget.py``                  leaf schedules and predicted cycles
``python3 dv/model/fer.py [--float]``           tail-mode loss on the code set, or float
                                                against fixed point on the target codes
``python3 dv/model/tailsearch.py [--check]``    greedy T and S search on the code set, or
                                                a paired check of given tail entries
=============================================== ==========================================

``budget.py --cap C`` prices the tail tables with S leaves capped at C fork
steps, and ``--tail-timing`` picks the tail-leaf latency (``rtl``, ``d-lite``
or ``d``). ``tailsearch.py --caps C1 C2`` searches the whole-leaf rule once
per cap, or with ``--check --built`` checks the table of the interface
specification once per cap. Its decode cycles come from the sequencer replay
unless ``--pricing architecture`` is given, and ``--tail-timing`` sets the
latency by which it picks the cheapest accepted state.

The generator takes ``--case NAME`` (repeatable), ``--seed`` and ``--job J``.
``--leaves single`` writes the expected values of single-bit mode instead of
fast-node mode, and ``--jobs N`` builds N cases at once. The default seed of
each case is fixed, so the files are reproducible. The case files are
generated and not committed.

Case files
~~~~~~~~~~

A case file is read line by line. ``param`` and ``reg`` lines come first, and
each descriptor follows as a group of lines closed by ``end``:

============ ===================================================================
Line         Contents
============ ===================================================================
``job``      ring, TAG, SRC_STREAM, LINK, A, E, RNTI_MASK, TAIL_EN, TAIL_IDX,
             SCALE_OVR, FACTOR, SHIFT, STREAM_TAG
``llr``      up to 64 bytes in hex: LLRs, or the payload of an encode job
``source``   TAG of the encode job whose codeword this decode job carries
``fault``    a fault kind and its argument (table below)
``blind``    status and CAND_PASS of a blind descriptor
``expect``   status, RNTI_HIT, RNTI_IDX, RNTI, PATH, METRIC and the payload in
             hex, or ``-`` when nothing is written
============ ===================================================================

A blind descriptor is a run of ``job`` groups with ring 1 and the same TAG, one
per candidate in table order, and each ``expect`` line gives that candidate's
entry. The first group also holds the descriptor's faults and its ``blind``
line, and its RNTI_MASK, TAIL, FACTOR and SHIFT fields are those of the
descriptor. An encode job gives its RNTI in the RNTI field of its ``expect``
line, whose payload is the codeword. A decode job with a ``source`` line is
posted once its encode job has completed, and its LLRs take their signs from
the codeword in memory and their magnitudes from the file.

======================= ================= ==========================================
Fault                   Applies to        Effect
======================= ================= ==========================================
``desc_read``           descriptor        the descriptor fetch fails
``llr_read OFFSET``     job, candidate    the read of LLR (or payload) bytes
                                          16 OFFSET to 16 OFFSET + 15 fails
``payload_write``       decode, encode    the payload or codeword write fails
``cpl_write``           descriptor        the write of its completion record fails
``table_read ENTRY``    blind             the table read fails at ENTRY
``result_write ENTRY``  blind             the write of that result entry fails
``count N``             blind             word 1 holds N candidates
``in_misalign``,        descriptor        LLR, table or payload address 8 bytes
``in_high``                               off, or with bit 40 set
``out_misalign``,       descriptor        output address 8 bytes off, or with
``out_high``                              bit 40 set
``reserved``            descriptor        a reserved bit is set (word 1 bit 20 of a
                                          blind descriptor, word 3 otherwise)
``entry_reserved``      candidate         bit 30 of table word 2 is set
``llr_misalign``,       candidate         the LLR address of its table entry is 8
``llr_high``                              bytes off, or has bit 40 set
stream faults           stream job        as in ``stream_faults``
======================= ================= ==========================================

Directed cases
~~~~~~~~~~~~~~

The directed fast-leaf cases are built by drawing jobs until enough of them
meet the case's condition. The condition is checked on the model's own
decode, with the decoder's trace on, which keeps every leaf's LLRs per slot,
its fork steps and its parent map. ``path_leaves`` walks the trace back from
the selected slot, so the conditions speak of the selected path. A case that
cannot find its jobs stops the generator with an error.

========================== ===============================================================
Case                       Condition on every job
========================== ===============================================================
``fast_r2_dci``            the selected path has a Rate-1 or SPC leaf whose u bits differ
                           from its codeword bits at an information index (for A = 40,
                           E = 432 the leaf holds indices 508 to 511)
``fast_r2_uci``            as above, on the uplink
``fast_spc_parity``        the selected path decided an SPC leaf other than by its hard
                           decisions, with odd hard parity in some jobs and a flip pair
                           in others
``fast_rep_tie``           a repetition fork step has equal candidates on both sides of the
                           survivor cut
``fast_rate0_saturated``   a Rate-0 leaf of 2 bits or more holds LLRs of -127 on a live
                           path, or of 127 only
``fast_all_fail``          CRC_FAIL with all L paths live
``fast_saturated_channel`` every channel LLR is +31 or -31 after scaling, and the job
                           decodes
``fast_pc_uplink``         a parity-check bit follows a fast leaf that holds information
                           bits (A from 12 to 19), with the bit 1 in some jobs
========================== ===============================================================

The cases ``latency_dci`` (A = 40, E = 432) and ``latency_uci`` (A = 200,
E = 1,024) hold only the codes of the latency targets.

The blind-search, segmentation and encoder cases are written from fixed plans,
and each is checked on the model's results before it is written:

========================== ===============================================================
Case                       Content
========================== ===============================================================
``blind_mixed_codes``      two descriptors of candidates with N from 64 to 512, four of
                           them with paths that pass on two RNTI entries one bit apart
                           (equal metrics in two, unequal in two)
``blind_llr_error``        64 candidates with an LLR read error on candidate 10
``blind_table_error``      table read errors on entry 21 of 40, entry 0 and entry 16
                           (the first of the second burst)
``blind_rnti``             candidates on an RNTI that is not programmed, disabled or
                           masked off by RNTI_MASK, next to ones that pass
``blind_two_pass``         two passing candidates among noise
``blind_param``            every descriptor and entry range error, SCALE_OVR, TAIL_EN, a
                           descriptor read error and a result write error
``blind_interleaved``      blind descriptors between memory and stream decode jobs
``blind_random``           random counts, codes, masks, table and LLR read errors
``blind_throughput``       12 decode jobs, one candidate and 44 candidates of A = 40,
                           E = 432
``seg_sizes``              odd and even A and E, both thresholds, A = 1,013 and 1,706
``seg_noisy``              segmented jobs on AWGN, one of which fails
``seg_block_fail``         either block inverted, and a wrong or inverted trailing LLR, each
                           code with a clean job and a job of the code of one block
``seg_mixed``              segmented jobs between unsegmented, stream and blind jobs
``seg_back_to_back``       segmented jobs only
``seg_overlap``            pairs of a segmented job and the job behind it
``enc_codewords``          encode jobs of both links, the largest A and E, segmented ones
``enc_loop``               encode jobs, each followed by a decode job of its codeword, in
                           every mode of both links, from memory and from the stream
``enc_errors``             every encode range error, address errors, payload read and
                           codeword write errors
``enc_mixed``              encode, decode and blind jobs interleaved
``enc_throughput``         12 encode jobs of each target code
========================== ===============================================================

Failure notes
~~~~~~~~~~~~~

When the testbench disagrees with an expect line, the failure is written up
as three parts, so that a designer can rerun it alone:

* stimulus: the command ``dv/model/gen_cases.py --case NAME --seed S --L L
  --job J``, which writes a one-job case file ``NAME_seedS_jobJ.txt`` with the
  registers of the original case, and the test's simulator arguments;
* expected: the ``expect`` line of that file;
* observed: the completion record fields in the same order (status,
  RNTI_HIT, RNTI_IDX, RNTI, PATH, METRIC) and the payload bytes found in
  memory.

A stream job taken out of its case loses the frames of its neighbours, so a
stream failure is rerun with the whole case.

Results
-------

The figures below come from the commands shown, on the model as it stands.

Budget (``make budget``, L = 8, fast-node mode, tail off):

====== ===== ===== ====== ======== ====== ============= ============= =======
Code   N     K     Leaves Internal Forks  Decode cycles Latency       Limit
====== ===== ===== ====== ======== ====== ============= ============= =======
DCI    512   64    30     29       63     628           798 (66%)     1,200
UCI    1,024 211   71     70       165    1,627         1,887 (54%)   3,500
====== ===== ===== ====== ======== ====== ============= ============= =======

Frame-error rate (``make fer``, 4,000 frames per point,
seed 1, BPSK over AWGN, input LLRs quantized as ``round(4 llr)`` to 8 bits
and saturated to 6 bits, fixed point at L = 8 in fast-node mode with tail
off, float CA-SCL at L = 8):

====== ========================== ========================== ======
Code   Float, Es/N0 at FER 1e-2   Fixed, Es/N0 at FER 1e-2   Loss
====== ========================== ========================== ======
DCI    -7.29 dB                   -7.26 dB                   0.02 dB
UCI    -6.05 dB                   -6.05 dB                   0.00 dB
====== ========================== ========================== ======

With 4,000 frames the crossing carries about 40 errors, so each figure is
uncertain by several hundredths of a decibel. At FER 2e-2 the DCI gap is
close to 0.1 dB.

Tail mode (``make tailsearch`` and ``make fer``, fast-node mode, L = 8). T
and S are searched on every code of the configured code set of the interface
specification under two leaf rules:

* whole leaf (built): a leaf is in tail mode when it starts at ``N - T`` or
  later and holds no index of S, and every other leaf is decoded whole in
  list mode, so the schedule is the one without tail mode;
* split for S: from ``N - T`` on, an index of S is decoded alone in list
  mode, and the rest of the region is cut into the largest aligned fast
  leaves of up to 64 bits that hold no index of S, all in tail mode. A leaf
  that crosses ``N - T`` stays whole in list mode. Without S the schedule is
  that of the whole-leaf rule.

``schedule.py`` does not yet hold the split-for-S rule, so ``tailsearch.py``
builds that schedule itself (``split_s_schedule``) and hands it to the
decoder.

We judge the loss on paired frames. Tail off and tail on decode the same
frames, and we count the frames that only tail mode loses (b) and those that
only tail off loses (c). Frames that both lose do not enter the test.

* The operating point is the Es/N0, on a 0.05 dB grid, where the fixed-point
  tail-off FER crosses 1e-2, interpolated from 4,000-frame runs.
* The allowed excess of a code is the FER increase that a loss of 0.1 dB
  causes, FER(Es/N0 - 0.1 dB) - FER(Es/N0) of tail off, measured on the
  same frames as the trials. A seed gives the same payloads and the same
  noise shape at every Es/N0, so this difference carries little noise.
* A (T, S) is accepted when the upper one-sided 95% bound of (b - c) / n over
  n frames is at most the allowed excess. The bound is the normal
  approximation of the paired difference,
  ``((b - c) + 1.645 sqrt(b + c - (b - c)^2 / n)) / n``.

At 30,000 frames a trial fails only when b is above about 75, where the
normal approximation is close. A trial with few discordant frames passes by
a wide margin, so the weakness of the approximation at small counts does not
enter the decisions.

The search is the greedy Algorithm 2 of the tailored CA-SCL paper
(section 4):

* T grows one leaf of the tail-off schedule at a time under both rules, and
  frozen indices and Rate-0 leaves join the tail with the next step;
* a failing step is retried with the first decided index of its leaf in S,
  which lists the whole leaf under the whole-leaf rule and only that index
  under split for S;
* the search ends when the retry fails too or S already holds eight entries;
* of the states that passed, the one of fewest decode cycles is kept, the
  later one on a tie. Under split for S a split leaf adds internal steps, so
  a larger T can cost more cycles;
* under the whole-leaf rule an S entry that only keeps the first tail step
  in list mode is dropped at the end, and T goes back to the step before it,
  which is the state that passed before the retry.

The search runs 30,000 frames per trial with seed 7, and every trial of a
code decodes the same frames. It took 29 minutes (1,759 s, 128 runs of
30,000 frames) on four processes of a shared machine. The decode cycles are
priced with the budget table (``make budget``).

Whole-leaf rule, search (seed 7, 30,000 frames per trial):

=========== ======== ====== ======= == ======== === = ======= ============== ======
Code (A/E)  Es/N0    FER    Allowed T  S        b   c Bound   Decode cycles  Saving
=========== ======== ====== ======= == ======== === = ======= ============== ======
DL 40/108   0.05 dB  0.0106 0.00327 32 none     45  0 0.00187 423 to 363     14.2%
DL 40/216   -3.90 dB 0.0112 0.00370 28 232, 240 63  3 0.00245 499 to 479     4.0%
DL 40/432   -7.20 dB 0.0090 0.00307 24 496      30  3 0.00121 628 to 588     6.4%
DL 60/864   -9.05 dB 0.0078 0.00437 16 none     46  3 0.00182 766 to 731     4.6%
UL 16/216   -8.90 dB 0.0125 0.00337 8  none     62  5 0.00235 373 to 341     8.6%
UL 64/256   -4.05 dB 0.0102 0.00407 16 none     80  5 0.00300 622 to 587     5.6%
UL 100/576  -6.10 dB 0.0118 0.00567 32 none     130 7 0.00474 804 to 764     5.0%
UL 200/1024 -6.05 dB 0.0126 0.00753 56 none     196 7 0.00708 1,627 to 1,522 6.5%
Average                                                                      6.8%
=========== ======== ====== ======= == ======== === = ======= ============== ======

Split-for-S rule, search (seed 7, 30,000 frames per trial):

=========== ======== ====== ======= == ================== === = ======= ============== ======
Code (A/E)  Es/N0    FER    Allowed T  S                  b   c Bound   Decode cycles  Saving
=========== ======== ====== ======= == ================== === = ======= ============== ======
DL 40/108   0.05 dB  0.0106 0.00327 32 none               45  0 0.00187 423 to 363     14.2%
DL 40/216   -3.90 dB 0.0112 0.00370 28 232, 240           68  3 0.00263 499 to 483     3.2%
DL 40/432   -7.20 dB 0.0090 0.00307 24 496                36  3 0.00144 628 to 595     5.3%
DL 60/864   -9.05 dB 0.0078 0.00437 44 472, 482, 484, 488 115 3 0.00433 766 to 709     7.4%
UL 16/216   -8.90 dB 0.0125 0.00337 8  none               62  5 0.00235 373 to 341     8.6%
UL 64/256   -4.05 dB 0.0102 0.00407 24 232                80  5 0.00300 622 to 584     6.1%
UL 100/576  -6.10 dB 0.0118 0.00567 32 none               130 7 0.00474 804 to 764     5.0%
UL 200/1024 -6.05 dB 0.0126 0.00753 56 none               196 7 0.00708 1,627 to 1,522 6.5%
Average                                                                                7.0%
=========== ======== ====== ======= == ================== === = ======= ============== ======

FER is that of tail off at the operating point, and Allowed is the allowed
excess, both on the search frames. b and c are the frames lost by tail mode
only and by tail off only, and Bound is the upper 95% bound of the excess.

The searches with S up to eight entries return the same tables as with S up
to four. On five codes the whole-leaf search went on to eight entries, but
each of those entries lists the leaf that it adds, so the states of more
entries cost as many cycles and the drop at the end returns to fewer
entries. Under split for S every search ended on a failed retry before a
fifth entry was accepted. A table of more than four entries would not fit
the tail table, which holds four S entries per entry.

A search with many trials on one frame set picks its last step where the
frames happen to favour it, so we checked both tables on frames of their
own (seed 1, 60,000 frames, operating point and allowed excess found again
on those frames), next to the whole-leaf table of ``budget.py``, which the
interface specification lists:

=========== ======== ====== ======= ====== ============ ====== ============ ====== =====
Code (A/E)                          Whole leaf          Split for S         Built table
----------------------------------- ------------------- ------------------- -------------------
\           Es/N0    FER    Allowed b/c    Bound        b/c    Bound        b/c    Bound
=========== ======== ====== ======= ====== ============ ====== ============ ====== ============
DL 40/108   0.00 dB  0.0127 0.00403 93/7   0.00171      93/7   0.00171      93/7   0.00171
DL 40/216   -3.90 dB 0.0105 0.00428 120/8  0.00218      125/8  0.00227      287/14 0.00502 fail
DL 40/432   -7.30 dB 0.0115 0.00373 91/3   0.00173      98/3   0.00186      91/3   0.00173
DL 60/864   -9.15 dB 0.0118 0.00485 126/4  0.00235      319/12 0.00561 fail 333/16 0.00579 fail
UL 16/216   -8.85 dB 0.0122 0.00248 136/12 0.00240      136/12 0.00240      136/12 0.00240
UL 64/256   -4.05 dB 0.0103 0.00377 181/14 0.00317      183/14 0.00320      181/14 0.00317
UL 100/576  -6.10 dB 0.0125 0.00458 291/8  0.00519 fail 291/8  0.00519 fail 291/8  0.00519 fail
UL 200/1024 -6.00 dB 0.0099 0.00575 345/9  0.00611 fail 345/9  0.00611 fail 345/9  0.00611 fail
=========== ======== ====== ======= ====== ============ ====== ============ ====== ============

Five entries fail on the new frames. On UL 100/576 even the point estimate
of the excess is above the allowed excess, and on UL 200/1024 it is just
below, so both entries lose about 0.1 dB and passed the search because its
frames favoured them. The split-for-S entry of DL 60/864 passed the search
by 0.00004. The built table fails on four codes, which agrees with the loss
of up to 0.14 dB that ``fer.py`` found for it from FER curves.

Each failing entry was replaced by the next state that the search had
accepted, in order of decode cycles:

* UL 100/576, both rules: T = 0, because the first step already takes the
  32-bit leaf at 480 and the search accepted no other state;
* UL 200/1024, both rules: T = 48;
* DL 60/864, split for S: T = 24 with S = 488 (728 cycles).

The resulting tables were checked once more on a third frame set (seed 3,
60,000 frames, ``make fer``), which played no part in choosing them:

Whole-leaf rule, seed 3:

=========== ======== ====== ======= == ======== === == ======= ============== ======
Code (A/E)  Es/N0    FER    Allowed T  S        b   c  Bound   Decode cycles  Saving
=========== ======== ====== ======= == ======== === == ======= ============== ======
DL 40/108   0.05 dB  0.0105 0.00312 32 none     85  6  0.00158 423 to 363     14.2%
DL 40/216   -3.85 dB 0.0094 0.00370 28 232, 240 81  3  0.00155 499 to 479     4.0%
DL 40/432   -7.25 dB 0.0098 0.00312 24 496      59  3  0.00115 628 to 588     6.4%
DL 60/864   -9.10 dB 0.0105 0.00433 16 none     110 14 0.00191 766 to 731     4.6%
UL 16/216   -8.85 dB 0.0123 0.00265 8  none     126 11 0.00224 373 to 341     8.6%
UL 64/256   -4.00 dB 0.0087 0.00333 16 none     159 8  0.00287 622 to 587     5.6%
UL 100/576  -6.05 dB 0.0095 0.00417 0  none     0   0  0.00000 804 to 804     0.0%
UL 200/1024 -6.00 dB 0.0106 0.00617 48 none     130 5  0.00240 1,627 to 1,557 4.3%
Average                                                                       6.0%
=========== ======== ====== ======= == ======== === == ======= ============== ======

Split-for-S rule, seed 3:

=========== ======== ====== ======= == ======== === == ======= ============== ======
Code (A/E)  Es/N0    FER    Allowed T  S        b   c  Bound   Decode cycles  Saving
=========== ======== ====== ======= == ======== === == ======= ============== ======
DL 40/108   0.05 dB  0.0105 0.00312 32 none     85  6  0.00158 423 to 363     14.2%
DL 40/216   -3.85 dB 0.0094 0.00370 28 232, 240 99  5  0.00185 499 to 483     3.2%
DL 40/432   -7.25 dB 0.0098 0.00312 24 496      62  3  0.00120 628 to 595     5.3%
DL 60/864   -9.10 dB 0.0105 0.00433 24 488      111 14 0.00192 766 to 728     5.0%
UL 16/216   -8.85 dB 0.0123 0.00265 8  none     126 11 0.00224 373 to 341     8.6%
UL 64/256   -4.00 dB 0.0087 0.00333 24 232      160 8  0.00289 622 to 584     6.1%
UL 100/576  -6.05 dB 0.0095 0.00417 0  none     0   0  0.00000 804 to 804     0.0%
UL 200/1024 -6.00 dB 0.0106 0.00617 48 none     130 5  0.00240 1,627 to 1,557 4.3%
Average                                                                       5.8%
=========== ======== ====== ======= == ======== === == ======= ============== ======

Both tables hold the bound on every code of these frames. The built table
fails again on DL 40/216, DL 60/864 and UL 100/576, and passes on UL
200/1024 (0.00584 against 0.00617).

With the loss held to 0.1 dB, the whole-leaf table saves 6.0% of the decode
cycles on average and the split-for-S table 5.8%, so tail mode misses the
10% target under both rules. Three things limit the saving:

* tail mode takes at most the last 48 indices of a code (one to four
  leaves), and the first step that failed in each whole-leaf search lost
  1.1 to 3.4 times the allowed excess;
* a Rate-0 leaf in the tail updates no metric, so a whole-leaf retry that
  keeps the failing leaf in list mode can still fail on the Rate-0 leaves
  that join the tail with it (UL 64/256 at T = 40 with four S entries, 139
  frames against 122 allowed);
* split for S pays for every split leaf with internal steps and short
  leaves. It saves more than the whole-leaf rule only where it lets T grow
  past a leaf that must otherwise stay in list mode (DL 60/864 and UL
  64/256), and less where both rules reach the same T and S (5.3% against
  6.4% on DL 40/432).

The search took 29 minutes (1,759 s) and each check about 15 minutes (954 s
for seed 1 and 855 s for seed 3), all on four processes of a shared machine.
=======
The built table saves 7.2% of the decode cycles on average and loses up to
0.14 dB, so tail mode misses both targets (a 10% saving with at most 0.1 dB
of loss). Four codes lose more than 0.1 dB, by 0.01 to 0.04 dB, which is
within the uncertainty of a 4,000-frame crossing but not a pass. The
acceptance rule stops the search where the loss reaches 0.1 dB at the
operating point, so an independent frame set lands on either side of the
target. A search that must hold 0.1 dB on every code needs a margin below
0.1 dB in its acceptance rule, and that will lower the saving further.

Capped S leaves
~~~~~~~~~~~~~~~

The fork-step cap was judged with ``make tailcap`` (L = 8, fast-node mode,
whole-leaf rule, four processes). Each tail entry is judged on paired frames.
At the operating point (tail-off FER 1e-2, found as above from 4,000-frame
runs), tail off and tail on decode the same frames, and b counts the frames
lost with tail mode only and c those lost without it only. The allowed FER
excess is the rise of the tail-off FER on the same frames at 0.1 dB less. An
entry passes when the one-sided 95% upper bound of the excess over n frames,
``(b - c + 1.645 sqrt(b + c - (b - c)^2 / n)) / n``, is at most the allowed
excess.

The first run checks the T and S of the interface specification with C = 0,
1 and 2 (seed 3, 40,000 frames per trial, 703 s). Only the three codes whose
entry holds S have capped leaves, and on the other five the capped schedule
is the uncapped one, so their counts are shared. The savings are those of
the sequencer replay with d-lite tail leaves (``make budget CAP=C
TAIL_TIMING=d-lite``).

============ ======== ======= ========== ========== ========== ====== ====== ======
Code (A/E)   Es/N0    Allowed b/c, C = 0 b/c, C = 1 b/c, C = 2 Saving Saving Saving
                      excess                                   C = 0  C = 1  C = 2
============ ======== ======= ========== ========== ========== ====== ====== ======
DL 40/108    0.05 dB  0.00325 54/2       54/2       54/2       15.7%  15.7%  15.7%
DL 40/216    -3.85 dB 0.00352 172/10     173/9      171/10     4.3%   14.6%  12.9%
DL 40/432    -7.25 dB 0.00323 41/2       43/2       41/2       5.6%   9.7%   9.0%
DL 60/864    -9.10 dB 0.00380 183/14     182/14     183/14     7.4%   16.2%  14.0%
UL 16/216    -8.85 dB 0.00265 85/10      85/10      85/10      11.6%  11.6%  11.6%
UL 64/256    -4.00 dB 0.00335 110/5      110/5      110/5      5.9%   5.9%   5.9%
UL 100/576   -6.05 dB 0.00438 166/4      166/4      166/4      4.4%   4.4%   4.4%
UL 200/1024  -6.00 dB 0.00605 218/7      218/7      218/7      6.7%   6.7%   6.7%
Mean                                                           7.7%   10.6%  10.0%
============ ======== ======= ========== ========== ========== ====== ====== ======

The cap costs almost no frames. On the three codes with S, the frame errors
with tail mode change by at most two in 40,000 between C = 0 and C = 1 (545
to 547, 433 to 435 and 594 to 593), and C = 2 stays within one. The entry
itself fails the check on DL 40/216, DL 60/864 and UL 100/576 at every C,
with bounds of 0.00460, 0.00480 and 0.00459. These are three of the four
codes that ``make fer`` put above 0.1 dB, so the loss comes from the tail
leaves of the table and not from the cap.

The second run is the greedy search of the whole-leaf rule with C = 1 and
with C = 2 (seed 7, 30,000 frames per trial, S up to 8, 2,383 s). A step that
fails in tail mode is retried with its S entry, which makes its leaf a capped
list leaf, so the retry can fail where it would pass without the cap. Of the
accepted states, the one of fewest decode cycles with d-lite tail leaves is
kept. The table gives, per code, the cap of the larger saving, with the
saving of the other cap for comparison.

============ ======== ======= == ==== ========================== ======= ======= ====== =========
Code (A/E)   Es/N0    Allowed C  T    S                          b/c     Bound   Saving Other cap
                      excess
============ ======== ======= == ==== ========================== ======= ======= ====== =========
DL 40/108    0.05 dB  0.00327 2  60   69, 73, 81                 80/8    0.00291 27.2%  22.0%
DL 40/216    -3.90 dB 0.00370 1  44   213, 217, 227, 232, 240    76/6    0.00283 20.9%  18.3%
DL 40/432    -7.20 dB 0.00307 1  44   469, 473, 483, 485, 496    71/4    0.00271 16.4%  14.4%
DL 60/864    -9.05 dB 0.00437 1  52   461, 467, 472, 482, 484,   116/3   0.00436 17.2%  12.7%
                                      488
UL 16/216    -8.90 dB 0.00337 2  36   221, 231, 235, 237, 243,   84/13   0.00291 15.1%  14.0%
                                      245
UL 64/256    -4.05 dB 0.00407 1  30   226, 228, 232              91/5    0.00340 12.8%  10.7%
UL 100/576   -6.10 dB 0.00567 2  54   458, 460, 465              141/7   0.00513 8.1%   4.4%
UL 200/1024  -6.05 dB 0.00753 1  62   962, 964                   202/8   0.00726 7.7%   7.2%
Mean                                                                             15.7%
============ ======== ======= == ==== ========================== ======= ======= ====== =========

The savings are those of ``make budget`` with d-lite tail leaves (table
"capped table, S up to 8"). The same table saves 14.9% with today's tail
leaves and 16.0% with one-cycle tail leaves of every kind. With one cap for
every code, the mean is 14.4% for C = 1 and 14.2% for C = 2. C = 1 stops
the search of UL 100/576 at T = 32 (the table's T), because the trial at
T = 48 with S entry 465 loses 193 frames with C = 1 against 141 with C = 2,
and fails.

A tail entry has four S registers, so the search also reports its best state
with at most four S entries. Where that differs from the table above, it is:

============ == ==== ====================== ======= ======= ======
Code (A/E)   C  T    S                      b/c     Bound   Saving
============ == ==== ====================== ======= ======= ======
DL 40/216    1  40   217, 227, 232, 240     72/3    0.00277 19.2%
DL 40/432    1  40   473, 483, 485, 496     46/3    0.00182 15.1%
DL 60/864    1  44   472, 482, 484, 488     115/3   0.00433 16.2%
UL 16/216    1  12   245                    66/4    0.00252 14.0%
============ == ==== ====================== ======= ======= ======

With four S entries the mean saving is 15.0% with d-lite tail leaves and
14.2% without (``make budget``, "capped table, S up to 4"). For UL 16/216,
C = 2 at T = 20 with S = 237, 243, 245 gives the same 14.0%.

The search judges every trial on the frames that pick it, so its tables were
checked again on the frame set of the first run (seed 3, 40,000 frames, 422 s).

============ ======= ======= ======= ====== ======= ======= ======
Code (A/E)   Allowed S up to 8               S up to 4
             excess
------------ ------- ---------------------- ----------------------
\                    b/c     Bound   Result b/c     Bound   Result
============ ======= ======= ======= ====== ======= ======= ======
DL 40/108    0.00325 78/10   0.00209 pass   78/10   0.00209 pass
DL 40/216    0.00352 85/8    0.00232 pass   72/4    0.00206 pass
DL 40/432    0.00323 79/6    0.00220 pass   56/7    0.00155 pass
DL 60/864    0.00380 183/14  0.00480 fail   182/14  0.00477 fail
UL 16/216    0.00265 121/18  0.00306 fail   91/11   0.00241 pass
UL 64/256    0.00335 126/8   0.00343 fail   126/8   0.00343 fail
UL 100/576   0.00438 180/5   0.00493 fail   180/5   0.00493 fail
UL 200/1024  0.00605 226/6   0.00612 fail   226/6   0.00612 fail
============ ======= ======= ======= ====== ======= ======= ======

Five codes fail with S up to 8 and four with S up to 4, against three for the
table of the interface specification on the same frames. On DL 60/864 the
capped tables have the counts of that table (183/14 and 182/14), so the
failure most likely comes from tail leaves that all three share. The search stops where the bound on
its own frames reaches the allowed excess (DL 60/864 passed there with 0.00436
against 0.00437), and on another frame set such an entry lands on either side.
The capped tables therefore predict a mean saving of 15.0% to 15.7% with
d-lite tail leaves, but they do not yet meet the loss target on every code. A
search that must hold on independent frames needs a margin in its acceptance
rule, or a second frame set that every accepted step must also pass, and
either will lower T on the codes that fail here.
