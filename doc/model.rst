Reference model
===============

The reference model is a bit-accurate NumPy model of the decoder, the encoder
and the job-level behaviour seen at the ports. It is written from the interface
specification and TS 38.212, and it produces the expected values of every
testbench case. py3gpp checks its CRC, encoder and rate matching where py3gpp
implements them. sionna checks the unsegmented encoder and the rate recovery
outside CI, and its list decoder gives a second frame-error figure
(``make crosscheck``, see "Cross-check with sionna" in the verification
notes). The model lives in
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
``cfec_model/decoder.py``   fixed-point list decoder, batched over frames and paths, with
                            shifted pruning, the flip list and the early-termination
                            accumulator
``cfec_model/decision.py``  CRC, RNTI and PC checks per path, path selection
``cfec_model/job.py``       job-level result: status, path, metric, RNTI fields, payload,
                            ATTEMPT, CYCLES, retries, blind-search entries, early
                            termination, PBCH descriptors, encode completions
``cfec_model/pbch.py``      PBCH payload, interleaving, Gold sequence and scrambling,
                            encoder, payload differences and masks, groups, combining,
                            PBCH checks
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

The model carries the fork-step cap of the S leaves of tail mode as C
(``fork_cap`` of ``build_schedule`` and ``FixedDecoder``), which is FORKS of
the tail entry in the specification and the RTL. A Rate-1 or SPC leaf that starts at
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

Retries
~~~~~~~

The decoder numbers its fork steps from 0 in every decode. A fork step is one
call of the survivor selection, so an information bit and a repetition leaf
count once, a Rate-1 leaf once per fork step, and an SPC leaf once per step
after its parity step. Tail leaves, Rate-0 and parity-check leaves and the SPC
parity step count nothing. At each fork step the decoder ranks the valid
candidates by (metric, c) and keeps the gap between ranks L and L - 1 of a
step with more than L candidates, or -1.

``FixedDecoder.decode(channel, flip_step=None)`` takes one flip step for all
frames or one per frame (``NO_FLIP`` for none). At that step the survivors are
the candidates ranked L to 2L - 1, and the slots past the valid ones are dead.
Besides ``u``, ``metric`` and ``live`` it returns:

=============== ===============================================================
Key             Contents
=============== ===============================================================
``fork_count``  fork steps of the decode
``gaps``        gap of every fork step per frame, -1 where nothing was discarded
``flip_steps``  (B, 8) steps of the flip list built by this decode, -1 padded
``flip_gaps``   their gaps
``flip_count``  entries in the list
=============== ===============================================================

The list is taken as the 8 smallest (gap, step) pairs of the steps that
discard a candidate. ``offer_flip`` applies the insertion rule of the
specification one step at a time, and ``test_retry.py`` checks that both give
the same list.

The job level runs the retries. ``Job.retries`` is word 1 bits [15:12].
``decode_block`` decodes one attempt of one code block, ``decode_retries``
runs the loop of the specification over the blocks of each job from the
outcomes of attempt 0, and ``decode_job`` gives the record fields. A retry
depends only on the LLRs of its block and the flip list of attempt 0, so
``decode_retries`` decodes every attempt due for a block in one batch, beside
those of the other jobs, and keeps the attempts up to the first that passes.
``decode_jobs`` decodes attempt 0 of the jobs of one code side by side, as for
jobs without retries. The result fields are:

================== ============================================================
Result field       Contents
================== ============================================================
``attempt``        ATTEMPT
``cycles``         CYCLES, over every block and attempt, saturated at 65,535
``retries_run``    retry decodes of the job (the STAT_RETRIES increments)
``retry_ok``       the job counts in STAT_RETRY_OK
``blocks``         final outcome per code block, with ``attempt``, ``flip_step``,
                   ``flip_list`` (of that attempt) and ``block_flip_list``
                   (of attempt 0)
``attempts``       every block outcome in the order the attempts ran
================== ============================================================

The decode cycles of an attempt come from the sequencer replay of the leaf
schedule, plus 3 for a retry (``attempt_cycles``). A RETRIES field above 8 on a
decode descriptor, or any RETRIES on a blind-search or encode descriptor, is
a PARAM_ERR. The specification names the field only for the decode
descriptor, so we take the encode descriptor's bits [15:12] as reserved.

