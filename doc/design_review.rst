Design review
=============

Each row below is a fault in the plan shown with a concrete case, worked
from the requirements and the plan alone, with the fix that the architecture
now carries and the test or run that covers it. A second reading of the plan
added rows S1 and S2. The change of the tail rule from splitting fast nodes
to the whole-leaf rule was read against the requirements in the same way,
which added rows T1 to T7, and the rework of the tail path (eight S entries,
the fork cap and the one-cycle tail leaf) added rows T8 to T14. Rows B1 to B5
come from a reading of the bit-flip retry plan and rows B6 to B11 from a
second reading of its specification, each against the requirements alone.
Rows P1 to P5 and E1 come from a reading of the PBCH soft-combining plan and
of the closing paragraph of the early-termination plan. PBCH soft combining
is not built in the RTL yet, so its top-level tests below are planned.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - Blind candidates C1, C2, C3 of different A and E: C3's context is
       built into the one C1's decision still reads, and C2's decode resets
       the metrics and row pointers that C1's decision uses.
     - high
     - Three decoder code contexts, each released by the decision unit.
       Metrics, live flags and row pointers are captured per decision slot
       at decode end.
     - ``top_blind_mixed_codes`` (candidates of different A and E, two
       paths of one candidate passing on different RNTIs),
       ``top_back_to_back``, ``top_random``.
   * - R2
     - DCI K = 64: indices 508 to 511 are information bits inside a Rate-1 or
       SPC leaf, whose decisions are codeword bits, not u bits.
     - high
     - Per-path polar transform of each fast leaf before the decision memory
       and the PC registers.
     - ``top_fast_r2_dci`` and ``top_fast_r2_uci`` (the chosen path has such
       a leaf), ``unit_decmem``. The re-encoding assertion of ``cfec_psum``
       runs in every test of the core.
   * - R3
     - Entry 7 decodes while entry 8 has an LLR read error or entry 9 a
       descriptor read error, and their records overtake entry 7's.
     - medium
     - A job that fails early travels down the pipeline as an empty job.
     - ``top_bus_errors``, ``top_stream_faults``, ``unit_jobq``.
   * - R4
     - UCI A = 16, E = 216 in tail mode: the weight-matched PC bit lies in
       the tail and a wrong path passes CRC6.
     - medium
     - PC leaves take the PC register's value in every mode, and the
       decision unit reruns the PC register on every path.
     - ``top_tail_pc_uplink`` (PC bits in the tail, noise-only frames whose
       wrong payload passes CRC6), ``unit_core_tail_l8``, ``unit_decision``
       (PC violation).
   * - R5
     - One 256-bit macro per path bank returns 32 LLRs, but a step needs 64.
     - medium
     - Two macros per path bank, one per half of the vector, with reads and
       writes alternating between two macro stages.
     - ``unit_array``, and the latency of both target codes
       (``top_latency_dci``, ``top_latency_uci``).
   * - R6
     - Stream jobs 5 and 6: descriptor 5's fetch fails, so job 6 takes frame
       5 and every later job the previous frame.
     - high
     - Every beat carries the job's stream tag on TID, with the
       tag-difference rule, framing checks and a stream timeout.
     - ``top_stream_faults``, ``unit_ingress``.
   * - R7
     - Completion ring of 8: a record write returns SLVERR, the ring
       advances, and software reads a stale record as new.
     - high
     - Phase bit in every record. A record write error halts the ring with
       the record latched, and ERR_ACK retries it.
     - ``top_completion_error`` (first lap and after a wrap), ``unit_jobq``.
   * - R8
     - UCI A = 361, E = 1,089: block 2 gets 545 LLRs, N is computed from the
       job's E, and odd A has no filler.
     - high
     - E_r = floor(E/2) per block, N, K and mode from K_r and E_r, filler zero
       at the head of block 1.
     - ``top_seg_sizes`` (odd and even A, odd E, the thresholds, A = 1,706),
       ``top_enc_loop`` (segmented jobs through the encoder and back),
       ``unit_jobq``, ``make model`` (``test_units.py``,
       ``test_loop.py``).
   * - R9
     - Tail mode with whole-leaf rules saves about 7.7%, under the 10% target.
     - high
     - Splitting fast nodes that cross N - T or hold an S index was tried in
       the model and saved less than the whole-leaf rule, because the extra
       internal nodes cost more than the forks that the tail removes. The
       whole-leaf rule is built, and the tail-path rework of rows T8 to T14
       (eight S entries, the fork cap, one-cycle tail leaves) raises the
       saving to 13.5% on the configured code set.
     - ``make tailsearch`` (both rules), ``make budget``,
       ``top_tail_saving``.
   * - R10
     - The DCI latency omits combine steps, least-reliable searches and the
       construction tail.
     - medium
     - Construction starts at dispatch and the sequencer starts on the first
       leaf; budget rows added.
     - ``top_latency_dci`` and ``top_latency_uci`` (543 and 1,392 cycles at
       L = 8), ``top_latency_queued_dci`` and ``top_latency_queued_uci``.
   * - R11
     - A 9-layer sorting network in three stages needs about 3.15 ns per
       stage.
     - medium
     - Pruned radix-2L selection in two stages.
     - ``unit_sorter``, ``make formal`` (L = 4). The sorter alone at L = 8
       meets 3,125 ps with 1,118 ps of slack (``make synth-units``).
   * - R12
     - Decision memory in fakeregfile_64x64 stays in flops, and open-row
       copies compete with the decision unit's read port.
     - medium
     - Eight fakeregfile_128x64, open rows in flops, completed rows shared
       by pointer, read port for the decision unit alone.
     - ``top_seg_completion_pause`` (segmented jobs held while the
       write-back pauses), ``top_back_to_back``, ``unit_core``, and the macro
       report of ``make synth``.
   * - R13
     - A segmented UCI takes both buffer halves, so the next job cannot load
       during its decode.
     - medium
     - Buffer halves belong to code blocks.
     - ``top_seg_load_overlap`` (the next job loads while a segmented job
       decodes), ``unit_ingress``, ``unit_jobq``.
   * - S1
     - Stream jobs with tags 1 to 4, and frame 1 is lost: frame 2 is drained
       against job 1, job 2 then finds its frame gone, and no later stream job
       ever finds its frame.
     - high
     - Stream tags run in ring order modulo 256. A frame ahead of the waiting
       job completes that job with MISSING_FRAME and is kept for the next
       stream job, and only a frame behind it is drained.
     - ``top_stream_faults`` (a lost frame completes only its own job with
       MISSING_FRAME), ``unit_ingress``.
   * - S2
     - The LLR read of blind candidate 10 of 64 fails. Read as a job error,
       entries 10 to 63 stay unwritten and software may take stale entries
       of a reused buffer as new.
     - medium
     - An error affects only its candidate's entry. After a table read error
       every candidate not read gets a TABLE_ERR entry. The completion
       reports CAND_ERR.
     - ``top_blind_llr_error`` and ``top_blind_llr_error_decerr``
       (candidate 10 of 64), ``top_blind_table_error``, ``unit_blind``.
   * - T1
     - A stream job on tail entry 2 waits for its frame while software
       rewrites the entry, and a 64-candidate blind search sees a rewrite
       after candidate 10. The entry was read when construction started,
       which no port shows, so candidates of one descriptor mixed entries,
       and a read between the three register writes gave an unprogrammed
       entry.
     - medium
     - The whole entry is copied in one cycle when the descriptor's fetch
       completes, as CONS passes it, and carried with the job, its
       candidates and its code blocks. Software must not rewrite an entry
       that a posted descriptor not yet passed by CONS names.
     - ``unit_jobq`` and ``unit_blind`` (rewrites between the beats, at the
       fetch edge and after it), assertion ``a_tail_copy``.
   * - T2
     - A blind search over aggregation levels 2, 4 and 8 with one TAIL_IDX
       puts leaves of the other codes in the tail that their own entries keep
       in list mode.
     - medium
     - Stated: one entry serves every candidate, and the loss bound holds
       only for candidates of the entry's own code. Software splits such
       searches by code. The candidate table keeps its format.
     - Interface specification, "Tail mode"; ``top_tail_blind`` (one blind
       descriptor on one entry with candidates of five codes, every entry
       against the model).
   * - T3
     - T = 200 on an N = 128 candidate: N - T is negative, and the rule did
       not say what follows.
     - medium
     - N - T is taken as 0, so T of N or more puts every leaf without an S
       index in tail mode.
     - Interface specification, ``unit_core_tail_l8`` (random T, T = N and
       the largest T).
   * - T4
     - "10% on average" can be the mean of per-code savings or the saving of
       summed cycles, which differ by as much as the margin between the two
       rules.
     - medium
     - The saving of the set is the mean of the per-code savings, and decode
       cycles do not depend on the LLRs.
     - Interface specification, "Measurement"; ``top_tail_saving`` (mean of
       the per-code savings), ``make budget``.
   * - T5
     - CYCLES started at "the first step", and a step is also a fork step.
     - low
     - CYCLES runs from the first F or G step of a code block.
     - Interface specification, "Measurement"; ``unit_core_tail_l8`` (decode
       cycles against the model's count), ``top_tail_saving`` and
       ``make budget`` (the same CYCLES from the RTL and the model's replay).
   * - T6
     - With TAIL = 0, a write to TAIL_T(0) read back was unspecified.
     - low
     - The registers stay mapped, read back and have no effect.
     - Interface specification, "Parameters"; ``top_no_tail_tail_registers``.
   * - T7
     - S on a frozen bit, S of N or more, S below N - T, and T = 0 with S set
       were left to guesswork.
     - low
     - Each is stated in one sentence.
     - Interface specification, "Tail mode"; ``unit_core_tail_l8``.
   * - T8
     - The change was put forward with a cycle figure of the old rule only.
       An S index added to an 8-bit Rate-1 tail leaf at FORKS = 2 turns a
       one-cycle leaf into a 12-cycle one, and capping the least reliable
       leaves may cost frames.
     - high
     - The model prices every variant with the cycle replay and judges its
       loss on paired frames before the rule is kept. The configured code
       set carries T, S and FORKS from that search.
     - ``make budget``, ``make tailcap`` (search and confirmation on
       independent frames), ``top_tail_saving``.
   * - T9
     - FORKS = 0 with an S leaf in the tail: a fork counter loaded with
       min(FORKS, f) gives a Rate-1 leaf no fork step, and so would every
       unmarked leaf if the mark were a cap of 0.
     - medium
     - The read port marks a capped leaf only when FORKS is neither 0 nor
       L - 1 or more. An unmarked leaf loads today's fork count.
     - ``unit_core_tail_l8`` (FORKS 0, 1, 2, 3, 7 and 15), ``top_tail_forks``.
   * - T10
     - A tail information bit at index 415 issued at cycle t, followed by
       the combine over 414 and 415 at t + 1: the combine needs the decided
       bit before anything carries it there.
     - medium
     - The sign decisions are formed from the captured leaf vector in the
       issue cycle and registered into the update bundle, which the next step
       reads as after a list leaf. An assertion checks the partial sums of
       every tail leaf against its decisions.
     - ``unit_core_tail_l8`` (tail information bit and Rate-1 leaf before a G
       step and a combine), the partial-sum assertion.
   * - T11
     - A fetch that lands between the writes of TAIL_T and TAIL_S01 copies a
       new T with old S indices.
     - medium
     - Stated: software must not rewrite an entry that a posted descriptor
       names until CONS has passed it. All five registers are copied in one
       cycle.
     - Interface specification, "Tail mode"; ``top_tail_rewrite``.
   * - T12
     - Nothing chose FORKS, so its frame-error cost went unmeasured.
     - medium
     - The search picks T, S and FORKS per code under the paired-frame bound,
       and every entry is confirmed on an independent frame set.
     - ``make tailcap``.
   * - T13
     - A driver built for the 16-byte stride writes entry 1's T at 0x310,
       which is now TAIL_S67(0).
     - low
     - The C header's offsets change with the map, and the register test
       checks the header against the block. 0x400 to 0x4FF was unmapped
       before, so no register moved there.
     - ``top_software_header``, ``top_registers``.
   * - T14
     - A three-bit FORKS cannot express a cap of up to 15 for a later list
       size of 16.
     - low
     - FORKS is four bits, [15:12].
     - Interface specification, "Register map"; ``top_tail_registers`` (every
       bit alone), ``top_software_header``.

Reading of the RTL
------------------

Before the release the RTL of the job queues, the DMA, the interrupt unit
and the registers was read against the interface specification, with each
suspected fault worked through cycle by cycle. The rows below are the faults
that this showed, each confirmed in simulation before the fix. Rows F6 and
F7 come from a later reading of the encoder's rate matching and of the
uplink decision in the same way.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - F1
     - A decode ring with two descriptor reads in flight is disabled and
       moved with BASE_LO and BASE_HI. The one-bit read epoch flips twice,
       so the old reads return with a matching epoch and move CONS of the
       new ring to 2 while PROD is 0.
     - high
     - A count of reads in flight per ring, and of those issued before the
       last clear. A stale return moves neither CONS nor the read position,
       and its descriptor completes as one of the old ring.
     - ``unit_jobq_cases``, ``top_ring_move_*`` (one, two and three setup
       writes on every request ring).
   * - F2
     - LLR_SCALE is rewritten while a decode job waits for the decoder. The
       offered job's factor and shift change while valid is high and ready
       low.
     - medium
     - LLR_SCALE is copied with the descriptor when CONS moves past it, as
       the tail entry is, and the offered job holds still.
     - ``unit_jobq_cases``, ``top_scale_rewrite``.
   * - F3
     - A record write fails and halts the completion ring. Software clears
       the ring and sets CPL_EN without ERR_ACK, as the specification
       allows. The ring stays halted.
     - high
     - A clear leaves the halt as ERR_ACK does, and the record is written
       again into slot 0 with PHASE 1.
     - ``unit_jobq``, ``unit_jobq_cases``, ``top_cpl_clear_halted*``.
   * - F4
     - CPL_EN is cleared while a payload waits in the write-back stage under
       W back-pressure. Its write still starts, after the clear.
     - low
     - The start of a payload write waits for CPL_EN. A write already
       started goes out in full, which the specification now states.
     - ``unit_jobq_cases``, ``top_payload_pause``,
       ``top_payload_pause_split``.
   * - F5
     - From reset, ``o_axi_wlast`` is read from unreset queue storage and is
       unknown while WVALID is low.
     - low
     - WLAST is gated with WVALID.
     - ``top_reset_from_x``, ``gls_top_reset_from_x``.
   * - F6
     - An uplink encode of A = 1,013, E = 2,049 asks the write channel for
       257 bytes, two bursts of 16 and 1 beats. Its two blocks of 1,024 bits
       fill exactly 16 beats, so the beat of the trailing bit is never formed,
       the job never completes, and every later write of the block waits
       behind the missing W beat.
     - high
     - The rate matcher flushes one more beat for a segmented job of odd E
       when the blocks end on a beat boundary, so the beats always cover
       ceil(E/8) bytes.
     - ``unit_encoder_odd_tail``, ``top_enc_trailing_beat``.
   * - F7
     - An uplink decode of A = 18, E = 55 (parity-check bits at u indices 42,
       44 and 49) on a clean channel. The decision's class parities took in
       the parity-check bit at 44, so the bit at 49 was checked against the
       information bits of its class since 44 only, and every payload with
       a_2 xor a_5 = 1 came back CRC_FAIL.
     - high
     - Only information bits feed the class parities of the decision, as in
       the decoder and the encoder.
     - ``unit_decision_pc``, ``unit_decision_pc_l8``,
       ``top_pc_same_class``.
   * - B1
     - A DCI with RETRIES = 2 that fails every attempt completes near 1,540
       cycles after its last LLR (about 4,550 at RETRIES = 8), and a job with
       RETRIES = 0 queued behind it waits as long, although the plan claimed
       no change for jobs without retries.
     - high
     - The latency limits apply with RETRIES = 0. The specification states
       the retry cost of both target codes and the bound for jobs queued
       behind a retried job.
     - ``top_latency_dci`` and ``top_latency_uci`` unchanged,
       ``top_retry_latency_dci`` and ``top_retry_latency_uci`` (a job failing
       with RETRIES = 8 and the job behind it, against the stated bounds).
   * - B2
     - In the build without tail mode the tail-entry copy reads 0, so a
       threshold kept in the tail entry would stop every blind candidate at
       its first penalty.
     - high
     - The retry logic keeps no field in the tail entry. Early termination
       keeps P and THETA outside the tail-mode blocks, THETA = 0 turns it
       off, and it has a capability bit of its own (specified and modelled,
       RTL not built).
     - ``top_retry_no_tail`` and ``top_retry_no_tail_attempts`` (retries in
       the build without tail mode). For early termination the model tests
       of ``dv/model/tests/test_early_term.py`` (the model without tail mode
       and an unwritten entry, every real DCI found); the top-level test
       waits for the RTL.
   * - B3
     - A block stopped in its first attempt by another block's retry keeps the
       gaps it entered, so its restart enters them again and two list entries
       name one step. CYCLES would depend on when the stop came.
     - medium
     - A stopped block starts afresh: its flip list and cycle count are
       cleared, and the stopped cycles are not counted.
     - ``top_retry_stop`` (the next job stopped in mid-decode, from the
       decode ring, a blind descriptor, the stream and a segmented job's
       second block, bit and cycle exact to the model), the stop cases of
       ``unit_core``.
   * - B4
     - 44 blind candidates with RETRIES = 8 and one real DCI take about
       193,000 cycles against 452 a candidate, and multiply the RNTI false
       alarms ninefold.
     - medium
     - Retries apply to decode jobs only. RETRIES stays reserved in blind
       descriptors.
     - ``top_retry_param`` (a blind descriptor with RETRIES set completes with
       PARAM_ERR and reads no table), ``unit_blind_retries``,
       ``top_blind_throughput`` unchanged.
   * - B5
     - Keeping ranks L to 2L - 1 at the flipped step breaks the invariant that
       the survivors are the L smallest candidates, and the sorter proof no
       longer describes the running sorter.
     - medium
     - The sorter is unchanged. At the flipped step the candidates pass
       twice, the first pass's winners marked invalid in the second.
     - ``make formal`` (sorter proof unchanged), ``unit_sorter``, the retry
       cases of ``unit_core`` and ``top_retry_attempts``.
   * - B6
     - Decode job 5 (RETRIES = 1) fails attempt 0 while job 6, an empty
       PARAM_ERR job, waits behind it. Nothing holds job 6, so its record is
       written before job 5's retry completes, against ring order. A short
       job 6 with retries could also fail first and stop job 5's retry.
     - high
     - Decisions stay in job order: once a job is sent back, no later job
       starts its decision until that job's decision is final, so only a
       first attempt is ever stopped.
     - ``top_retry_mixed``, ``top_retry_param`` (ring order checked by the
       scoreboard), ``unit_dec_ctl``.
   * - B7
     - For the UCI a retry costs 129 decision cycles, up to 64 stop cycles
       and 7 start cycles beside D + 3, over the 160 cycles the first bound
       allowed. D was undefined for segmented jobs.
     - medium
     - The bound is stated per code (620 cycles a retry for the DCI, 1,420
       for the UCI) and as D + 3 + T + 80 with T the job's decision cycles.
     - ``top_retry_latency_dci``, ``top_retry_latency_uci``.
   * - B8
     - A segmented UCI with RETRIES = 1 that passes at once still holds both
       channel-buffer halves until its decision, so the job behind it loads
       at least 176 cycles later than with RETRIES = 0.
     - medium
     - The specification states the hold of a queued load (120 cycles for
       the DCI, 200 for the UCI).
     - ``top_retry_latency_uci``.
   * - B9
     - Software enables an RNTI entry while a retry decodes. Which decision
       start takes the table was not stated, so RNTI_IDX could not be
       predicted.
     - low
     - Each attempt's decision takes the table as it stands when that
       decision starts.
     - Stated in the specification. No test rewrites the table during a
       retry.
   * - B10
     - A payload write of a job that passed on retry 1 fails. ATTEMPT of the
       WRITE_ERR record was not stated.
     - low
     - ATTEMPT holds the passing attempt for OK and WRITE_ERR, the last
       attempt for CRC_FAIL and 0 otherwise.
     - ``unit_jobq_retries`` (ATTEMPT in OK, CRC_FAIL and WRITE_ERR records).
   * - B11
     - "Decode cycles do not depend on the LLRs" no longer holds with
       retries, and the tail saving did not fix RETRIES.
     - low
     - Decode cycles are stated per attempt and the saving at RETRIES = 0.
     - ``top_tail_saving`` unchanged.
   * - P1
     - True t0 = 4 of bursts every 20 ms: its group decodes while the next
       group loads, and an LLR read error on burst 3 of that load ended the
       job with LLR_READ_ERR before the passing decision came. At a longer
       memory latency the error came after the pass, so the status depended
       on bus latency.
     - medium
     - Outcomes settle in group order. A group whose load fails becomes an
       empty group carrying LLR_READ_ERR, nothing after it is dispatched, the
       groups before it still decide, and the first outcome in order is
       reported, with CYCLES up to that group. The burst table is read in full
       before any group is formed, so a table read error always comes first
       and completes the job with TABLE_ERR. A passing group followed by a
       table read error therefore cannot occur.
     - ``test_outcomes_in_group_order`` of ``dv/model/tests/test_pbch.py``
       (an error on the passing group, before it and after it, a table read
       error, a result write error). Planned: ``top_pbch_error_order``, a
       passing group followed by an LLR read error, and a table read error,
       each at short and long memory latency, equal to the model.
   * - P2
     - The plan bounded 16 hypotheses with 8 bursts by 16 x 500 cycles, but
       the first load, the decision and the write-back add about 570 cycles,
       and the decode cycles were guessed.
     - medium
     - The model's leaf schedule for K = 56 gives 402 decode cycles at L = 8.
       The bound is table read + first load + the sum over the groups decoded
       of max(next load, decode) + decision + write-back, with a load of
       54 b + 40 cycles for b bursts.
     - ``make model`` (the 402 cycles in ``test_pbch.py``). Planned:
       ``top_pbch_bound``, nine groups of eight bursts on noise only against
       the specification's 4,837 cycles.
   * - P3
     - 4 bursts every 20 ms with all 16 hypotheses: t0 = 0 to 3 give the same
       masks (likewise 4 to 7, 8 to 11, 12 to 15), so a miss decoded 16 times
       for 4 distinct inputs, and earlier hypotheses decoded the true word and
       discarded it.
     - medium
     - Hypotheses with equal included bursts and payload differences form a
       group, decoded once, in the order of its lowest member. A passing path
       is accepted when its decoded timing names an enabled member of its
       group, which is the t0 reported.
     - ``test_groups`` (against groups built from the encoder's codewords),
       ``test_every_t0_every_20_ms`` (each true t0 with the groups decoded),
       ``test_timing_names_an_enabled_member``. Planned: ``top_pbch_20ms`` and
       ``top_pbch_partial_group``, equal to the model with GROUPS checked.
   * - P4
     - A repeated position with a strong first burst (+25, +25, saturated to
       31) and three weak bursts (six terms of -6) gave 31 - 36 = -5 with
       running 6-bit saturation, against a true sum of +14. With 8 bursts
       software had to scale each LLR to about 2 bits.
     - medium
     - PBCH positions accumulate at 12 bits, and after the last burst a
       combine shift of 0 for one burst, 1 for two to four and 2 for five to
       eight, rounding and saturation give the 6-bit channel LLR.
     - ``test_combining_arithmetic`` (this case), ``test_strong_first_burst_and_three_weak``,
       ``make fer-pbch`` (fixed-point loss against floating-point combining of
       0.14 dB with 4 bursts, 0.10 dB with 8 and 0.08 dB with one strong
       and three weak). Planned: ``make fer-rtl`` with PBCH jobs, equal to the
       model frame for frame.
   * - P5
     - All combined LLRs 0 (erased bursts): every penalty is 0, path 0 is the
       all-zero word, and the zero-start CRC24C passes it. Its timing bits
       read 0 or 2 by the cell's Gold bit, so a hypothesis passed and a MIB of
       scrambling bits was written.
     - medium
     - A path whose 56 information bits are all zero fails.
     - ``test_all_zero_bursts_fail``, ``test_scaling_of_the_descriptor``,
       ``make fer-pbch`` (noise-only bursts at the nominal and two small
       scalings: no false alarm with the rule, up to 3,124 of 5,000 jobs
       without it). Planned: ``top_pbch_all_zero``,
       completing with CRC_FAIL.
   * - E1
     - The second early-termination point reused the rule of FER 1e-2, where
       three codes are already off, so it had no usable limit. THETA is
       absolute, so it moves with Es/N0 and LLR scaling.
     - low
     - At the second point the added missed detections cost at most 0.1 dB at
       FER 1e-3. THETA holds only at the scaling it was searched with.
     - Open: ``make etsearch`` searches at FER 1e-2 only, and the
       specification states neither the 1e-3 point nor the scaling limit of
       THETA. Planned: ``make etsearch`` reporting both points, and the RTL
       saving and ``make fer-rtl`` taking the 1e-3 values once early
       termination is built.
