Reference model
===============

The reference model is a bit-accurate NumPy model of the decoder, the encoder
and the job-level behaviour seen at the ports. It is written from the interface
specification and TS 38.212, and it produces the expected values of every
testbench case. py3gpp checks its CRC, encoder and rate matching where py3gpp
implements them. The model lives in ``dv/model``.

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
``cfec_model/job.py``       job-level result: status, path, metric, RNTI fields, payload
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

Three invariants are asserted inside the decoder while it runs (``check``
on, which is the default except in the frame-error runs):

* every survivor set equals the one obtained by counting pairwise wins in the
  (metric, candidate index) order, the way the sorter ranks candidates;
* no live metric is negative or above 1,023 after normalization;
* the polar transform of each live path's u bits equals its root partial sums.

Where the specification leaves an order free, the model adds repeated LLRs in
arrival order, so on the uplink the order is that of the channel-interleaved
stream.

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
``python3 dv/model/fer.py``                     frame-error rates, fixed point and float
``python3 dv/model/tailsearch.py``              greedy T and S search on the code set
=============================================== ==========================================

The generator takes ``--case NAME`` (repeatable), ``--seed`` and ``--job J``.
``--leaves single`` writes the expected values of single-bit mode instead of
fast-node mode. The default seed of each case is fixed, so the files are
reproducible. The case files are generated and not committed.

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

Tail mode (``make tailsearch``, seed 7, 4,000 frames per
trial at the Es/N0 where the tail-off FER first exceeds 3e-2 on a 0.25 dB
grid, frame errors counted as similar up to 15% plus 2 above tail off).
The search steps T one information index at a time, and it stops when adding
the newly entered index to S does not bring the errors back or S is full.
The cycle saving comes from ``make budget``, whose tail table holds these
entries, and the FER loss from the tail-mode run of ``make fer``:

============ ==== ================== =============== ======== ============
Code (A/E)   T    S                  Decode cycles   Saving   Loss at 1e-2
============ ==== ================== =============== ======== ============
DL 40/432    32   483, 496           628 to 595      5.3%     0.09 dB
UL 200/1024  64   962, 964, 968      1,627 to 1,558  4.2%     0.07 dB
DL 20/216    32   230, 233, 234, 241 389 to 397      -2.1%    not measured
UL 64/256    32   226, 228, 232      622 to 588      5.5%     not measured
============ ==== ================== =============== ======== ============

The average saving over this code set is 3.2%, short of the 10% target. An
S index inside a fast leaf splits that leaf, which is why the third code
takes more cycles with tail mode than without.