Early termination
~~~~~~~~~~~~~~~~~

Every decode keeps the accumulator of the specification per frame
(``accumulated``). Each normalization adds the minimum it subtracts, and the
sum saturates at 65,535. ``FixedDecoder`` takes P and THETA as
``stop_position`` and ``stop_threshold``. After each normalization in a leaf
whose first index is at least P, a frame whose accumulator is above a THETA
other than 0 is marked in ``stopped`` with the number of the leaf in the
schedule. The batch is still decoded to the end, because its frames are
decoded side by side, and the job level discards what a stopped frame decodes
after its leaf. With ``keep_accumulated`` set, the decoder also returns the
accumulator after every leaf (``accumulated_by_leaf``), from which the stop
of any P and THETA can be read without decoding again.

``blind_search`` takes P and THETA from the entry of TAIL_IDX when
``Job.early_term`` (ET_EN, word 1 bit 11) is set, with or without TAIL_EN and
also when ``supported_tail`` is off, and hands them to ``decode_jobs`` as
``stop``. Decode jobs never get a stop, and ``job_precheck`` makes ET_EN on a
decode or encode descriptor a PARAM_ERR. A stopped candidate has no path
chosen, and its entry is EARLY_TERM with the decode cycles up to the update of
its last leaf. These come from ``leaf_update_cycles``, the sequencer replay
that gives the cycles of a full decode, read at every leaf update.
``Result.early_terms`` counts the entries for STAT_EARLY_TERM, and
``TailEntry`` holds P and THETA as ``position`` and ``threshold``.

``test_early_term.py`` checks the accumulator after every leaf against the
metric of the best path, summed from that path's own decisions. It also
checks the stop leaf for THETA of 0 and 1, for P at and past the last leaf and
around a middle leaf, and with tail leaves in the checked range, and
saturation from an accumulator preset near the top. At the job level it
covers a decoder reused for a second decode, decode jobs beside a stopping
entry, ET_EN clear, the descriptor status, and a blind search in the build
without tail mode and with an entry that was never written. The case
generator has no early-termination cases yet.

PBCH soft combining
~~~~~~~~~~~~~~~~~~~

``pbch.py`` follows the specification's section "PBCH soft combining". The
payload, the pattern of TS 38.212 table 7.1.1-1 and the scrambling of clause
7.1.2 act on arrays of bits, and the Gold sequence of TS 38.211 clause 5.2.1
is computed by the model itself and kept per cell ID. ``scrambling_table``
holds the 32 scrambling bits of each v for one cell and L_max, from which
both scrambling and descrambling are taken. ``pbch_encode`` gives the 864
bits of a burst through the same code construction and encoder as the DCI.

``payload_difference`` gives the 32-bit difference of a burst under t0 and
``difference_mask`` its 512-bit mask. ``group_hypotheses`` groups the enabled
hypotheses by their included count and differences, in the order of the
lowest member. Comparing the differences is enough, because the encoding of
a difference is linear and one to one. ``combine`` scales and saturates the
raw LLRs of the included bursts, flips them by the masks, sums them at 12
bits (the sum is asserted to stay in range) and applies ``round_shift`` with
``COMBINE_SHIFT``. ``check_paths`` and ``decide`` apply the three PBCH
checks to every path, and ``zero_rule=False`` leaves out the all-zero rule,
for the comparison of ``make fer-pbch`` only.

``pbch_search`` in ``job.py`` gives the completion of a PBCH descriptor, and
``blind_search`` hands it every descriptor whose ``Job.kind`` is not 0. The
descriptor fields are ``Job.bursts`` (a list of ``Burst`` with its LLRs,
OFFSET and faults), ``cell_id``, ``l_max`` (the LMAX code) and
``hypotheses``. It decodes the groups one at a time in group order and stops
at the first that passes or carries an error, because later groups cannot
change the result. The faults are those of a blind descriptor, with two
changes: ``table_read`` fails the read of the whole table, and ``llr_read G``
fails the load of group G, counted from 0 in group order, since each group
reads its bursts again. The entry faults of a candidate apply to a burst. The
result adds ``t0``, ``combined`` (BURSTS), ``groups`` (GROUPS) and
``group_trail``, the outcome of every group in order. ``job_precheck`` with
``supported_pbch=False`` gives the PARAM_ERR of the RTL as built. The case
generator has no PBCH cases yet.

``test_pbch.py`` checks the encoder against py3gpp's ``nrBCH`` for every
L_max, the Gold sequence against ``nrPRBS``, and the payload, SFN LSBs and
half-frame bit of a decoded burst against ``nrBCHDecode``. py3gpp sets
payload bits 29 to 31 to 0 and descrambles for L_max 8 only, so those bits
are checked against positions typed from table 7.1.1-1 and by a noiseless
loop for each L_max. The masks are checked against the XOR of two encoded
bursts and the groups against groups found from the encoder's codewords. The
combining is checked on hand-computed sums, and the jobs on every true t0 of
bursts every 20 ms, a group with its decoded member disabled, all-zero
bursts, the order of outcomes with errors and every parameter error. Each of
eleven planted faults in ``pbch.py`` and ``job.py`` (a pattern entry, M, the
sign flips, the combine shift, the rounding, the timing check, the all-zero
rule, the grouping key, v, the error order and the first OFFSET) made at
least one of these tests fail.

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
descriptor completes with CAND_ERR when any entry holds none of OK,
CRC_FAIL and EARLY_TERM. A result write error makes the descriptor WRITE_ERR and leaves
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
                                                loops, invariants (about three minutes)
``python3 dv/model/gen_cases.py [DIR] --L 8``   one case file per named case into DIR,
                                                ``build/cases`` by default
``python3 dv/model/budget.py``                  leaf schedules and predicted cycles
``python3 dv/model/fer.py [--float]``           tail-mode loss on the code set, or float
                                                against fixed point on the target codes
``python3 dv/model/fer.py --retries 0 8``       FER per RETRIES on the target codes and
                                                false alarms on noise-only input
``python3 dv/model/tailsearch.py [--check]``    greedy T and S search on the code set, or
                                                a paired check of given tail entries
``python3 dv/model/tailsearch.py --confirm 7``  step back the states of a search until one
                                                passes on frames of its own
``python3 dv/model/tailsearch.py --crossing``   loss at the FER 1e-2 crossing of the
                                                configured entries, stepped back where
                                                above 0.1 dB
``python3 dv/model/etsearch.py``                P and THETA of early termination per
                                                downlink code of the set, confirmed on
                                                frames of their own
``python3 dv/model/fer_pbch.py``                PBCH combining against floating-point
                                                combining, and noise-only false alarms
=============================================== ==========================================

``budget.py --cap C`` prices the tail tables with S leaves capped at C fork
steps, and ``--tail-timing`` picks the tail-leaf latency (``rtl``, ``d-lite``
or ``d``). ``tailsearch.py --caps C1 C2`` searches the whole-leaf rule once
per cap, and ``--check --built`` checks the table of the interface
specification, held in ``code_set.py``, with its own FORKS. Its decode cycles come from the sequencer replay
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
``enc_trailing_beat``      segmented encode jobs of A = 1,013, E = 2,049 and A = 400,
                           E = 1,153, where two blocks of E/2 bits fill whole beats and the
                           trailing bit is alone in the last one, each decoded again, with
                           a downlink encode and decode job between them
``pc_same_class``          noiseless UCI jobs (LLR magnitude 40) of codes with two
                           parity-check bits in one class mod 5 and information bits of
                           that class below them, half with each value of that class's
                           parity, and encode jobs of such codes decoded again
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

Retries
~~~~~~~

Frame-error rate and false alarms with retries (``make fer``, fixed point at
L = 8 in fast-node mode with tail off, the frames and LLR quantization of the
table above, 10,000 frames per point, seed 1). Every RETRIES value decodes
the same frames, because a job with RETRIES *R* runs the first *R* attempts of
a job with RETRIES 8. The gain is the Es/N0 at FER 1e-2 with RETRIES 0 minus
that with RETRIES *R*.

====== ================ ======= ======= ======= =======
Code   RETRIES 0        1       2       4       8
====== ================ ======= ======= ======= =======
DCI    -7.28 dB         0.01 dB 0.02 dB 0.04 dB 0.10 dB
UCI    -6.03 dB         0.00 dB 0.01 dB 0.01 dB 0.03 dB
====== ================ ======= ======= ======= =======

The gains are small against the uncertainty of one crossing, which is several
hundredths of a decibel with 10,000 frames. Because the RETRIES values share
their frames, the gains are better known than the crossings, and at every
grid point the FER falls with RETRIES (DCI at -7.25 dB from 0.0087 to 0.0056,
UCI at -6.00 dB from 0.0088 to 0.0075).

For the false alarms every frame carries noise only, with the noise of the
RETRIES 0 crossing (seed 1999). A DCI false alarm is a pass on any entry of
an RNTI table of eight entries (5A3C, FFFF, FFFE, 0001, 1234, 4601, 8B2D and
C0DE, all enabled). A UCI false alarm is a CRC11 pass.

======================= =========== ========= ========= ========= =========
Input                   RETRIES 0   1         2         4         8
======================= =========== ========= ========= ========= =========
DCI, 100,000 frames     0           2         3         7         8
UCI, 30,000 frames      116         226       335       572       1,018
UCI rate                3.9e-3      7.5e-3    1.1e-2    1.9e-2    3.4e-2
======================= =========== ========= ========= ========= =========

The DCI counts are too few for a rate. We therefore also count the paths,
over the attempts that ran, whose first 8 CRC bits pass (3,235 with RETRIES 0
and 28,328 with RETRIES 8). A path whose RNTI field is uniform then hits the
table with probability 8/65,536, which predicts 4.0e-6 false alarms per
frame with RETRIES 0 and 3.5e-5 with RETRIES 8. The 8 false alarms counted
with RETRIES 8 are more than the 3.5 this predicts, a count that a Poisson
variable of mean 3.5 reaches with a probability of 2.5%. We have not found a
cause, and we take the counted rate of 8e-5 as the figure until a longer run
settles it.

Tail-mode entries
~~~~~~~~~~~~~~~~~

The T, S and FORKS of the configured code set come from ``make tailcap`` (L =
8, fast-node mode, whole-leaf rule, four processes). A greedy search proposes
states on one frame set, and a confirmation stage keeps, per code, the best
state that also holds the loss target on a second frame set. The crossing
loss of the confirmed entries is then measured as the specification states
it, and two entries were stepped back there (``make fer``, see below).

We judge the loss on paired frames. Tail off and tail on decode the same
frames, and we count the frames that only tail mode loses (b) and those that
only tail off loses (c). Frames that both lose do not enter the test.

* The operating point is the Es/N0, on a 0.05 dB grid, where the fixed-point
  tail-off FER crosses 1e-2, interpolated from 4,000-frame runs.
* The allowed excess of a code is FER(Es/N0 - 0.1 dB) - FER(Es/N0) of tail
  off, measured on the frames of the trials. A seed gives the same payloads
  and noise shape at every Es/N0, so this difference carries little noise.
* A state passes when the upper one-sided 95% bound of (b - c) / n over n
  frames is at most the allowed excess. The bound is the normal approximation
  of the paired difference, ``((b - c) + 1.645 sqrt(b + c - (b - c)^2 / n)) / n``.

The search is the greedy Algorithm 2 of the tailored CA-SCL paper (section 4),
run with seed 7 and 30,000 frames per trial:

* T grows one leaf of the tail-off schedule at a time, and frozen indices and
  Rate-0 leaves join the tail with the next step;
* a failing step is retried with the first decided index of its leaf in S,
  which keeps that leaf in list mode with at most C fork steps;
* the search ends when the retry fails too or S already holds eight entries;
* it runs once with C = 1 and once with C = 2, and every trial of a code
  decodes the same frames.

The search took 40 minutes (2,383 s). Because it accepts a step as soon as
the bound on its own frames is below the allowed excess, its last states sit
at the edge of the target, and on other frames they land on either side.

The confirmation (``tailsearch.py --confirm 7``) therefore takes, per code,
every state that either search accepted, orders them by decode cycles with
d-lite tail leaves (the RTL's timing), and checks them in that order on a
second frame set (seed 3, 60,000 frames, operating point and allowed excess
found again on those frames). The first state that passes is kept. States
that give the same leaf schedule are checked once. The trails are read from
the search log, and the stage does not rerun the search. It took 6 minutes
(378 s).

Confirmed table (``make tailcap``, seed 3, 60,000 frames, savings from the
sequencer replay with d-lite tail leaves):

============ ======== ======= == ======================= ===== ====== ======= ============== ======
Code (A/E)   Es/N0    Allowed T  S                       FORKS b/c    Bound   Cycles         Saving
                      excess
============ ======== ======= == ======================= ===== ====== ======= ============== ======
DL 40/108    0.05 dB  0.00312 60 69, 73, 81              2     131/19 0.00220 287 to 209     27.2%
DL 40/216    -3.85 dB 0.00370 44 213, 217, 227, 232, 240 1     121/10 0.00216 349 to 276     20.9%
DL 40/432    -7.25 dB 0.00312 44 469, 473, 483, 485, 496 1     121/10 0.00216 445 to 372     16.4%
DL 60/864    -9.10 dB 0.00433 40 472, 482, 484, 488      1     204/16 0.00354 551 to 475     13.8%
UL 16/216    -8.85 dB 0.00265 12 245                     1     135/13 0.00237 258 to 222     14.0%
UL 64/256    -4.00 dB 0.00333 30 226, 228, 232           1     179/12 0.00316 438 to 382     12.8%
UL 100/576   -6.05 dB 0.00417 0  none                    0     0/0    0       571 to 571     0.0%
UL 200/1024  -6.00 dB 0.00617 62 962, 964                1     341/8  0.00606 1,170 to 1,080 7.7%
Mean                                                                                         14.1%
============ ======== ======= == ======================= ===== ====== ======= ============== ======

Every code holds the bound on these frames, and the mean saving of this
table is 14.1%.
Five codes keep the search's best state. Three were stepped back:

* DL 60/864: T = 52 with six S entries (281/21, bound 0.00481) and T = 44
  with four (280/20, 0.00481) failed, and T = 40 with S = 472, 482, 484, 488
  passed.
* UL 16/216: T = 36 with six S entries and C = 2 failed (176/22, 0.00295),
  and T = 12 with S = 245 passed.
* UL 100/576: all four tail states failed, from 276/13 (bound 0.00485) at
  T = 48 to 54 with C = 2 down to 254/11 (0.00450) at T = 32, so the code
  keeps tail mode off. Its first tail step already takes a 32-bit leaf.

UL 64/256 and UL 200/1024 pass with little margin (0.00316 against 0.00333,
and 0.00606 against 0.00617). The seed 3 frames also chose among the states,
and their first 40,000 are the frames of the earlier check below, so the
table was checked once more on frames that took no part in the choice (seed
11, 60,000 frames, ``make tailcap``, 359 s):

============ ======== ======= ====== ======= ======
Code (A/E)   Es/N0    Allowed b/c    Bound   Result
                      excess
============ ======== ======= ====== ======= ======
DL 40/108    0.05 dB  0.00380 138/21 0.00230 pass
DL 40/216    -3.85 dB 0.00345 94/11  0.00166 pass
DL 40/432    -7.20 dB 0.00317 115/9  0.00207 pass
DL 60/864    -9.20 dB 0.00545 226/21 0.00385 pass
UL 16/216    -8.70 dB 0.00215 123/12 0.00217 fail
UL 64/256    -4.15 dB 0.00473 208/20 0.00355 pass
UL 100/576   -6.05 dB 0.00505 0/0    0       pass
UL 200/1024  -6.00 dB 0.00593 340/10 0.00601 fail
============ ======== ======= ====== ======= ======

UL 16/216 and UL 200/1024 fail by about 1% of the allowed excess, and their
point estimates of the excess (0.00185 and 0.00550) are below it. One check
of a state at the edge of the target passes or fails by chance, so the
confirmation lowers the failures but does not remove them. Holding the bound
on any frame set needs a margin in the acceptance rule, and such a margin
costs saving on the codes that sit at the edge. In the order of the confirmation,
the next state of UL 16/216 is T = 20 with S = 237, 243, 245 and FORKS of 2
(14.0%), and that of UL 200/1024 is T = 60 with S = 964 and FORKS of 1
(7.4%).

Crossing loss
~~~~~~~~~~~~~

The specification measures the loss as the Es/N0 at which the FER crosses
1e-2 with tail mode on, minus the Es/N0 of the crossing with tail mode off.
The paired test above looks at one Es/N0 only, and it is optimistic where the
tail-on curve is flatter than the tail-off curve. The confirmed entry of
UL 200/1024 held the paired bound, but lost 0.16 dB on the RTL
(``make fer-rtl``). We therefore measure the crossing loss of every entry in
the model (``tailsearch.py --crossing``, ``make fer``):

* Both curves are measured on a 0.25 dB grid around the operating point.
  Every grid point has frames of its own, and tail off and every tail state
  decode the same frames there.
* Seeds 1 and 2 each give 20,000 frames per point. A curve grows until the
  FER of each seed, and of the 40,000 frames together, lies on both sides of
  1e-2.
* The crossing is interpolated linearly in log FER between the two points
  around it, as ``make fer-rtl`` does.
* A state passes when its loss is at most 0.1 dB on each seed alone, so a
  single seed that happens to land just under the limit cannot carry it.
* A code that fails steps back along the states that its seed 7 search
  accepted, in the order of the confirmation (fewest decode cycles first),
  on the same frames, and keeps the first that passes. The trails are read
  from ``build/tailcap``, and the search is not rerun.

Crossing loss of the configured table (``make fer``, savings from the
sequencer replay with d-lite tail leaves):

=========== == ================================= ===== ======== ======== ======== ======== ======
Code (A/E)  T  S                                 FORKS Tail off Seed 1   Seed 2   Both     Saving
=========== == ================================= ===== ======== ======== ======== ======== ======
DL 40/108   60 69, 73, 81                        2     0.05 dB  0.066 dB 0.075 dB 0.070 dB 27.2%
DL 40/216   44 213, 217, 227, 232, 240           1     -3.89 dB 0.055 dB 0.053 dB 0.054 dB 20.9%
DL 40/432   44 469, 473, 483, 485, 496           1     -7.25 dB 0.079 dB 0.061 dB 0.071 dB 16.4%
DL 60/864   52 461, 467, 469, 472, 482, 484, 488 2     -9.09 dB 0.098 dB 0.088 dB 0.097 dB 12.7%
UL 16/216   12 245                               1     -8.77 dB 0.083 dB 0.075 dB 0.082 dB 14.0%
UL 64/256   30 226, 228, 232                     1     -4.04 dB 0.076 dB 0.071 dB 0.073 dB 12.8%
UL 100/576  0  none                              0     -6.04 dB 0        0        0        0.0%
UL 200/1024 48 none                              1     -5.99 dB 0.057 dB 0.051 dB 0.053 dB 4.4%
Mean                                                                                       13.5%
=========== == ================================= ===== ======== ======== ======== ======== ======

Two codes were stepped back:

* UL 200/1024: the confirmed entry (T = 62, S = 962, 964, FORKS of 1) lost
  0.135 and 0.128 dB. T = 60 and 62 with FORKS of 1 or 2 and T = 56 without
  S lost 0.12 to 0.13 dB, and T = 48 without S passed with 0.057 and
  0.051 dB. The first tail leaf past T = 48 costs most of the loss. On the
  RTL the new entry loses 0.06 dB (``make fer-rtl``, 4,000 frames per point).
* DL 60/864: the confirmed entry (T = 40, S = 472, 482, 484, 488) lost 0.101
  and 0.090 dB, and the next state, T = 52 with seven S entries and FORKS
  of 2, passed with 0.098 and 0.088 dB. Because that is close to the limit,
  it was measured again on seeds 3 and 4 (20,000 frames each,
  ``tailsearch.py --crossing --codes 3 --seeds 3 4``), where it lost 0.077
  and 0.090 dB.

The other six entries are kept, and the mean saving falls from 14.1% to
13.5%. Both entries that were stepped back had passed the paired test.
DL 60/864 sits at the limit on either test, and its entry has the least
margin of the set.

Earlier tables
~~~~~~~~~~~~~~

These runs are kept as the record of how the table was reached. Their
savings are priced as stated, and none of their tables is current.

* The first search (``make tailsearch``, seed 7, 30,000 frames, no cap,
  architecture pricing) compared the whole-leaf rule with a split-for-S rule,
  which decodes an S index alone and cuts the rest of its leaf into tail
  leaves. On a second frame set (seed 1, 60,000 frames) five of its entries
  failed, and each was stepped back to the next state that the search had
  accepted. The whole-leaf table then saved 6.0% and the
  split-for-S table 5.8%. Split for S pays for every split leaf with internal
  steps and short leaves, so the whole-leaf rule was kept.
* The table that the specification listed before the cap saved 7.7% on the
  RTL with FORKS of 0 and failed the paired check on DL 40/216, DL 60/864
  and UL 100/576 (seed 3, 40,000 frames).
* The greedy search with the cap (the search above) was first checked
  without a confirmation stage, on seed 3 with 40,000 frames. Its table,
  predicted to save 15.7%, failed on DL 60/864, UL 16/216, UL 64/256,
  UL 100/576 and UL 200/1024, with bounds 1% to 26% above the allowed
  excess.

The cap itself costs almost no frames. At the T and S of the pre-cap table,
the frame errors with tail mode change by at most two in 40,000 between
C = 0 and C = 1 on each code, so the losses above come from the tail leaves
and not from the cap.

PBCH combining
~~~~~~~~~~~~~~

``make fer-pbch`` (also run by ``make fer``) measures the PBCH of the
specification on BPSK over AWGN with L_max 8, a random cell ID, MIB, last
three bits and true t0 per frame, and only the true t0 enabled, 4,000 frames
per point on seed 1. Each frame is combined twice. The floating-point
reference sums the flipped LLRs ``2y/sigma^2`` per codeword position and
decodes the sum with the floating-point CA-SCL at L = 8. The fixed point
quantizes every burst as ``round(4 * 2^s * llr)`` to 8 bits, where s is the
combine shift of the burst count, and runs ``combine`` and the fixed-point
decoder in fast-node mode. Scaling each burst by ``2^s`` puts the combined
LLR at the input step of 4 of ``make fer``. A frame is correct when its job
would complete with OK, the right payload and the right t0. Es/N0 is that of
each burst, and with one strong and three weak bursts it is that of the weak
ones, with the first burst 6 dB stronger.

=================== ================= ======================== ======================== =======
Bursts              OFFSET            Float, Es/N0 at FER 1e-2 Fixed, Es/N0 at FER 1e-2 Loss
=================== ================= ======================== ======================== =======
1                   0                 -10.97 dB                -10.75 dB                0.22 dB
2, equal            0, 8              -13.94 dB                -13.88 dB                0.06 dB
4, equal            0, 4, 8, 12       -17.02 dB                -16.88 dB                0.14 dB
8, equal            0, 2, ..., 14     -20.02 dB                -19.91 dB                0.10 dB
1 strong, 3 weak    0, 4, 8, 12       -19.38 dB                -19.30 dB                0.08 dB
=================== ================= ======================== ======================== =======

The losses at 4 and 8 bursts and with one strong burst are within the
specification's 0.25 dB, so the combine shift stays as specified. It was
chosen before the run: a shift of ``ceil(log2(n) / 2)`` keeps the noise of
each input LLR between 3.6 and 5.1 input steps at the operating point of n
bursts, as for one burst, and no other rule was measured. A single burst
involves no combining, and its 0.22 dB is the loss of the 6-bit min-sum
decoder at this rate of 56/864. Each crossing rests on about 40 frame errors,
so it is uncertain by several hundredths of a decibel.

For the false alarms every burst carries noise only, at the noise of the
fixed-point crossing of its burst count, with all 16 hypotheses enabled and
5,000 frames per row (seeds 1901, 1902, 1904 and 1908). The input step is the nominal one
of the table above and a quarter and a sixteenth of it, where most combined
LLRs are 0. A false alarm is a job that would complete with OK. The same
decodes are also judged without the all-zero rule:

====== ============ ============== ============== ============ =============
Bursts Input step   Groups decoded LLRs at 0      False alarms Without rule
====== ============ ============== ============== ============ =============
1      4, 1, 0.25   5,000          10%, 37%, 98%  0, 0, 0      0, 0, 8
2      8, 2, 0.5    15,000         9%, 33%, 88%   0, 0, 0      0, 1, 1,071
4      8, 2, 0.5    20,000         11%, 40%, 97%  0, 0, 0      0, 0, 3,124
8      16, 4, 1     40,000         10%, 35%, 89%  0, 0, 0      0, 0, 54
====== ============ ============== ============== ============ =============

No job passed with the rule. None in 5,000 bounds a rate below 6e-4 at 95%
confidence, and a 24-bit CRC over at most 16 groups of 8 paths predicts about
1e-5 or less. Without the rule, noise scaled to mostly zeros passed on up to
62% of the jobs, so the all-zero rule is what stops them.

Early-termination entries
~~~~~~~~~~~~~~~~~~~~~~~~~

``etsearch.py`` (``make etsearch``) finds P and THETA for the downlink codes
of the configured set, as ``tailsearch.py`` finds T and S. It decodes
without tail mode unless ``--tail`` is given, which applies each code's
configured tail entry.

* The operating point is the Es/N0 on a 0.05 dB grid where the FER without
  early termination crosses 1e-2, found as for the tail entries.
* Real frames are the DCI frames of ``make fer``. Noise-only frames carry the
  noise of the real frames at the operating point, with no codeword under it,
  and the same LLR scaling (``round(4 llr)``, saturated to 6 bits).
* Every frame is decoded once with the check off, keeping the accumulator
  after every leaf. Because the accumulator never falls, the stop of any P
  and THETA is the first list leaf that starts at P or later and ends with
  the accumulator above THETA, so no frame is decoded again. ``test_early_term.py`` checks these
  stops and their cycles against the decoder and the job model.
* A state loses the real frames that it stops and that decode correctly
  without it (b), and it saves no frame that was lost, so c of the paired
  test is 0. It passes when the bound of the tail-entry search,
  ``(b + 1.645 sqrt(b - b^2 / n)) / n``, is at most the allowed excess,
  FER(Es/N0 - 0.1 dB) - FER(Es/N0) without early termination.
* For every P that starts a list leaf, a bisection finds the lowest THETA
  that passes, because a higher THETA stops a subset of the frames. The states
  that save cycles are ranked by the mean decode cycles of the noise-only
  frames, fewest first and the larger P first on a tie.
* The confirmation checks the states in that order on frames of another seed
  and keeps the first that passes, or leaves the code off.
* The report gives the mean cycles per candidate of a blind search of 44
  candidates with ``--real`` real DCIs (1 by default), with and without early
  termination, each with the 7 cycles of the decoder's start and end. It
  assumes that the next candidate is loaded and built by the time a stopped
  one ends.

The full search (``make etsearch``, 30,000 real and 10,000 noise-only
frames per code on seed 7, confirmed on 60,000 real frames of seed 3, tail
mode off) took about 15 minutes on two workers of a loaded machine. Only
DL 40/216 kept a state, P = 212 and THETA = 236, which stops 0.2% of the
noise-only candidates. DL 40/108 found no state that saves cycles, and
DL 40/432 and DL 60/864 stepped back through every state (29 and 36) without
one passing the confirmation. At the Es/N0 of FER 1e-2 the noise-only
candidates gather about as much metric as the real ones (for DL 40/432 at
-7.25 dB, a median of 351 for real and 411 for noise-only frames in a probe
of 400), so a threshold that spares the real DCIs stops almost no noise.

Mean cycles per candidate of a blind search of 44 candidates with one real
DCI, each with the 7 cycles of start and end:

========== ======== ===== ===== ============= ============= =======
Code       Es/N0    P     THETA Without       With          Saving
========== ======== ===== ===== ============= ============= =======
DL 40/108  0.05 dB  0     0     294.0         294.0         0.0%
DL 40/216  -3.90 dB 212   236   356.0         355.8         0.0%
DL 40/432  -7.20 dB 0     0     452.0         452.0         0.0%
DL 60/864  -9.05 dB 0     0     558.0         558.0         0.0%
========== ======== ===== ===== ============= ============= =======

The specification and ``code_set.py`` keep THETA at 0 for every code,
because the one state kept saves next to nothing and its crossing loss has
not been measured.

The paired test judges the loss at the operating point only, which was
optimistic for some tail entries (see Crossing loss). The entries that a full
search keeps therefore need their crossing loss measured as well before they
go into the specification.
