Verification
============

The block is checked against one bit-accurate NumPy model, written from the
interface specification without reference to the RTL. The model writes
a case file per test (registers, descriptors, LLRs, faults and the expected
completion and payload), and the SystemVerilog testbench runs the case
through ``cfec_top`` and compares. py3gpp checks the model's CRC, encoder and
rate matching where py3gpp implements them, and sionna checks the encoder
and rate recovery of unsegmented codes outside CI (see Cross-check with
sionna). The model's floating-point CA-SCL decoder is the reference for
frame-error figures. The hardest units have benches of their own.

Every check runs in CI through ``.ci/run``, which calls ``make lint``,
``make model``, ``make test``, ``make elab``, ``make mutants``,
``make formal`` and ``make coverage`` and ends with the count of passed and
failed checks. Tests listed in ``dv/tests/known_failures.txt`` still run and
are reported as known issues. The time CI takes is given under "CI run".

Testbench
---------

The testbench is module-based SystemVerilog with tasks (``dv/tb``):

* ``cfec_tb_axil_master``: AXI4-Lite master with random gaps;
* ``cfec_tb_axi_memory``: AXI4 memory slave with random latency per
  transaction (or a fixed nominal latency for measurements), a WREADY rate
  of its own for write backpressure, SLVERR and
  DECERR injection by address range and by one-shot trigger, responses out of
  order across IDs, and protocol assertions on the master;
* ``cfec_tb_stream_source``: AXI4-Stream LLR source with random valid gaps,
  TID tags and framing faults;
* ``cfec_tb_harness``: reads a case file, builds the rings, drives the
  registers, doorbells and stream, collects completion records and compares
  them and the payloads in memory with the model's expectations. Software
  polls the completion ring, or with ``busy_registers`` reads it only after
  ``o_irq_cpl`` rises. At the end of a case the harness reads STAT_* and
  CPL_PROD only once every write of the case has had its B response. A cycle
  watchdog fails a test that runs past its cycle budget (3,000,000 cycles),
  and with ``+stall_limit`` a second one fails it when no record arrives for
  that many cycles while jobs are outstanding, and lists the jobs without a
  record.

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
               encoder and without tail mode, and a halted completion ring
               cleared without ERR_ACK
``jobq``       directed cases (``unit_jobq_cases``): descriptor reads in
               flight across one, two and three clears of their ring,
               LLR_SCALE rewrites while a job waits at the decoder and around
               the fetch edge, a halted completion ring cleared with no
               ERR_ACK and with one after the clear, and no write started
               while CPL_EN is low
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
               every N, mode and link, the tail and cap marks of random tail
               entries (0 to 8 valid S slots, unused slots, every FORKS
               class), the encoder's context port
``array``      f/g and lazy copy against an eager-copy model with random
               forks and kills
``metric``     every leaf kind and size from 1 to 64 at L = 2, 4 and 8
               against the model's own leaf code: survivor parents, codeword
               bits, live flags and metrics; the least-reliable search alone;
               repetition ties, SPC parity flips and saturated Rate-0 leaves;
               capped Rate-1 and SPC leaves with every cap from 1 to L - 2;
               the latency of every leaf against the model's
``decmem``     the polar transform of multi-bit leaves into u rows, the PC
               register over whole leaves, and the G operand of the partial
               sums, against the model's functions
``core``       decided bits, metrics and live flags of every path at decode
               end against the model's fast-node decoder at L = 2, 4 and 8,
               in list and tail mode with random tail entries (S tables of 0
               to 8, FORKS of 0, 1, 2, 3, 7 and 15), capped Rate-1 and SPC
               leaves of 2 to 64 bits, one-cycle tail leaves before G steps,
               combines, list leaves and repetition or SPC tail leaves, and
               the decode cycles of every case against the model's replay of
               the sequencer
``encoder``    every output bit against the model for random K, E, links and
               segmentation, CRC, interleaving, transform, sub-block
               interleaving and repetition against py3gpp, read and write
               errors, reset in mid-encode, and the beat count of every job;
               ``unit_encoder_odd_tail`` runs segmented uplink jobs of
               E = 1 mod 128, whose trailing bit takes a beat of its own,
               each followed by other jobs
``sorter``     selection against a plain sort, exhaustive at L = 2 and 4,
               random at L = 8
``decision``   CRC, RNTI, PC checks and selection: ties, all fail,
               unprogrammed and masked RNTIs, PC violation, empty jobs,
               two-block decisions with the filler removed, every ready and
               valid output, the retry request and the retry count low in
               reset and in the first cycle after it, and no output of a job
               cut by a reset;
               ``unit_decision_pc`` and ``unit_decision_pc_l8`` run the
               model's noiseless decodes of uplink codes with two
               parity-check bits in one class mod 5 (N = 64 and 128, both
               values of the class parity), and paths encoded with those bits
               fed into the register, which must fail;
               ``unit_decision_segmented`` and ``unit_decision_segmented_l8``
               run 19 two-block uplink jobs each from the model (A from 360
               to 1,706, E up to 8,192, odd A, failing, dead and bad best
               paths in either block)
``dma``        (also) 16 LLR bursts in flight and one beat per cycle at 150
               cycles of memory latency
============== ==============================================================

The retry parts of six benches run only in test entries of their own, so
the entries of release 1.0 keep their stimulus, their random draws and their
cycle counts with RETRIES = 0:

* ``+expect_flip``: the core bench compares the attempt and the flip list of
  every decode with the model, on the release case files
  (``unit_core_flip*``) and on the retry case files (``unit_core_retry*`` and
  ``unit_core_stop*``);
* ``+retries``: the job-queue bench gives decode descriptors RETRIES of 0 to
  15 and the decision model answers on retries (``unit_jobq_retries*``);
* ``+retries``: the decision bench runs its retry jobs after the others
  (``unit_decision_retry*``);
* ``+retries``: the blind bench gives random decode descriptors RETRIES and
  ATTEMPT, and after the random traffic it posts decode descriptors with
  RETRIES of 0 to 15 and blind descriptors and table entries with RETRIES
  set (``unit_blind_retries*``);
* ``+retries``: the register bench pulses STAT_RETRIES and STAT_RETRY_OK,
  reads them back and writes them as read-only registers
  (``unit_regs_retries*``);
* ``+stops``: the ownership bench stops the decodes of both path memories
  in mid-decode and restarts them (``unit_ownership_sva_stops*``).

Without ``+retries`` the register bench still draws its addresses as if
0x070 and 0x074 were unmapped, as release 1.0 did, and checks only the OKAY
response there. The release entries expected SLVERR at these two addresses,
which the register map of the retries now assigns to the two counters.

The simulator seeds every process of a bench from those declared before it.
A process that a bench gains for retries is therefore declared after the
stimulus, because ahead of it the process would change every draw of the
stimulus. The initial values of a module's variables count as one more
process ahead of all others, so the first variable declared with an initial
value in a bench changes every draw as well. The register bench has none and
reads ``+retries`` in its sequence.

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
unprogrammed_rnti     a CRC that matches an RNTI not programmed, and two jobs
                      sent on one RNTI whose best passing path matches
                      another (the sent RNTI in no entry, or masked off)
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
fast_*                directed fast-leaf conditions (reference model, "Directed cases")
blind_mixed_codes     candidates of different A, E and N back to back, with
                      two paths of one candidate passing on different RNTIs
blind_llr_error       the LLR read of candidate 10 of 64 fails
blind_table_error     the table read fails in mid-table, on entry 0 and on
                      the first entry of the second burst
blind_rnti            candidates on unprogrammed, disabled and masked RNTIs,
                      and two candidates that pass on an RNTI they were not
                      sent on
blind_two_pass        two candidates pass
blind_param           descriptor and entry range errors, SCALE_OVR, TAIL_EN,
                      descriptor read and result write errors
blind_interleaved     blind and decode descriptors between stream jobs
blind_random          random blind descriptors with table and LLR errors
seg_sizes             odd and even A, odd E, both thresholds, A = 1,706
seg_noisy             segmented jobs on AWGN
seg_block_fail        either block failing, and the trailing odd LLR, each
                      code beside a passing job of the same code and a job
                      with the code of one of its blocks
seg_mixed             segmented jobs between unsegmented, stream and blind
seg_back_to_back      segmented jobs only
enc_codewords         encode jobs of both links, segmented and of largest size
enc_loop              every codeword decoded again, from memory and stream
enc_errors            encode range, address, read and write errors
enc_mixed             encode, decode and blind completions interleaved
enc_trailing_beat     segmented encodes of E = 2,049 and 1,153, whose trailing
                      bit is the only bit of the last beat, each codeword
                      decoded again, with other encode and decode jobs
                      behind them
pc_same_class         noiseless UCI jobs of A = 18, E = 55, A = 12, E = 100
                      and A = 16, E = 38, whose codes have two parity-check
                      bits in one class mod 5, with both values of that
                      class's parity, and the same through the encoder and
                      back
tail_random           random codes on both links with random tail entries (T
                      up to 2,047, up to eight S in and around the tail,
                      unused S slots, FORKS mostly 0)
                      and AWGN, jobs with and without TAIL_EN interleaved
tail_pc_uplink        UCI A = 16, E = 216 with its PC bits in the tail, a PC
                      leaf held in list mode by S, and noise-only frames whose
                      wrong payload passes CRC6
tail_code_set         every code of the configured code set without and then
                      with its tail entry, back to back
tail_blind            blind descriptors with TAIL_EN and the same candidates
                      without it, between decode jobs, and one set of DCI
                      candidates on two entries with S only in S45 and S67
                      that differ in FORKS (1 and 0)
tail_reset            tail-mode jobs only, on entries with eight S and FORKS
                      of 1 to 3, for the reset test
tail_rewrite          two files with the same jobs whose tail entry 5 differs
                      in all five registers, with the jobs chosen so that a
                      copy mixing the two entries in any one register shows
tail_s_tables         the same noisy frames on S tables of 0, 1, 4, 5 and 8
                      valid entries, on DL A = 60, E = 864 and UL A = 100,
                      E = 576, with unused slots between valid ones, an S of
                      N or more, an S below N - T and an S on a frozen bit of
                      a Rate-0 leaf in the tail, plus tables of UL A = 200,
                      E = 1,024 and two small DCI codes
tail_forks            the same noisy frames with FORKS of 0, 1, 2, 3, 7 and
                      15 on UL A = 300, E = 900 and DL A = 140, E = 432, whose
                      S leaves are Rate-1 leaves of 2 to 64 bits and SPC
                      leaves of 4 to 64, frames picked so that the cap
                      changes some records, and FORKS with T = 0 beside the
                      same frame without tail mode
tail_segmented        segmented UL jobs (A = 361, 400 and 1,013) on AWGN in
                      tail mode with FORKS, with either block failing, and a
                      job of each block code on the same entry
ring_move             10 decode, 7 blind (1 to 3 candidates) and 10 encode
                      descriptors of small codes, all OK
scale_rewrite         two files with the same 14 DCI jobs whose LLR_SCALE is
                      1/2 and 3/4. Each job on LLR_SCALE is sent with RNTI
                      entry 0 and decoded with entry 1 alone, which differs
                      in one bit, so the passing path's metric shows the
                      scale. The jobs are picked so that LLRs scaled half with
                      each value give a third record. Two jobs use SCALE_OVR.
cpl_clear             14 decode, blind and encode descriptors, all OK
pause_payloads        15 UL jobs with payloads of 5 to 14 beats, most of them
                      segmented, and one DL job with A = 140
mixed_1, mixed_2,     80 decode, blind and encode descriptors in one random
mixed_3               order, on three seeds: memory and stream jobs of both
                      links, segmented jobs, blind searches of 1 to 40
                      candidates, encode jobs of both links (segmented
                      included), decodes of encoded codewords (not in
                      mixed_3) and jobs on four tail entries, among
                      descriptors with every kind of fault: range errors,
                      descriptor, LLR and payload read errors, payload,
                      result and record write errors, table and candidate
                      errors, and stream frames that are stale, short, long,
                      missing or without TLAST
mixed_clean           60 descriptors of the same kinds without faults
mixed_tail_rewrite    the jobs of tail_rewrite, with four blind descriptors
                      (two on entry 6) and twelve encode jobs in the other
                      rings
mixed_rnti            DL jobs on both values of RNTI entry 2 (0x5A3C in one
                      file of the pair, 0x5A3D in the other) and on entries 0
                      and 1, between UL, blind and encode jobs that entry 2
                      does not change
retry_attempts        DCI and UL A = 19, E = 30 jobs with RETRIES that pass
                      on the first attempt, on retries 1, 4 and 8 and fail
                      after eight retries, the same frames with a smaller
                      RETRIES, a stream job, a payload write error, flip
                      lists of four entries and of none in tail mode, and
                      segmented jobs whose blocks pass on a retry or never
retry_stop            batches in pairs, one headed by a DCI that passes on
                      retry 3 and one by a DCI without retries, each with
                      the same next job: a DCI and a UL A = 19, E = 30 job
                      with retries of their own, a blind candidate, a
                      stream job and a segmented job; a last batch with a
                      quick job, the DCI and a segmented stream job
retry_latency_dci,    a failing DCI (UCI) with RETRIES 0 and 8, and for the
retry_latency_uci     DCI also a frame that passes on retry 3, each with a
                      clean job queued behind it
retry_events          a DCI that fails eight retries, followed by a
                      descriptor read error, an LLR read error, a job that
                      passes on a retry, a stream job, a blind search with
                      an LLR read error and clean jobs
retry_param           RETRIES of 9 to 15 on memory, stream and segmented
                      decode jobs, and RETRIES set in blind and encode
                      descriptors, between valid jobs
retry_mixed           36 descriptors of every kind with random RETRIES,
                      frames found to pass or fail on retries, tail-mode
                      jobs with retries, and bus faults
===================== =======================================================

tail_random and tail_blind also run in the build with ``TAIL`` = 0, where
every TAIL_EN descriptor must complete with UNSUPPORTED. retry_mixed also
runs in the decoder-only build and in the build without tail mode,
retry_attempts in the build without tail mode, and retry_param in the
decoder-only build without tail mode.

A retry case gives every record the model's ATTEMPT, CYCLES and number of
retry decodes, and the harness compares ATTEMPT and CYCLES exactly. In every
case, older ones included, STAT_RETRIES must equal the sum of the retry
decodes over the records and STAT_RETRY_OK the number of OK records with an
ATTEMPT above 0, so both stay 0 where no descriptor sets RETRIES. A WRITE_ERR
record must carry the attempt that passed, as the specification states.

Frames that pass on a given retry are found by the generator on its fixed
seed, decoding each frame with no more retries than the search needs, and
the case file notes how many frames each search drew. The segmented jobs of
retry_attempts are put together from single code blocks, because both blocks
of UL A = 360, E = 1,088 have one code. The UL next job of retry_stop is
chosen so that its record changes if its flip list also kept the gaps of a
first attempt stopped after four or more fork steps. A DCI next job cannot
show it reliably, because it forks only after its first Rate-0 leaves, and
how far it has come when the stop arrives is not seen at the ports.

The generator refuses a tail case that does not reach what it is named for,
and writes what it found at the head of the case file. In the files that
``make cases`` writes, the S tables change 12 of the 42 records of
tail_s_tables, and the cap changes 6 of the 56 tail-mode records of
tail_forks, all of them at FORKS 1 (the generator fails below 3). FORKS of
2 or 3 changes no record there, because in the model it rarely changes one at
any Es/N0 near the frame-error threshold, so a design that left those values
uncapped would still pass ``top_tail_forks``. In tail_segmented, leaving
tail mode out of block 1 changes one record and out of block 0 none, so the
use of the entry by both blocks is checked mainly through CYCLES.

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
``top_completion_full``,      at least one record held behind a full completion
``top_enc_completion_full``,  ring. Once the ring is full, CPL_CONS is held for
``top_seg_completion_full``   6,000 cycles, longer than any job of the cases.
``top_seg_completion_pause``  write-back held for 30,000 cycles with three
                              segmented jobs loaded behind it
``top_seg_load_overlap``      the job behind a segmented job is loaded before
                              the segmented job's record
``top_seg_fail_cycles``       ``seg_block_fail``: every decoded segmented job,
                              with either block failing or none, reports
                              twice the CYCLES of the unsegmented job of
                              ``ceil(A/2)`` and ``floor(E/2)``, and jobs of one
                              code report the same CYCLES
``top_enc_reset``             reset while an encode job is between its payload
                              read and the end of its codeword
``top_enc_throughput``        cycles per encode job of the two target codes,
                              printed against 32 bits per cycle
``top_enc_decoder_only``      encode descriptors in the decoder-only build
``top_enc_trailing_beat``     ``enc_trailing_beat`` with every codeword on a
                              4 KB page of its own (``+encode_pages``), so that
                              the last beat starts a burst of its own. Every
                              byte up to the codeword's end is checked, the
                              bytes after it must stay unwritten up to 16
                              bytes past its last beat, and a 200,000-cycle
                              ``+stall_limit`` ends a hung write
``top_tail_rewrite``          the five registers of entry 5 rewritten once
                              CONS has passed every posted job that names it,
                              while jobs on entry 6 may still wait for their
                              fetch: a job posted before uses the old entry,
                              also when it is decoded after the rewrite, and a
                              job posted after uses the new one
``top_tail_s_tables``,        every record against the model, and the same
``top_tail_forks``            CYCLES for jobs of one code whose entries give
                              one leaf schedule (same T, valid S and effective
                              cap, T = 0 as no tail mode)
``top_tail_segmented``        every record against the model, and CYCLES of a
                              segmented tail job twice that of the job of its
                              block code on the same entry
``top_tail_registers``        reset values of the 80 tail registers, every
                              bit of each alone, the whole table with distinct
                              values, all 16 strobe patterns, SLVERR at +0x14
                              to +0x1C of every entry and at 0x2FC, 0x500,
                              0x504 and 0x520 without effect, and a second
                              reset; also in the build without tail mode
                              (``top_no_tail_tail_registers``)
``top_tail_saving``           CYCLES of every code of the configured code set
                              with tail mode off and on, failing below a 10%
                              average saving
``top_latency_dci``,          latency of an idle-decoder job against 1,200 and
``top_latency_uci``           3,500 cycles, and its CYCLES
``top_ring_move_*``           ``ring_move`` with read latency of 200 to 400
                              cycles. Six jobs go to one request ring in two
                              doorbells, and while a descriptor read of the
                              second is in flight the ring's enable is cleared
                              and the ring is moved with BASE_LO (``_one``),
                              BASE_LO and BASE_HI (``_two``) or both and SIZE
                              (``_three``). CONS and PROD must read 0 right
                              after the move and again once the old reads are
                              back, no read of the old ring may start after
                              the clear, and the other jobs then go to the new
                              ring. Every descriptor whose read was issued
                              before the clear must complete with the model's
                              record and its old slot as INDEX. Run on the
                              decode, blind and encode rings.
``top_scale_rewrite``         the first 10 jobs of ``scale_rewrite`` are
                              posted and LLR_SCALE is rewritten three times,
                              each time while a queued job's LLRs are being
                              read. Each record must match one of the two
                              files, the values must follow the rewrites in
                              ring order, and the 4 jobs posted once the queue
                              has drained must match the new file exactly.
``top_cpl_clear_halted*``     the record in slot 2 of the second lap of a
                              four-slot completion ring fails. Software clears
                              CPL_EN, moves the ring through CPL_BASE_LO and
                              CPL_BASE_HI, CPL_BASE_LO alone (``_low``) or
                              CPL_SIZE (``_size``), writes ERR_ACK in
                              ``_ack`` only, and sets CPL_EN. The halted record
                              must come back in slot 0 with PHASE 1, followed
                              by the others, with STATUS.CPL_HALTED and
                              CPL_WRITE_ERR clear and no record write started
                              while CPL_EN was clear.
``top_payload_pause``,        ``pause_payloads`` with WREADY at 10%. CPL_EN is
``top_payload_pause_split``   cleared four times for 8,000 cycles, while a
                              payload burst sends its data, while a payload
                              address waits, while a payload burst waits for
                              its B response and while a record write is
                              open. No payload or record write may start from
                              the third cycle after the CTRL write until CPL_EN
                              is set again, and at the end of one pause at
                              least three loaded jobs must be held. In
                              ``_split`` every payload crosses a 4 KB boundary.
``top_reset_from_x``          the first reset of the run, from unknown flops and
                              macro outputs (see Gate-level simulation)
``top_retry_stop``            ``retry_stop`` one batch at a time at nominal
                              latency, every record against the model. The
                              next job must be loaded before the first attempt
                              of the DCI can end, and its record must follow
                              the DCI's record by no more cycles than behind
                              the DCI without retries, plus half of what a
                              retry was measured to cost beyond its decode. A
                              next job held until the DCI's decision was final
                              would add a decision time. The last batch is
                              posted with CPL_EN clear, so that the DCI's
                              decision waits behind the quick job's payload,
                              and CPL_EN is set 100 cycles after the segmented
                              frame has ended. That frame must end within two
                              DCI attempts and one block after the DCI's last
                              LLR, which leaves no room for a retry before
                              block 1 was loaded, so block 1 is decoding when
                              the second failing decision comes.
``top_retry_latency_dci``,    each job retried n times and the job behind it
``top_retry_latency_uci``     against the same pair with RETRIES 0, at nominal
                              latency: at most n (D + 3 + 160) cycles more,
                              and the retried job within 1,200 (3,500) cycles
                              plus that bound
``top_retry_reset``,          the DCI of ``retry_events`` that fails eight
``top_retry_ring_clear``,     retries is posted alone and the others follow.
``top_retry_bus_error*``      1,200 to 1,645 cycles after its last LLR, when
                              its first decision is made and its last retry
                              cannot have ended, the block is reset, the
                              decode ring is cleared and moved with the DCI
                              and the job after it fetched, or the others are
                              posted, so that their descriptor and LLR read
                              errors (SLVERR or DECERR) come while the
                              retries run. After the reset the case runs
                              again.
============================= ==================================================

The simulator runs the design's own assertions in every test, and an
assertion that fires fails the test.

With the entries of the configured code set, ``top_tail_saving`` measures a
mean decode-cycle saving of 13.5% at L = 8 (``make test``), from 0% on UL
100/576, which keeps tail mode off, to 27.2% on DL 40/108. The model's replay
gives the same cycles (``make budget``).

Mixed traffic
~~~~~~~~~~~~~

The ``top_mixed_*`` tests keep the three request rings, the stream port and
the completion ring busy together, with random memory latency and
backpressure. Every record, result entry, payload and codeword is compared
with the model as in the other case tests, and every test fails after
200,000 cycles without a record. The mixed cases leave RNTI entries 4 to 7
disabled and tail entries 4 to 15 unused, so that a test may write them
while jobs run.

============================== ================== =============================================
Test                           Case               Conditions and checks
============================== ================== =============================================
``top_mixed_traffic``          mixed_1            completion ring of 4 slots, memory ready 30%
                                                  of cycles, stream valid 30%, latency up to
                                                  120 cycles
``top_mixed_decerr``           mixed_2            completion ring of 4 slots, faults answered
                                                  with DECERR
``top_mixed_backpressure``     mixed_3            completion ring of 2 slots, memory ready 20%,
                                                  stream valid 15%, latency up to 200 cycles
``top_mixed_ring_wrap``        mixed_1            every ring of 2 entries
``top_mixed_small_rings``      mixed_2            rings of 2 entries on 4 KB pages, read data
                                                  not interleaved
``top_mixed_completion_full``  mixed_3            CPL_CONS held until the completion ring of 4
                                                  slots is full, record write errors among the
                                                  held records
``top_mixed_registers``        mixed_1            records taken on the completion interrupt,
                                                  while a second thread changes COAL_COUNT and
                                                  COAL_TIMER (never 0), pauses rings through
                                                  CTRL for up to 400 cycles, writes unused RNTI
                                                  and tail entries with any value and used ones
                                                  with their own, writes read-only registers
                                                  and the bases and sizes of enabled rings
                                                  (read back unchanged) and reaches unmapped
                                                  offsets, and 30% of doorbells are repeated
``top_mixed_registers_clean``  mixed_clean        the same, with ERR_ACK written while no record
                                                  is halted
``top_mixed_tail_rewrite``     mixed_tail_rewrite ``top_tail_rewrite`` with the blind and encode
                                                  rings running
``top_mixed_rnti_toggle``      mixed_rnti         entry 2 switched between its two values every
                                                  10 to 600 cycles: each record must be that of
                                                  a value the entry held between the job's
                                                  doorbell and its record
``top_mixed_relocate``         mixed_2            after every 13 descriptors, once their
                                                  records are in, every ring is disabled, moved
                                                  to a new base with a new size of 2 to 16
                                                  entries and enabled again: the indices read
                                                  0 and records restart at slot 0 with PHASE 1
``top_mixed_reset``            mixed_2            reset in mid-traffic and an access in the
                                                  first cycle after it, then the case again
``top_mixed_reset_halted``     mixed_3            the same, with the completion ring halted by
                                                  a record write error
``top_mixed_reset_one_cycle``, mixed_clean,       the same, with a reset of exactly one and two
``top_mixed_reset_two_cycles`` mixed_1            cycles
``top_mixed_decoder_only``     mixed_3            ``ENCODER`` = 0, encode descriptors complete
                                                  with UNSUPPORTED
``top_mixed_no_tail``          mixed_1            ``TAIL`` = 0, TAIL_EN descriptors complete
                                                  with UNSUPPORTED, slow memory
============================== ================== =============================================

The 17 tests ran at their seeds of ``tests.txt`` (``make test``) and at four
more seeds each, with 1,000 to 4,000 added to the seed, through
``dv/tests/run_list.sh``. Of the 85 runs, 80 passed and the 5 runs of
``top_mixed_reset_one_cycle`` failed on RTL assertions whose disable
condition saw the reset already released in the cycle after a one-cycle
reset, so that they compared the state before the reset with the state after
it. Every assertion of ``rtl/`` is now also disabled in that cycle (the
reset one cycle back, ``past_rst_n``), and the test passes. No run lost, repeated or corrupted a record, payload, result entry or
codeword, and none stalled. The 14 tests of the default build also passed in
the Verilator build of ``make coverage``. On the shared machine a test took
under a minute.

The interrupt-driven software took 35 to 67 interrupts for the 60 or 82
records of a run, and the register thread made 1,085 to 1,870 accesses, of
which 88 to 190 paused rings. In ``top_mixed_rnti_toggle`` the entry
switched 125 to 157 times and 26 jobs depend on it. Because most jobs stay
in flight across several switches, the check on the time of the value taken
is weak there, and the test mainly shows that no record mixes the two values.

Cover points
~~~~~~~~~~~~

The cases above are built to reach these points, and the generator refuses
to write a case that misses its purpose (for example a noiseless job that
fails, or a tie case without two passing paths of equal metric):

* every rate-matching mode on both links, N from 32 to 1,024, through the
  decoder and the encoder;
* every status code, TABLE_ERR and CAND_ERR included;
* a completion ring that is full and one that wraps, with decode, blind,
  encode, segmented decode and segmented encode records;
* a stale stream frame, a lost frame and a frame ahead of the waiting job;
* two passing paths of equal metric, and a path that passes on an RNTI that
  is not the transmitted one;
* a blind descriptor of 64 candidates, of one candidate, of 2 to 63, and one
  whose table read fails on its first entry;
* segmented jobs at both thresholds, and one-block jobs one below each;
* segmented jobs with odd and even A, with odd E, from the stream, and with
  either block failing;
* segmented encode jobs with odd and even A and with odd E;
* decode jobs passing on the first attempt, on retries 1, 4 and 8 and on a
  retry equal to RETRIES, failing after eight retries, after RETRIES and
  after a flip list of four entries or none, and segmented jobs whose
  blocks pass on a retry or never;
* a retry that stops a next job from the decode ring, a blind candidate, a
  stream job, block 0 and block 1 of segmented jobs.

Invariants
~~~~~~~~~~

The four invariants of the decoder are checked by assertions in every test
that runs the decoder:

* survivors are exactly the L smallest candidates under the tie-break
  (``cfec_sorter`` assertions, its proof at L = 4, and the model's own check);
* no metric wraps or goes negative (``cfec_metric``);
* no pointer names a row that another live path is about to overwrite
  (``cfec_llr_mem``, against the reference counts on every write);
* re-encoding a path's decisions reproduces its partial sums
  (``cfec_psum``, every live path at decode end, with multi-bit leaves
  transformed as the decision memory does).

Proofs
------

``make formal`` (``formal/run.sh``) runs SymbiYosys on every task of every
``formal/*/*.sby`` as a job of its own, so that each task holds one core,
and prints one verdict a task. Each file sets a time-out, and a time-out or
an undecided proof fails the target. The harnesses read the RTL
with ``-DSYNTHESIS``, so each property is written once as a clocked assertion
of one expression for the prover and again as concurrent SVA for the
simulator (``unit_sorter``, ``unit_rings_sva`` and ``unit_ownership_sva``).
The induction invariants of the ring proof also run in ``unit_rings_sva``.

The tasks of each file can also be run one at a time, as
``sby -f --prefix DIR/run FILE.sby TASK``:

=================== ==================
File                Tasks
=================== ==================
``sorter.sby``      ``prove``
``rings.sby``       ``prove``, ``cover``
``llr_mem.sby``     ``prove``, ``cover``
``decmem.sby``      ``prove``, ``cover``
=================== ==================

Each task was timed on its own, pinned to one core, first with the other
cores left to the rest of the machine and then with a CPU-heavy loop
(``xz -9``) pinned to a second core, as on a loaded two-core CI machine:

.. code-block:: sh

   taskset -c 7 /usr/bin/time -f "%e %U %S %M" \
     sby -f --prefix build/x/run formal/rings/rings.sby prove

=================== ============================ ================ ======= ====== =========
Task                Engine                       Result           Alone   Loaded Time-out
=================== ============================ ================ ======= ====== =========
``sorter`` prove    SMT k-induction (Bitwuzla)   depth 6          22 s    21 s   600 s
``rings`` prove     SMT k-induction (Bitwuzla)   depth 3          631 s   715 s  900 s
``rings`` cover     SMT BMC (Bitwuzla)           7 covers by 22   87 s    78 s   900 s
``llr_mem`` prove   SMT k-induction (Yices)      depth 2          74 s    98 s   600 s
``llr_mem`` cover   SMT BMC (Yices)              2 covers at 3    28 s    39 s   600 s
``decmem`` prove    PDR (ABC)                    unbounded        12 s    19 s   600 s
``decmem`` cover    SMT BMC (Yices)              1 cover at 7     3 s     3 s    600 s
=================== ============================ ================ ======= ====== =========

Every prove task in the table is unbounded, and the cover tasks show that
each harness reaches the cases its properties speak about. The machine is an
8-core Xeon at 2.0 GHz shared with other work (load average 13 to 44 during
the runs), so times differ by a few seconds from run to run. The CPU time is
within 10% of the wall time in every task.

Every task except the ring prove ends within a third of its time-out. The
ring prove spends 600 s of its time in one induction step, which checks all
56 assertions of the harness (the 23 properties, the 20 invariants and the 13
queue checks) together. ``payloads_a`` takes about half of it, and each of
the others between 1 and 30 s. ``payloads_a`` needs the write-back
invariants in its step, and they need those of the fetch side, so a task
that proves ``payloads_a`` must carry nearly the whole set, and a split into
tasks that each stand on their own saves no time. The other engines we
tried ran past 10 minutes: Yices and Boolector on the same step, Bitwuzla on
the gate-level model (``--syn``) and ABC PDR. Checking the assertions in the
cycle of their inputs (``chformal -assert -early``) and extra ``opt`` passes
on the model did not shorten the step either. A shorter ring proof needs
invariants whose induction step is cheaper, mainly for the payload writes in
flight that ``payloads_a`` counts.

Sorter
~~~~~~

``formal/sorter`` proves the sorter's selection at L = 4: sorted survivors,
exactly min(L, valid) of them, each a valid input, and nothing smaller left
out. The inputs are free apart from two assumptions: a reset in the first
cycle, and the two candidates of each path in metric order, as the metric
unit hands them on.

Job rings
~~~~~~~~~

``formal/rings`` proves ``cfec_jobq`` in the default build (encoder and tail
mode present) with four entries on every ring. Encode descriptors go to the
encoder, and TAIL_EN descriptors carry their copied tail entry, as in the
product. The harness is the environment, and its only assumptions are a reset
in the first cycle and free resets after it. The rest is built into the
harness:

* software posts to all three request rings into the slots it sees free
  through CONS, consumes completions, clears and sets the ring enables and
  acknowledges a halted completion ring;
* the descriptor memory answers each read with one of four descriptor kinds
  (downlink or one candidate, uplink or two candidates, a parameter error,
  TAIL_EN set) or with a read error, and the tail table holds a different
  entry in each slot;
* the table memory serves good, out-of-range and failed candidate entries,
  and holds a beat once offered until it is taken;
* the decoder returns the jobs in dispatch order with a status of its own
  choosing, and the encoder holds one job and returns it with OK,
  LLR_READ_ERR or WRITE_ERR;
* the write memory answers in request order and fails payload and record
  writes at will;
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

k-induction closes at depth 3 with 20 invariants. They tie the queues,
pipeline registers and record state of the unit to the counters of the
harness. A checker bound into each of the 13 queues (``cfec_fifo``, nine in
the unit and four in the harness) keeps pointers and count in agreement. The
invariants read internal signals of ``cfec_jobq_fetch``, ``cfec_jobq_table``,
``cfec_jobq``, ``cfec_jobq_result`` and ``cfec_jobq_cpl``. These names appear
once, in the probe assigns of the harness, and must follow changes inside
those units.

The cover task runs without resets and enable changes. It reaches a second
blind candidate at the decoder (step 13), an encode completion (14), a
TAIL_EN completion (16), a record write that fails and is written again (17),
a stall on every channel (20), a blind completion (20) and a full lap of the
completion ring (22).

The proof leaves out ring clears, changes of ring size and base while a ring
runs, stream jobs, segmented jobs, descriptors of more than two candidates,
payload contents and LLR_SCALE rewrites. The decoder, the encoder and the DMA are
modelled by the harness. The build without the encoder and the build
without tail mode are not proved. The bounded wait of a tracked descriptor
under a fair environment (``progress_a``) is checked in ``unit_rings_sva``
only. Ring clears are left out of ``unit_rings_sva`` as well and are checked
by the directed cases of ``unit_jobq`` and ``unit_jobq_cases`` and by the
``top_ring_move`` and ``top_cpl_clear_halted`` tests.

A one-line fault planted in a copy of the RTL was tried on each side of the
write-back split, and both made the proof fail. A blind candidate that queues
a record before its last candidate breaks ``records_a``, and a record taken
before its payload result breaks ``record_write_a``. Both failures come from
the induction step, so each is a broken invariant rather than a trace from
reset.

Path memories
~~~~~~~~~~~~~

* ``formal/llr_mem``: exclusive ownership in the lazy copy of
  ``cfec_llr_mem`` at L = 4, with every input free within the unit's input
  contract (stated as assumptions in the harness: a write covers exactly the
  live paths, no read and write of the macros in one cycle, no survivor
  update under a step, survivors take live parents). The reference counts
  always equal the number of live paths whose pointer names each row, the
  live flags match, every write lands in a row that no other live path
  points to, and every live path reads back the LLRs that its own line of
  paths wrote. Proved unbounded by k-induction (``smtbmc``, depth 2), with a
  cover task to depth 10 that reaches a path reading a bank it borrowed;
* ``formal/decmem``: the same for the row pointers of ``cfec_decmem`` at
  L = 4 and N = 256. Every write lands in the path's own row, the rows of
  every live path keep what its line wrote, a captured row reads back from
  the bank its path's line wrote, and nothing is written after the capture.
  Proved unbounded by property-directed reachability (``abc pdr``), with a
  cover task to depth 16.

The read-back of ``formal/llr_mem`` is proved for stages 1 to 5, whose
vectors fit one row, so the data of codes up to N = 64 is covered. The SRAM
macros of stages 7 to 9 and the row memories of ``cfec_decmem`` are black
boxes, which leaves their data to the unit benches (``unit_array``,
``unit_decmem`` and ``unit_core``).
Each property is also written as concurrent SVA and run in
``unit_ownership_sva``, and with stopped and restarted decodes in
``unit_ownership_sva_stops``. An assertion at the end of ``cfec_decmem`` also
checks that a decode never starts while a decision row write is pending.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults on lines drawn with
``shuf`` by ``dv/mutants/draw_mutants.py``, which takes each line's fault from
a fixed operator list. These are deliberate test bugs. Each mutant is applied
to a copy of ``rtl/`` and run against the test named in its row, and it counts
as killed only when a check fails (a test check, an assertion or the cycle
watchdog). A mutant that does not build or a run that reaches the wall-clock
limit is not a kill.

The first draw gave 30 rows, and later draws added rows for the metric unit,
the partial sums and decision memory, the encoder, the blind-search table
reader and the tail unit. The latest draw, with seed ``colonsay``, added two
rows each for the DMA arbiter and address register, the interrupt unit, the
encoder's rate matching and the decision unit's check and select stages, and
four for segmentation. The segmentation rows come from the lines of
``cfec_ingress.sv``, ``cfec_ingress_map.sv``, ``cfec_ingress_stream.sv`` and
``cfec_dec_ctl.sv`` that name the block-split signals (``--match``), two from
the ingress and two from the decoder dispatch. The decision rows were drawn
as data rows (``--control 0``), so that the table holds 25 control and 25
data rows. Both decision rows fell in the select stage. A further draw
(M59 to M61) took its lines from the tail and cap marks of the code context,
the fork cap of the metric unit and the tail unit only, through the line
ranges that the script accepts (``FILE@FIRST-LAST``). The last draw (M62
and M63, seed ``colonsay``) took one control and one data row from the
decision unit's check stage.

The retry draw (M64 to M81, seed ``colonsay``) took two rows from each of nine
units of the bit-flip retry logic, through line ranges. The units are the
flip-list unit, the second sorter pass of the metric unit, the stop section of
the sequencer, the retry unit of the job pipeline, the restart lines and the
hold lines of ``cfec_dec_ctl.sv`` and ``cfec_dec_ctl_release.sv``, the retry
lines of the decision control, the RETRIES and STAT_RETRY_OK lines of the job
queues and the two retry counters of the register file. Every restart line is
a control line and every job-queue and register line a data line, so the draw
gave 8 control and 10 data rows, and the table holds 36 control and 37 data
rows. Each row runs against a unit bench:

===== ============== ================================= ================================= ==================== ================================
Row   Unit           Line                              Fault                             Test                 Result
===== ============== ================================= ================================= ==================== ================================
M64   retry_flip     ``cfec_flip_list.sv`` 112         discard mask ``&&`` to ``||``     unit_core_retry_l2   killed, ``gap_not_negative_a``
                                                                                                              and the flip-list checks
M65   retry_flip     ``cfec_flip_list.sv`` 105         one more candidate loop turn      unit_core_retry_l2   proved equivalent
M66   retry_metric   ``cfec_metric.sv`` 226            ``survivors`` ``&&`` to ``||``    unit_core_retry_l2   killed, metric assertions and
                                                                                                              checks
M67   retry_metric   ``cfec_metric.sv`` 276            second pass flag kept set         unit_core_retry_l2   killed, ``repeat_once_a`` and
                                                                                                              the cycle watchdog
M68   retry_stop     ``cfec_seq.sv`` 527               start ready ``&&`` to ``||``      unit_core_stop       killed, start ready during a stop
M69   retry_stop     ``cfec_seq.sv`` 414               aborted flag kept set             unit_core_stop       killed, ``aborted_with_ack_a``
M70   retry_start    ``cfec_dec_ctl_retry.sv`` 59      list steps taken from retries     unit_dec_ctl         killed, retry flip step check
M71   retry_start    ``cfec_dec_ctl_retry.sv`` 92      one more held-block loop turn     unit_dec_ctl         proved equivalent
M72   retry_restart  ``cfec_dec_ctl.sv`` 261           restart issue ``&&`` to ``||``    unit_dec_ctl         killed, verdict watchdog
M73   retry_restart  ``cfec_dec_ctl.sv`` 342           restart flag kept set             unit_dec_ctl         killed, verdict watchdog
M74   retry_hold     ``cfec_dec_ctl.sv`` 401           ``hold_due[0]`` ``&&`` to ``||``  unit_dec_ctl         killed, retry due check
M75   retry_hold     ``cfec_dec_ctl_release.sv`` 253   held half never released          unit_dec_ctl         killed, start watchdog
M76   retry_decision ``cfec_decision_ctl.sv`` 157      retry request set in reset        unit_decision_retry  killed, bench reset check
M77   retry_decision ``cfec_decision_ctl.sv`` 271      retry cycles subtracted           unit_decision_retry  killed, CYCLES check
M78   retry_jobq     ``cfec_jobq_fetch.sv`` 314        RETRIES of 0 reserved             unit_jobq_retries    killed, encode record check
M79   retry_jobq     ``cfec_jobq_table.sv`` 109        table RETRIES of 0 bad            unit_blind           killed, candidate status check
M80   retry_regs     ``cfec_regs.sv`` 481              STAT_RETRY_OK counts down         unit_regs_retries    killed, register read check
M81   retry_regs     ``cfec_regs.sv`` 480              STAT_RETRIES counts down          unit_regs_retries    killed, register read check
===== ============== ================================= ================================= ==================== ================================

M76 to M78, M80 and M81 name the retry entries of their benches. M77
survives ``unit_decision``, which runs no retry, and M80 and M81 survive
``unit_regs``, which pulses no retry counter. M76 was first killed only by
``retry_quiet_a``, because the reset checks of the decision bench did not read
the retry outputs. They now do, and in the mutant run the check in the first
cycle after the first reset fails before the assertion fires. With the
simulator's assertions turned off, the checks in and after the reset in
mid-job fail as well. M79 was drawn against ``unit_jobq``, which runs no
blind jobs, and survived there. Its row now names
``unit_blind``, where every candidate then completes with PARAM_ERR. M72
and M73 first reached the wall-clock limit. Both fail the start and retry
checks of ``unit_dec_ctl`` early, but blocks keep starting, so the start
watchdog never fired and the run did not end. The bench now also fails a run
that has not ended after 1,000,000 cycles, about ten times a whole run, and
that watchdog kills both.

Rows leave the table only when their line is gone or the mutant does not
build, and eight have. The lines of M11, M18, M28, M29, M41 and M42 are gone.
M49 and M50 narrowed a cast in ``cfec_dma_addr`` to zero bits on the
two-client write side and do not build, so two more arbiter rows were drawn
in their place with the same seed.

Each row of the table gives the line, its old text, the new text and the test.
On the RTL of release 1.0 its 55 rows gave 46 killed, 7 proved equivalent and
2 waived in ``dv/mutants/waivers.txt`` with their reasons. On the RTL with
retries all 73 rows gave 62 killed, 9 proved equivalent and the same 2
waived, the 55 release rows exactly as before.

The retry changes moved the lines of four release rows, which were re-pointed
with their fault unchanged. The text of M04 (``cfec_regs.sv``) and M22
(``cfec_seq.sv``) stands on two lines of its file, so the row must name the
right one, now line 538 (the CONS read) and line 207 (the reset branch). The
line of M48 moved to ``cfec_dec_ctl_dispatch.sv`` line 91 as it was. The line
of M47 moved to ``cfec_dec_ctl_release.sv`` line 167 and gained a term
(``|| i_retry_drop``), so its old and new text are those of the new line with
the same ``&&`` turned into ``||``. The retry drop is low in every run of
``unit_jobq``, where the mutant therefore acts as it did in release 1.0.

The survivors are listed with their reasons in
``dv/mutants/equivalent.txt``.
``dv/mutants/prove_equivalent.sh`` proves each of them equal to the original
module every time the mutants run:

* M36, M44, M55, M56, M58, M65 and M71 only add a loop or generate turn that
  writes past the end of an array. Every signal of the same name must match
  in the two copies, by induction over two cycles, at the size given in the
  file. The retry unit of M71 has no size parameter.
* M46 changes the reset value of a flag in ``cfec_ingress`` that every
  accepted load writes before it is read. The pipeline tags differ while the
  unit is idle, so only the ports are compared (``--from-reset``). Both copies
  start with every flop at zero and take any inputs, reset included. The
  index walk, stream input and channel buffer are cut out, so their outputs
  are free inputs shared by both copies. The proof takes about two minutes.
* M59 changes ``>=`` to ``>`` in the N - T compare of the code context, where
  both branches give 0 when T equals N.

A mutant run ends at its first failed check (the argument ``stop_on_failure``
of ``tools/run_test.sh``), because a kill needs no more, while a surviving run
is the whole test. The rows with a proof start first, because they take
longest. ``dv/mutants/run_one.sh M46``, run from the top of the clone, runs one
row alone and prints the same line as ``make mutants``. With two jobs on a
shared machine, the 55 rows took 268 s of CPU time and ``make mutants`` 213 s.
The proof of M46 took 136 s of that CPU time and ran for 195 s.

Coverage
--------

``make coverage`` runs the unit benches and the top-level tests in Verilator
with line and user coverage, merges the data of the passing runs with
``verilator_coverage`` and prints a PASS or FAIL line for every run and for
lines, branches and cover points. It runs in CI. The target is 90% of the
lines and 90% of the branches of ``rtl/``, and every cover point of the test
plan. A run passes under the same rule as in ``make test`` (exit code 0 and a
``TEST PASSED`` line), and only passing runs add data. A run that cannot be
built or run, an unparsed data line or a missing figure is a FAIL.

The runs are listed in ``dv/coverage/runs.txt`` and take their arguments from
``dv/tests/tests.txt``. The unit benches are named one by one: those at L = 8
and those without a size. The pattern ``top_*`` takes every top-level test,
so a test added to ``tests.txt`` is measured without a change to the list. A
pattern leaves out random-state tests, because Verilator cannot start one
module alone from random values, tests at L = 2 and 4, because the shipped
builds run at L = 8, and the tests in ``known_failures.txt``. One extra run
takes the unsupported case through the build without tail mode. The top level
is built with the default parameters, with ``ENCODER`` = 0, with ``TAIL`` = 0
and with both, so the branches of the other build values are measured rather
than excluded.

Each bench and parameter set is built once, and all of its runs share the
build. One make graph holds every build and run, so a run starts as soon as
its own build is done, and the compile jobs of all builds share the job slots
(one per core). Verilator copies a task into each of its calls, inside the
coroutines of the initial blocks, so the top-level bench calls the harness
tasks that load, start, run and check a case from one place each
(``run_software`` from two, with and without a branch of the test beside it).
Each test splits into a setup, an optional branch and a check around these
calls, and every step keeps its process and its place among the fork
branches, because each process draws its own random numbers. The generated
code of the default top-level build went from 172 MB to 84 MB, and the logs
of all 151 top-level tests in the simulator were unchanged.

Where the compile units that hold mostly such coroutines add up to 4 MB or
more, as in the codecon, decision, ingress and regs benches, they compile at
-O0, and the rest at -O1, which builds in half the time of the default -Os
and runs as fast. The run-time library objects are compiled once and copied into every
build. The top-level test program and harness carry no line points
(``dv/coverage/coverage.vlt``), because only ``rtl/`` is measured. With these
changes every run's log and the coverage report were the same as before.

Branches are the if and else arms, the arms of ``?:`` and the case items,
merged over instances and builds. Only code that cannot run in a shipped build
is excluded, each exclusion with its reason in ``dv/coverage/exclusions.txt``.
These are the functions that build constant tables at elaboration, and the
flop storage of ``cfec_ram_1r1w``, which no build elaborates. Verilator gives
no points to package functions, continuous assigns and generate branches that
a build does not elaborate. A file of ``rtl/cfec.f`` that has an always block
but no points in any run therefore fails the report unless an exclusion names
it, so that a module cannot drop out of the totals unseen. The report
(``build/coverage/report.txt``) lists the figures per module, the uncovered
lines, the exclusions and the hits of every cover point.

The cover points are cover properties in the top-level builds. Those of the
design's own events are bound into ``cfec_jobq`` (reaching into
``cfec_jobq_result`` and ``cfec_jobq_cpl``), ``cfec_codecon``,
``cfec_ingress_stream`` and ``cfec_decision_select``. The others are in
``cfec_cover_records``, which is bound into the testbench harness. It sees
every completion record and blind result entry as software reads it back,
together with the descriptor fields and the stimulus lines of its job in the
case file. The harness passes them on one a cycle. From these we decide the
following:

* A record is held by a full ring when, at some cycle between the last B
  response of its job's payload, codeword or result writes and the AW of its
  own write, the records written so far reach the slot before CPL_CONS. The
  bus log of the memory model gives both. A job that writes nothing
  (CRC_FAIL and most errors) never counts as held.
* A record is written after a wrap when a full lap of records came before it.
* A job is segmented by the rule of the specification, from LINK, A and E of
  its descriptor.
* The RNTI that the LLRs were sent on comes from the ``sent`` line that the
  generator writes for a downlink job or candidate whose LLRs come from a
  codeword. Random LLRs, the equal-metric tie and the two-RNTI candidates of
  blind_mixed_codes have none, because their LLRs are weak or erased where
  the codewords of two RNTIs differ. The jobs of unprogrammed_rnti and
  blind_rnti that pass on another RNTI carry the codeword of their sent RNTI,
  erased where it differs from the codeword of the other RNTI except for one
  bit, which is received weakly as in the other codeword.
* N and the rate-matching mode of an encode job come from its ``code`` line,
  and which block of a segmented job failed from its ``blocks`` line. Both
  are written from the model, because the record carries one status for the
  whole job.

The status-code cover point was missed in the first measurement for two
reasons. The run list was written before the top-level tests of blind search
and never extended, and only the top-level builds carry the cover modules, so
no run could write TABLE_ERR or CAND_ERR. UNSUPPORTED could only come from ``top_unsupported`` and the extra run
without tail mode, and both failed, so their data was dropped. Rerun on that
tree, in the simulator and in Verilator, the case file of the model still
expected UNSUPPORTED for the encode and segmented descriptors, which the RTL
by then encoded and decoded. The case has since been brought up to date. The
pattern now takes the blind-search tests. TABLE_ERR is written by
``top_blind_table_error``, its slow-memory twin and ``top_blind_random``, and
CAND_ERR by these and eight other blind-search tests. UNSUPPORTED is written by
``top_unsupported`` (``ENCODER`` = 0, ``TAIL`` = 0), the decoder-only and
no-tail tests and the extra run without tail mode.

=========================== ==================== ======
Figure (``make coverage``)  Measured             Target
=========================== ==================== ======
Lines of ``rtl/``           99.4% (5,074/5,106)  90%
Branches of ``rtl/``        98.5% (1,757/1,784)  90%
Test-plan cover points      17 of 17 items       all
=========================== ==================== ======

The figures come from the ``make coverage`` of a ``.ci/run`` of the current
RTL on 8 cores, which took 625 s beside the other targets. It had 203
passing runs: 39 unit-bench runs, 163 top-level tests and the extra run
without tail mode. The first run with bit-flip retries gave 99.4% of lines
(5,063 of 5,095) and 98.5% of branches (1,753 of 1,780) on 201 runs. Release 1.0 gave
99.3% of lines (4,769 of 4,801) and 98.4% of branches (1,649 of 1,675) on
164 runs. Every item of the cover-point list of the test plan has cover
properties, and each property was hit in these runs:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Item
     - Cover properties
     - Hit by
   * - Every rate-matching mode on both links, codes built by ``cfec_codecon``
     - ``c_dl_*``, ``c_ul_*`` (6) in ``cfec_cover_codecon``
     - 36 to 75 runs each
   * - N from 32 to 1,024, codes built by ``cfec_codecon``
     - ``c_n32`` to ``c_n1024`` (6) in ``cfec_cover_codecon``
     - 9 to 87 runs each, N = 32 in ``top_shorten``, ``top_uci_noiseless``
       and seven tests of the back_to_back case
   * - Every status code
     - one per status (12) in ``cfec_cover_cpl``
     - LENGTH_ERR, MISSING_FRAME and TIMEOUT in ``top_stream_faults`` only,
       TABLE_ERR in ``top_blind_table_error``, its slow-memory twin and
       ``top_blind_random``, the others in 5 to 94 runs
   * - A completion ring that is full
     - ``c_ring_full`` in ``cfec_cover_cpl``
     - the four ``*_completion_full`` tests
   * - A completion ring that wraps
     - ``c_ring_wrap`` in ``cfec_cover_cpl``
     - 59 runs
   * - A stale stream frame
     - ``c_stale_frame`` in ``cfec_cover_stream``
     - ``top_stream_faults``
   * - A lost frame, or a frame ahead of the waiting job
     - ``c_frame_ahead`` in ``cfec_cover_stream``
     - ``top_stream_faults``
   * - Two passing paths of equal metric
     - ``c_equal_metric`` in ``cfec_cover_select``
     - ``top_equal_metric_tie``, ``top_blind_mixed_codes``,
       ``top_blind_ring_wrap``
   * - Every rate-matching mode on both links through the encoder
     - ``c_enc_dl_*``, ``c_enc_ul_*`` (6) in ``cfec_cover_records``
     - all six in ``top_enc_codewords``, ``top_enc_loop`` and
       ``top_enc_loop_slow``
   * - N from 32 to 1,024 through the encoder
     - ``c_enc_n32`` to ``c_enc_n1024`` (6) in ``cfec_cover_records``
     - N = 32 in ``top_enc_codewords`` only, the others in 3 to 11 runs
   * - Records of every kind held by a full completion ring
     - ``c_full_decode``, ``c_full_segmented``, ``c_full_blind``,
       ``c_full_encode``, ``c_full_segmented_encode`` in
       ``cfec_cover_records``
     - decode in ``top_completion_full``, ``top_blind_completion_full`` and
       ``top_enc_completion_full``, blind in ``top_blind_completion_full``
       and ``top_enc_completion_full``, both encode kinds in
       ``top_enc_completion_full`` only, segmented decode in
       ``top_seg_completion_full`` only
   * - Records of every kind after the completion ring wraps
     - ``c_wrap_*`` (5) in ``cfec_cover_records``
     - 10 to 41 runs each
   * - A path that passes on an RNTI it was not sent on
     - ``c_other_rnti`` (record), ``c_other_rnti_blind`` (result entry) in
       ``cfec_cover_records``
     - ``top_unprogrammed_rnti`` and ``top_blind_rnti`` only, two jobs each
   * - Blind descriptors of 1, 2 to 63 and 64 candidates, and one whose table
       read fails on its first entry
     - ``c_blind_one``, ``c_blind_several``, ``c_blind_all``,
       ``c_blind_first_entry_fails`` in ``cfec_cover_records``
     - one candidate in 6 runs, 64 in ``top_blind_llr_error`` and its DECERR
       twin, a failed entry 0 in ``top_blind_table_error``, its slow-memory
       twin and ``top_blind_random``
   * - Segmented jobs at both thresholds, and one-block jobs one below each
     - ``c_seg_at_a_threshold``, ``c_seg_at_both_thresholds``,
       ``c_one_block_below_a``, ``c_one_block_below_e``,
       ``c_one_block_below_360`` in ``cfec_cover_records``
     - the one-block points in ``top_seg_sizes`` only, A = 360 with
       E = 1,088 in 5 runs, A = 1,013 in 15
   * - Segmented jobs with odd and even A, odd E, from the stream and with
       either block failing
     - ``c_seg_odd_a``, ``c_seg_even_a``, ``c_seg_odd_e``, ``c_seg_stream``,
       ``c_seg_block0_fail``, ``c_seg_block1_fail`` in ``cfec_cover_records``
     - either block failing in ``top_seg_block_fail``,
       ``top_seg_fail_cycles`` and ``top_tail_segmented``, the others in 6 to
       19 runs
   * - Segmented encode jobs with odd and even A and odd E
     - ``c_seg_encode_*`` (3) in ``cfec_cover_records``
     - odd E in ``top_enc_codewords``, ``top_enc_loop`` and
       ``top_enc_loop_slow``, odd and even A in 6 runs each

CI run
------

``.ci/run`` runs ``make cases`` and the CI targets as sub-makes of one make
graph started with ``-j`` at the number of cores, and every target runs its
work as jobs of a make graph of its own (``dv/run_jobs.sh``, and the job graph
of ``dv/coverage/run.sh``). A sub-make started with ``-j`` from the graph
takes its job slots from the graph's jobserver, so all targets together never
run more jobs than there are cores. One job is one test, one mutant row, one
proof task, one call of a case generator, or one coverage build or run. A
target started alone runs its own graph on every core.

* ``make cases`` comes first, because test, mutants and coverage wait for
  it. The cases of the top level go to eight generator calls, so that each
  call sets up the model once.
* Every target but ``make formal`` runs at a lower priority (``nice``). A
  proof has a time-out, and the simulator runs a code builder on a second
  thread beside each test (``tools/README.rst``), so one job a core still
  left the proofs sharing their cores. The ring proof then reached its
  900 s time-out in a CI run, and now takes 292 to 719 s there, as on a
  core of its own.
* ``.ci/run`` records the wall time and the CPU time (user and system) of
  every target and prints them before the target's verdicts, with the total
  at the end. The test runner keeps the times of each simulation in
  ``build/logs/NAME.time``, and the coverage target the CPU time of each
  build step and run in ``build/coverage/cpu.txt``, with the sums of builds
  and runs in its output.

CPU time by target
~~~~~~~~~~~~~~~~~~

Every figure below is from a ``.ci/run`` of a fresh clone with an empty HOME,
as printed by ``.ci/run`` (wall time, and CPU time as user plus system). The
2-core run was confined with ``taskset -c 0,1 .ci/run``, under which
``nproc`` gives 2, while other work ran on the other six cores of the
machine. The 6-core run started from a shell confined to cores 2 to 7, and
the two 8-core runs followed, each on an otherwise quiet machine. The first
column is the run of the same schedule before the cost cuts below, on 8
cores with other work on the machine. No run failed a check.

==================== ============== ============== ============== ============== ==============
Target               Before, 8      2 cores        6 cores        8 cores        8 cores,
                     cores                                                       again
==================== ============== ============== ============== ============== ==============
``make cases``       687 s          111 s          120 s          149 s          115 s
``make lint``        121 s          83 s           81 s           97 s           83 s
``make model``       94 s           31 s           34 s           40 s           32 s
``make elab``        9 s            8 s            10 s           12 s           10 s
``make formal``      819 s          637 s          629 s          715 s          634 s
``make test``        2,817 s        2,434 s        2,438 s        2,336 s        2,165 s
``make mutants``     274 s          253 s          211 s          240 s          214 s
``make coverage``    11,205 s       4,321 s        3,948 s        3,926 s        3,775 s
whole run, CPU       16,026 s       7,878 s        7,471 s        7,515 s        7,028 s
                     (267 min)      (131 min)      (125 min)      (125 min)      (117 min)
whole run, wall      3,233 s        3,966 s        1,264 s        958 s          901 s
                                    (66 min)       (21 min)       (16 min)       (15 min)
checks passed        438            438            438            438            438
==================== ============== ============== ============== ============== ==============

A fifth run on 8 cores, of the commit that added these figures, passed 438
checks in 1,071 s of wall time with 8,410 s of CPU time (140 minutes),
spread over the targets in the same proportions, with no other work on the
machine. The CPU time of one tree thus varies by a fifth from run to run.

Two further runs on 8 cores shared the machine with synthesis, layout and
frame-error jobs, so their CPU time is not comparable with the quiet runs.
The run of release 1.0 with the opens check and the rounding change of the
ingress scaling took 8,187 s of CPU time in 2,869 s and failed one check of
438: the prove task of ``formal/llr_mem`` stopped in sby with "no such
table", because the prove and cover tasks of one proof file shared a work
prefix and created their status database at once. Every task now has a
prefix of its own (``formal/run.sh``), and no later run failed there. The run
of the RTL with bit-flip retries passed all 551 checks in 2,431 s, with
10,300 s of CPU time (172 minutes): ``make test`` 3,324 s, ``make coverage``
5,469 s (builds 3,919 s, runs 1,534 s), ``make formal`` 832 s, ``make
mutants`` 303 s, ``make cases`` 186 s, ``make lint`` 111 s, ``make model``
65 s and ``make elab`` 10 s.

The ring proof took 458 to 557 s of its 900 s time-out in these runs, and
the coverage report of every run was the same as that of the first column.
In the 2-core run the coverage target spent 1,658 s on the four top-level
builds (390 to 466 s each), 1,400 s on the 17 unit builds, 1,209 s on the
139 top-level runs and 43 s on the unit runs. The top-level tests took
2,318 s of the test target and the unit tests 112 s.

The cost came down in three places, and no test, case, mutant row, proof,
coverage run, lint or elab build was dropped or shrunk:

* Coverage builds: a top-level build generated half as much code once the
  bench reached the harness from one place (see Coverage), and the program
  code of the other benches compiles at -O0. A top-level build went from
  about 1,850 s to about 400 s.
* Cases: the model's list decoder indexes its path axis directly and checks
  survivor ranks in one pass, schedules and CRC matrices are built once, and
  the searches for frames of the tail-entry cases draw and decode frames in
  batches, with the random state restored to the first frame not taken.
  Every case file is the same as before.
* Mutants: a killed mutant's run ends at its first failed check, and the
  equivalence proofs are shorter (see Mutants).

The CPU time of a whole run of release 1.0 was 117 to 140 core-minutes, so
only one of those five runs met the target of 120. The largest parts left
are the top-level tests in the simulator, about two thirds of which is its
code builder (``tools/README.rst``), the coverage builds, and the 139
top-level coverage runs in Verilator.

The latest runs, of the tree with bit-flip retries, each from a fresh clone
with an empty HOME, met the target:

=========================== ========= ========== =================== ============
Run                         Checks    Wall       CPU                 Ring proof
=========================== ========= ========== =================== ============
8 cores                     558       666 s      5,170 s (86 min)    not recorded
8 cores, other simulations  558       800 s      5,905 s (98 min)    323 s
8 cores                     560       704 s      5,460 s (91 min)    292 s
2 cores (``taskset``)       560       2,633 s    5,249 s (87 min)    312 s
=========================== ========= ========== =================== ============

In the 2-core run ``make test`` took 1,545 s of CPU time, ``make coverage``
2,955 s, ``make formal`` 422 s, ``make mutants`` 158 s and the other targets
169 s together.

The ring proof does the same work in every run and took 458 to 557 s in the
runs of release 1.0, so the machine of these runs was faster, and part of the
drop in CPU time is the machine's rather than the tree's (see Known issues).

Frame-error rate of the RTL
---------------------------

``make fer-rtl`` measures the frame-error rate of ``cfec_top`` itself at
L = 8, outside CI. Verilator builds the top with the behavioural macro
models, and a C++ testbench in ``dv/fer`` plays the software and a memory of
fixed latency. Every frame is posted as a decode descriptor with its LLRs in
memory, and its completion record and payload are read back through the
rings. The frames are those of ``make fer`` (same channel, quantization,
seeds and chunks), so the floating-point CA-SCL, the model's fixed point and
the RTL decode the same noise. A frame is correct only when its record holds
OK and the written payload equals the transmitted one.

Each frame is decoded twice by the RTL and by the fixed-point model, with
tail mode off and in tail mode. For the tail-mode pass the testbench writes
one tail entry (T, FORKS and up to eight S) before it enables the rings, and
sets TAIL_EN on every descriptor. It uses entry 5, so that a wrong entry
stride would read an empty entry and show up against the model. The entries
come from the configured code set in ``dv/model/code_set.py``, which
``FER_TAIL_TABLE`` in the Makefile names. The points run from one clearly
above FER 1e-2 to the first point where all five curves (float, and fixed
point and RTL in both modes) are below it.

The RTL must decide every frame as the model does in the same mode. A frame
that the model decodes must come back OK with the model's payload, and any
other frame must come back CRC_FAIL. A frame that does not is printed with
its code, mode, Es/N0, seed, chunk, index and both results, and fails the
run.

With tail mode off, Es/N0 at FER 1e-2, 4,000 frames per point, seed 1:

====== ========= ========= ========= ======= ======
Code   Float     Fixed     RTL       Gap     Result
====== ========= ========= ========= ======= ======
DCI    -7.29 dB  -7.26 dB  -7.26 dB  0.02 dB PASS
UCI    -6.05 dB  -6.05 dB  -6.05 dB  0.00 dB PASS
====== ========= ========= ========= ======= ======

The gap is taken between the RTL and the floating-point CA-SCL, and its limit
is 0.25 dB.

In tail mode, on the same frames, with the entries of the configured code
set:

====== ==== ======================== ===== ========= ========= ======= ======
Code   T    S                        FORKS Tail off  Tail on   Loss    Result
====== ==== ======================== ===== ========= ========= ======= ======
DCI    44   469, 473, 483, 485, 496  1     -7.26 dB  -7.20 dB  0.06 dB PASS
UCI    48   none                     1     -6.05 dB  -5.99 dB  0.06 dB PASS
====== ==== ======================== ===== ========= ========= ======= ======

The loss is taken between the RTL's two curves, and its limit is 0.1 dB.
Over the points of each code, the RTL lost 55 frames only in tail mode and 7
only with tail mode off on DCI, and 46 and 1 on UCI. Tail mode cuts the
decode cycles from 445 to 372 on DCI and from 1,170 to 1,118 on UCI. The
model's fixed point gives the same crossings in both modes, and the RTL
decided every one of the 64,000 frames (16,000 per code and mode) exactly as
the model did.

The UCI entry was stepped back from T = 62 with S = 962, 964, which lost
0.16 dB on the same frames (-5.89 dB in tail mode). Its crossing loss in the
model is in the model document (``make fer``).

The second run of ``make fer-rtl`` sets RETRIES = 8 on every descriptor and
also compares ATTEMPT, CYCLES and the two retry counters with the model, in
chunks of 250 frames. It starts 0.25 dB lower on each code and stops by the
same rule. Both codes ran in full, 4,000 frames a point in each mode. The
DCI ran on the RTL as it is, and the UCI on the RTL with retries before two
later timing changes (the rounding decode of the ingress scaling and the CRC
kind register of the encoder), neither of which changes a decision or a cycle
of a decode:

====== =================================== ========= ========= ================
Code   Points (Es/N0)                      Tail off  Tail on   Frames equal
====== =================================== ========= ========= ================
DCI    -8.00, -7.75, -7.50, -7.25 dB       -7.38 dB  -7.31 dB  32,000 of 32,000
UCI    -6.75, -6.50, -6.25, -6.00 dB       -6.09 dB  -6.03 dB  32,000 of 32,000
====== =================================== ========= ========= ================

The crossings of FER 1e-2 are those of the RTL, and they equal the model's in
both modes. Against the RETRIES = 0 run above, the gain is 0.12 dB (tail
off) and 0.11 dB (tail on) on the DCI and 0.04 dB on the UCI in both modes,
the UCI figure within the error of one crossing at 4,000 frames. The DCI run
took 27 minutes and the UCI run 81 minutes, each on two processes on a
loaded machine.

Stream input, blind search, encoding, bus backpressure and error paths are
not part of this measurement and are covered by ``make test``. A run of
both codes takes 20 to 30 minutes on three processes, depending on the load
of the machine, after the build of the harness.

Gate-level simulation
---------------------

``make gls`` runs top-level tests on the synthesized netlist of the default
build at L = 8, outside CI. The netlist is ``build/synth/default_L8/netlist.v``
of ``make synth``, or the one that ``GLS_NETLIST`` names, such as a routed
netlist. The runs below were made on the netlist of ``make synth`` of the
current RTL (708,900 cells with 104,722 flops, and 26 macros), the netlist
of the current layout. A
netlist is read as synthesis wrote it, with the ASAP7 RVT cell models of the kit and the
behavioural macro models of ``dv/macros`` in place of ``rtl/``. The testbench
is the one of ``make test``. It still reads ``cfec_pkg`` for its types, and
the define ``CFEC_GATE_LEVEL`` drops the parameters of its ``cfec_top``
instance, because the netlist has them built in. No delays are annotated, so
every cell switches in zero time. Every flop and every macro output starts
unknown.

The runs are listed in ``dv/tests/gls.txt``. A case run checks every record
and payload against the model's case file, as on the RTL. A run named
``gls_NAME`` takes the seed and arguments of ``NAME`` in the regular list,
and ``make gls`` then runs ``NAME`` on the RTL and compares the ``CFEC_`` and
``TEST`` lines of the two logs. They hold the CYCLES of every record and the
cycle at which the test ended, so the netlist must also match the RTL cycle
for cycle on those.

=============================== ========================= ====== ======
Run                             Content                   Cycles Result
=============================== ========================= ====== ======
``gls_top_reset_from_x``        reset from unknown state  1,829  pass
``gls_reset_from_x_one_cycle``  the same, one reset cycle 1,822  pass
``gls_top_registers``           register map              18,699 pass
``gls_top_dci_noiseless``       DCI decode                3,539  pass
``gls_top_uci_noisy``           UCI decode on AWGN        7,257  pass
``gls_top_random``              mixed codes               14,897 pass
``gls_top_stream_basic``        stream input              3,625  pass
``gls_top_bus_errors``          AXI error responses       3,018  pass
``gls_top_blind_random``        blind search              35,022 pass
``gls_top_seg_mixed``           segmented uplink          22,321 pass
``gls_top_enc_loop``            encode, then decode       13,207 pass
``gls_top_enc_mixed``           encode                    9,413  pass
``gls_top_tail_random``         tail mode                 17,021 pass
``gls_top_reset_random``        reset in mid-traffic      18,616 pass
=============================== ========================= ====== ======

Every run passes, and the cycle lines of the 13 runs named after a test of
the regular list equal those of the RTL runs. The netlists of release 1.0
(702,312 cells) and of the RTL with retries before the ID moved to 1.1
(706,478 cells) gave the same table. The runs on the current netlist were
made with two jobs beside a layout run.

Reset from unknown state
~~~~~~~~~~~~~~~~~~~~~~~~

``top_reset_from_x`` runs in ``make test`` on the RTL, and as
``gls_top_reset_from_x`` on the netlist. The test makes the first reset of
the run itself, while every flop and macro output is still unknown.
``i_rst_n`` is low from time 0 for 8 cycles (``+reset_cycles``), because the
specification sets no minimum. In each cycle of the reset every ready and
valid output must be 0. The test then reads ID in the second cycle after the
release and expects 0xCFEC0101, reads every register against its specified
reset value, and idles for 1,000 cycles.

The harness checks 14 control outputs in every cycle out of reset, from the
first cycle after the release: ``o_axil_awready``, ``o_axil_wready``,
``o_axil_bvalid``, ``o_axil_arready``, ``o_axil_rvalid``, ``o_axi_awvalid``,
``o_axi_wvalid``, ``o_axi_wlast``, ``o_axi_bready``, ``o_axi_arvalid``,
``o_axi_rready``, ``o_llr_tready``, ``o_irq_cpl`` and ``o_irq_err``. An
unknown value fails the test, and the log gives the number of cycles in which
each output was unknown. The same check runs in every top-level test. The
AXI4-Lite master also fails on unknown R data or B and R responses.

On the RTL and on the netlist all 14 outputs were known in all 1,816 cycles
checked, and ID and every reset value read as specified. The first run of the
test found ``o_axi_wlast`` unknown while WVALID was low, because it came
straight from the unreset storage of the W output queue of ``cfec_dma_wr``.
The output is now gated with WVALID. ``gls_reset_from_x_one_cycle`` holds the
reset for a single cycle and passes on the netlist. A copy of the earlier
netlist in which the ``irq_cpl_r`` flop of ``cfec_irq`` holds its own value instead of
resetting failed ``gls_top_reset_from_x``, with ``o_irq_cpl`` unknown in all
1,816 cycles.

The timing of the netlist is not simulated. Setup and hold are left to
static timing, and the routed netlist has not been run.

Cross-check with sionna
-----------------------

``make crosscheck`` compares the model with sionna 2.2.0 (the package
sionna-no-rt), a second implementation of the 5G polar encoder, rate matching
and list decoder, outside CI. On its first run the target creates a virtual
environment in ``build/crosscheck-venv`` and installs the pinned packages of
``dv/crosscheck/requirements.txt``. sionna 2.2 runs on PyTorch. PyPI serves
torch for Linux x86-64 only as the CUDA build, so the environment takes about
6 GB, most of it CUDA libraries that the CPU run never uses. The scripts run
one thread per process, at most four processes. The whole target takes about
25 minutes on the shared machine.

Encoder
~~~~~~~

``dv/crosscheck/compare_encoder.py`` encodes every code with four random
payloads and random RNTIs in the model and through sionna, and compares the
codewords bit for bit. The codes are 536 on and next to the thresholds of N,
the rate-matching mode and the puncture pre-freeze (including both target
codes), and 3,000 random ones (seed 1). sionna limits them to unsegmented
codes with E up to 576 on the downlink and 1,088 on the uplink. The script
fails on any difference it cannot explain and when a group below has no code.

sionna's Polar5GEncoder leaves out the leading ones and RNTI scrambling of
the DCI CRC, the PC bits and segmentation, so the script builds the
reference from sionna's parts:

* the downlink CRC is sionna's CRC24C over 24 ones and the payload, with the
  RNTI added to the last 16 bits in the script (clause 7.3.2), because
  sionna's DCI has neither;
* uplink codes with A from 12 to 19 get their K + 3 information and PC
  positions from a sionna encoder of the same K + 3 (uplink A + 3, or
  downlink A - 15), where that code has the same N and mode;
* PC positions and values are written in the script from clause 5.3.1.2 on
  sionna's reliability order, because sionna has no PC bits.

Input interleaving, the frozen set, the polar transform, sub-block
interleaving, bit selection and the channel interleaver are sionna's. For the
codes without PC bits the script also checks that these steps, fed with
sionna's own CRC, give sionna's own encoder output.

The same codes check the model's rate recovery. Random LLRs from -31 to 31
go through the model's ``recover``, and every entry of the N-entry buffer is
compared with sionna's map from rate-matched index to codeword position.
Repeated LLRs are added in arrival order and saturated at each addition, and
unfilled positions hold 0 (punctured) or +31 (shortened), as the interface
specification requires under "Rate recovery".

======== ========== ======== =========== ======== ========== =========
Link     Puncture   Shorten  Repetition  With PC  PC bit by  Codewords
                                         bits     row weight
======== ========== ======== =========== ======== ========== =========
Downlink 975        526      433                             7,736
Uplink   390        588      624         499      348        6,408
======== ========== ======== =========== ======== ========== =========

All 14,144 codewords and recovered buffers of the 3,536 codes matched. In 18
puncturing codes sionna's frozen set differs from the model's, and there the
model follows clause 5.3.1.2, which freezes ``J(0)`` to ``J(N-E-1)`` and indices 0 to
``ceil(3N/4 - E/2) - 1`` (or ``ceil(9N/16 - E/4) - 1`` for E below 3N/4),
with ``J`` the sub-block pattern of length N from clause 5.4.1.1. sionna
deviates in two ways:

* it ends the run of frozen low indices one index early, which changes the
  frozen set in 16 codes (for example DL A = 40, E = 192 leaves u index 95
  unfrozen);
* it takes ``J`` from a sub-block pattern of length ``32 ceil((N-E)/32)``
  instead of N, which changes it in 2 codes (DL A = 100, E = 289 freezes u
  index 222 and leaves 372 unfrozen).

The script accepts a difference only when the clause's reading gives the
model's set and sionna's reading gives sionna's. The other steps of those
codes are compared on the model's frozen set. For 92 of the 499 codes with PC
bits no sionna code of the same K + 3, N and mode exists, and their frozen
set is the model's, so only the PC bits and later steps are checked there.

Frame-error rate
~~~~~~~~~~~~~~~~

``dv/crosscheck/compare_fer.py`` runs the model's floating-point CA-SCL
through ``dv/model/fer.py`` and sionna's Polar5GDecoder (SCL, L = 8, CRC-aided)
on the same frames: BPSK over AWGN, seed 1, 20,000 frames per point on a
0.25 dB grid. sionna reads the frames that ``fer.py`` draws for each chunk,
and the script first checks that it reproduces them. A downlink frame is
handed to sionna with its LLR signs flipped on the fixed codeword by which
the model's codeword (CRC with leading ones and RNTI) differs from sionna's,
which leaves the noise unchanged. A sionna frame counts as an error when its
CRC fails or its payload differs.

Es/N0 at FER 1e-2:

====== ================== ========== =======
Code   Model float CA-SCL sionna SCL Gap
====== ================== ========== =======
DCI    -7.31 dB           -7.28 dB   0.02 dB
UCI    -6.01 dB           -5.99 dB   0.02 dB
====== ================== ========== =======

The gap is taken before rounding. sionna has slightly more frame errors at every point (for example 208 against
190 of 20,000 for UCI at -6.0 dB). Its decoder is not the same algorithm: it
decodes Rate-1 nodes with one flip per path instead of an exact list step,
and it clips LLRs at 30. The specification sets no limit on this gap. The
model's float figures differ from those of ``make fer`` (-7.29 dB and
-6.05 dB) by about the noise of a 4,000-frame crossing.

Equivalence
-----------

``make eqcheck`` and ``make eqcheck-units`` prove netlists equal to the RTL
with the equivalence checker, outside CI. The whole-top and unit runs below
are of the current RTL, with bit-flip retries, and the proof in pieces is of
release 1.0. Against the RTL, the checker reads
the same files, parameters and cell libraries as synthesis, takes the stages
that synthesis wrote as hints, and compares the two macros at their pins.
Registers may be merged or dropped. A netlist passes when every state it can
power up in behaves as some power-up state of the RTL under the one clock
``i_clk``. Where the elaborated RTL holds an x, such as a read past the end of an
array (the fetch address of ``cfec_jobq_fetch``, the table read of
``cfec_codecon_enc``, the round-robin pointers of the DMA), the netlist may
take any value there. Units without an x are proved with no value left free. The
target prints a PASS line only for a proof, so a budget that runs out, a
missing input or an undecided point is a FAIL.

``make eqcheck`` proves the netlist of ``make synth`` of each of the three
builds at L = 8 against the RTL. Two more steps take each layout of
``PNR_BUILDS``, by default one of each build. The routed netlist
(``6_final.v`` of the layout in ``build/pnr/NAME``) is proved against the
netlist that its layout started from (``1_2_yosys.v`` beside it), flip-flop
by flip-flop from the first cycle. A step between them checks that this is
the same file as the netlist of ``make synth``. The three passes together
give the routed netlist against the RTL.

``make eqcheck-top`` proves a second whole-top netlist, that of ``make
synth-hierarchical``, in pieces (see Whole top in pieces), and ``make
eqcheck-top-routed`` is the routed step for a layout of that netlist.

Whole top
~~~~~~~~~

The netlists of ``make synth`` pass against the RTL in all three builds, on
6 threads with ``golden_x: dont_care`` (one run of ``make eqcheck`` on the
RTL of release 1.1):

=========================== ======== ========= ======= ======= =======
Build                       Cells    Registers Points  Time    Memory
=========================== ======== ========= ======= ======= =======
default                     708,900  104,722   6,246   176 s   12.0 GB
decoder-only                620,047  92,573    6,246   159 s   13.3 GB
without tail mode           676,107  100,347   6,246   331 s   11.9 GB
=========================== ======== ========= ======= ======= =======

The points are the 308 outputs and the 5,938 pins of the 26 macros. Earlier
runs of the same netlists took 177 to 346 s and up to 13.0 GB, and the
netlist of the RTL before the ID moved to 1.1 (706,478 cells) passed in the
same way (179 s, 12.0 GB). The target gives these proofs 6 threads and 20 GB, because
the checker needs the stages of synthesis and cannot read them within the
default 6 GB. Earlier runs on the netlist before the ring fixes of the job
queues show this. With 4 threads and 6 GB the checker ran out of memory
after 115 s, and with 9 GB and 30 minutes it peaked at 7.4 GB and ended
after 1,767 s with no answer. Without the hints it found no relation between
the registers of the two designs.

Whole top in pieces
~~~~~~~~~~~~~~~~~~~

This proof was the route to the whole top while the flat proof gave no
answer, and it has not been run on the RTL with retries. ``make
synth-hierarchical`` synthesizes the default build at L = 8 with the
18 units of ``SYNTH_UNITS`` kept as modules of the netlist. A kept unit has
the ports of its RTL, and synthesis neither moves logic nor folds constants
across them, but each unit is built where it stands under the timing of the
whole top. The run gave 727,375 cells, 104,664 registers and +87 ps. This is
a netlist of its own, and not the netlist of ``make synth``,
which ``make pnr`` lays out and ``make gls`` runs.

``make eqcheck-top`` proves this netlist in 19 pieces, each against the RTL
with the parameters of the default build:

* the logic of ``cfec_top`` between its ten units, with every unit a black
  box in both designs;
* the logic of ``cfec_dec_core`` between its eight units, with those units
  black boxes;
* each of the 17 other units, taken out of the netlist with its own cells.

A black box is compared at its pins. Every input pin of a unit instance is a
compared point, and its outputs are the same free inputs in both designs. A
unit passes as a box only when the netlist holds it exactly once under its
parent, so the pieces cover every cell of the netlist. Before the glue
proofs, the target plants two faults in a copy of the netlist (two bits of
the interrupt-clear input of ``cfec_irq`` swapped in ``cfec_top``, and one
AND gate of ``cfec_dec_core`` turned into an OR gate). That step passes only
when both glue proofs find them, and both did.

The claim is that of the other proofs against the RTL. Each piece shows that
every state its netlist can power up in behaves as some power-up state of
its RTL, for any inputs, with the unit outputs of the glue proofs free. We
take the 19 pieces together as the proof of the whole netlist against the
whole RTL, under the same claim.

Every piece ran on 2 threads with a 30-minute, 6 GB budget on the shared
machine (``make eqcheck-top EQCHECK_THREADS=2 EQCHECK_WALL_S=1800``). The
stages of the hierarchical run describe the whole top, and the checker could
not use them for any piece, so every piece was proved without hints.

======================== ======= ========== ====================== ======= =======
Piece                    Points  x free     Result                 Time    Memory
======================== ======= ========== ====================== ======= =======
``cfec_top`` glue        7,323   no         equivalent             1 s     0.2 GB
``cfec_dec_core`` glue   16,883  no         equivalent             7 s     0.6 GB
``cfec_seq``             118     no         equivalent             1 s     0.1 GB
``cfec_llr_mem``         8,336   yes        equivalent             43 s    1.5 GB
``cfec_array``           2,066   no         equivalent             12 s    0.6 GB
``cfec_psum``            256     no         equivalent             41 s    1.1 GB
``cfec_metric``          \-      no         no answer, 486 open    1,798 s 2.2 GB
``cfec_tail``            564     no         equivalent             68 s    0.7 GB
``cfec_sorter``          121     no         equivalent             3 s     0.2 GB
``cfec_decmem``          1,240   no         equivalent             14 s    0.7 GB
``cfec_decision``        511     yes        equivalent             80 s    1.7 GB
``cfec_ingress``         455     yes        equivalent             126 s   1.2 GB
``cfec_codecon``         600     yes        equivalent             52 s    1.2 GB
``cfec_dma``             1,330   yes        equivalent             22 s    0.7 GB
``cfec_jobq``            943     yes        equivalent             15 s    0.7 GB
``cfec_regs``            2,134   yes        equivalent             10 s    0.6 GB
``cfec_encoder``         329     yes        equivalent             167 s   1.8 GB
``cfec_irq``             6       no         equivalent             1 s     0.1 GB
``cfec_dec_ctl``         899     no         equivalent             6 s     0.6 GB
======================== ======= ========== ====================== ======= =======

"Points" counts the compared outputs, macro pins and unit input pins. The
``cfec_metric`` row is of the first run of the target. The run that gave the
other rows left it out (``SYNTH_UNITS`` without it) to save its 30 minutes,
on an unchanged netlist and script. The open points that the checker names
first are bits of ``part_zero_r``, the partial sums of the metric unit, which
were also among the open points of ``cfec_dec_core`` as a whole. A second
run with the stages of the unit's own ``make synth-units`` run as hints had
3,908 points open after 1,787 s at 3.0 GB, since those stages are of another
netlist. The chain from this netlist to the RTL is therefore complete but
for ``cfec_metric``.

Units
~~~~~

``make eqcheck-units`` proves each unit of ``make synth-units`` against its
RTL, with the parameters of the default build (L = 8, ``ENCODER`` = 1,
``TAIL`` = 1). Each unit is synthesized alone, so these are netlists of their
own synthesis runs, not parts of the whole-top netlist. The list holds
``cfec_dec_core`` as a whole, every unit under ``cfec_top`` and every unit
under ``cfec_dec_core``. The rows below are of one run of the target on the
RTL with bit-flip retries just before the ID register moved to 1.1, which
changes only the read data of ``cfec_regs``, on a machine running nothing
else. Every unit is proved with no reset assumed, and all 18 proofs pass.

Under the default budget of 4 threads and 6 GB the checker ran short of
memory on ``cfec_dec_core`` and ``cfec_encoder`` while it read the stages of
synthesis, found no relation between the registers and gave no answer
(``cfec_dec_core`` 418 s at 4.3 GB, ``cfec_encoder`` 113 s at 4.6 GB). The
target therefore gives these two units 6 threads and 16 GB, and their rows
are of a second run of the target with that budget:

======================== ======== ========= ======= ========== ======= =======
Unit                     Cells    Registers Points  x free     Time    Memory
======================== ======== ========= ======= ========== ======= =======
``cfec_dec_core``        389,545  43,661    5,718   yes        200 s   8.5 GB
``cfec_seq``             769      156       120     yes        0 s     0.2 GB
``cfec_llr_mem``         53,751   8,408     8,336   yes        13 s    1.9 GB
``cfec_array``           41,560   2,066     2,066   no         9 s     1.0 GB
``cfec_psum``            52,749   10,480    256     no         7 s     1.2 GB
``cfec_metric``          174,939  14,458    830     no         62 s    3.4 GB
``cfec_tail``            37,680   2,511     564     no         12 s    1.0 GB
``cfec_sorter``          3,677    362       121     no         3 s     0.3 GB
``cfec_decmem``          18,042   2,552     1,240   no         3 s     0.6 GB
``cfec_decision``        40,236   7,874     522     yes        15 s    2.2 GB
``cfec_ingress``         98,933   18,119    455     yes        22 s    3.2 GB
``cfec_codecon``         41,906   9,198     600     yes        8 s     1.8 GB
``cfec_dma``             37,979   9,929     1,330   yes        5 s     1.1 GB
``cfec_jobq``            18,225   4,872     948     yes        6 s     0.9 GB
``cfec_regs``            11,790   2,365     2,134   yes        2 s     0.5 GB
``cfec_encoder``         61,987   6,155     329     yes        55 s    5.5 GB
``cfec_irq``             177      30        6       no         0 s     0.2 GB
``cfec_dec_ctl``         11,686   3,300     925     yes        2 s     0.5 GB
======================== ======== ========= ======= ========== ======= =======

"Points" counts the compared outputs and macro pins. "x free" marks the units
where an x of the RTL may take any value. On release 1.0, ``cfec_dec_core``
(387,344 cells) had 1,180 points open after 30 minutes at a peak of 6.8 GB.

The unit proofs leave out:

* the logic of ``cfec_top`` between the units, which holds no registers;
* the decoder-only build and the build without tail mode, which ``make
  eqcheck`` proves as a whole, and the sizes L = 2 and 4;
* the netlist of ``make synth`` itself, which is a synthesis run of its own.

A planted fault checks that both kinds of proof can fail. ``make
eqcheck-units`` first turns one AND gate of a copy of the ``cfec_regs``
netlist into an OR gate, and passes this step only when the proof against the
RTL and the proof against the original netlist both find the difference.

Routed netlist
~~~~~~~~~~~~~~

The routed netlist holds the buffers, resized cells, clock-tree buffers and
hold buffers of the layout. Fill, tap and decap cells are not written to
``6_final.v``, so every cell it holds is an ASAP7 RVT cell of the synthesis
libraries or a macro. A trial layout of ``cfec_regs`` alone (15,654 cells,
4,111 of them buffers) passed against its synthesized netlist (6,736 points,
2 s) and against the RTL (2,134 points, 10 s) with the same proofs.

The routed netlist of the release layout with a 60 ps hold margin (the last
of the three runs in the design notes, 1,134,914 cells) passed against the
netlist that its layout started from, which is byte for byte the netlist of
``make synth``, with 214,032 points (flip-flop inputs, outputs and macro pins)
in 15 s and 3.2 GB (the routed step of ``make eqcheck``). The layout that
gives the figures of the design notes (30 ps hold margin) was overwritten by
that run and has not been proved. In a routed netlist of an earlier
netlist, the same proof found one AND gate turned into an OR gate in a copy,
in 72 s.

The routed netlists of the current layouts (the design notes, Layout)
passed against the netlists that their layouts started from, each byte for
byte the netlist of ``make synth`` of its build, in the same run of ``make
eqcheck`` as the table above:

=========================== ======= ======= =======
Layout                      Points  Time    Memory
=========================== ======= ======= =======
default                     215,690 13 s    2.7 GB
decoder-only                191,392 13 s    2.5 GB
without tail mode           206,940 14 s    2.7 GB
=========================== ======= ======= =======

The chain from the routed netlist to the RTL is therefore complete in every
build. A layout of the default build with a 30 ps hold margin passed the
same steps twice (215,690 points, 13 s and 14 s).

``make eqcheck-top-routed`` proves the routed netlist of a layout of the
hierarchical netlist (``make pnr PNR_BUILDS=default_L8_hierarchical``)
against that netlist, flip-flop by flip-flop, after checking that the layout
started from the netlist that ``make eqcheck-top`` proved. Neither the layout
nor this step has been run, because the layout takes about 16 minutes and
10 GB of a machine that was shared with other runs. As a trial of the step
alone, a flat copy of the hierarchical netlist, written by the router's own
netlist reader with no layout step, passed the same proof against the
hierarchical netlist (215,574 points in 45 s, 2.0 GB), and a copy of it with
one AND gate turned into an OR gate failed it.

Known issues
------------

This is the one list of failing tests, missed targets, features left out and
weaknesses found by review or probe.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - CPU time of a CI run
     - The target is 120 minutes of CPU time for one ``.ci/run``. The four
       latest runs of the tree with retries took 86 to 98 minutes on 8 and
       on 2 cores (see CI run). They ran on a machine on which the ring proof
       took about half the time it took in the runs of release 1.0, which
       needed 117 to 140 minutes, so the target can still be missed on a
       slower machine. No run of the current tree was made on one.
   * - Margin of the ring proof
     - The prove task of ``formal/rings`` takes 631 s alone on one core and
       715 s with the other core of a pair loaded, against its 900 s time-out
       (see Proofs). No split into tasks that stand on their own, and no
       other engine, was faster. In CI it runs at a higher priority than the
       other targets, and took 458 to 557 s in the CI runs of release 1.0,
       719 s in an earlier 8-core run, and 292 to 323 s in the latest
       8-core and 2-core runs (see CI run).
   * - Encoder throughput
     - One encode job runs at a time, and the next payload read waits for
       the previous write. At the top a DCI job takes 117 cycles and a UCI job
       150 (``top_enc_throughput``), against 13.5 and 32 cycles at 32 bits per
       cycle. The transform itself runs at 32 bits per cycle.
   * - Segmented jobs
     - The second code block of a segmented job is built into its own context
       with the same code as the first, and it is still decoded when the
       first block fails. Both cost cycles and a context, not results. The
       decode of the second block keeps the core busy for one block's decode
       cycles, 861 for A = 361, E = 1,089 and 1,580 for A = 1,013, E = 2,048
       at L = 8 (``make test``, ``top_seg_fail_cycles``), which delays the
       failing job's record and the next job's decode. Skipping it would save
       at most that, less the decision time of the first block. The design
       notes give the reason it is kept.
   * - Whole-top synthesis margin
     - With the constraints of the layout, ``make synth`` meets 3,125 ps on
       the current RTL in the default build by 148.2 ps, in the build without
       tail mode by 163.5 ps and in the decoder-only build by 57.8 ps. Three
       misses on the way were fixed in the RTL without changing a cycle (the
       rounding decode of the ingress scaling, -29.6 ps, the CRC kind of the
       encoder, -129.6 ps, and the head of the encoder's row queue, -57.5 ps),
       and the decoder-only build of release 1.0 missed by 2.6 ps with these
       constraints. A small change elsewhere in the design moves these
       figures by 100 ps and more. The change of the ID register's value
       alone moved them from +94.6, +91.1 and +2.2 ps to the figures above. The reset is left untimed in synthesis
       (``syn/cfec.sdc``) until its buffer tree is built at placement, and the
       layout times it from clock tree synthesis on.
   * - Later hardware features
     - Early termination of hopeless blind candidates by a metric threshold
       is specified (interface specification) and modelled, with its search
       of P and THETA (``make etsearch``), but not built in the RTL, so it has
       no top-level test yet. The search kept a state for DL 40/216 only,
       which saves 0.2 of 356 cycles a candidate, and its crossing loss has
       not been measured, so every code keeps THETA at 0. PBCH soft
       combining across bursts is specified and modelled, with its
       frame-error and false-alarm runs (``make fer-pbch``), but not built in
       the RTL, so ``CAP.PBCH`` reads 0, a PBCH descriptor completes with
       PARAM_ERR and its top-level tests are planned. py3gpp checks the
       model's PBCH encoding only with payload bits 29 to 31 at 0 and its
       decoding only for L_max 8, so those bits and the descrambling for
       L_max 4 and 64 are checked against positions typed from table 7.1.1-1
       of TS 38.212 and the model's own noiseless loop. Not built: a second
       decode pipeline with two candidates in flight, and a run-time list
       size of 16.
   * - False alarms with retries
     - In the model (``make fer``) RETRIES = 8 raises the CRC11 false-alarm
       rate of the UCI on noise-only input from 3.9e-3 to 3.4e-2, against a
       gain of 0.03 dB at FER 1e-2. The DCI passed 8 of 100,000 noise-only
       frames on eight RNTIs at RETRIES = 8, above the 3.5 that the count of
       paths with a passing CRC prefix predicts. No cause has been found.
   * - Stops seen only through timing
     - ``top_retry_stop`` shows that the next job was stopped and restarted
       from the records and their cycles, not from a signal of the core. The
       blind candidate's LLR read error of ``retry_events`` is not certain to
       fall while the retries run, and no test rewrites the RNTI table while a
       retry decodes.
   * - Shifted step that discards nothing
     - A retry whose shifted step discarded nothing would repeat the first
       pass in the RTL, where the specification's rule leaves no survivor. A
       flip list never names such a step, so no test reaches it.
   * - Reset during a retry in the decision bench
     - The decision bench resets the unit in mid-job only on a job with no
       retry due, and before any end capture of a retry. Its checks show that
       ``o_retry_valid`` and ``o_stat_retry`` stay low in and after a reset,
       but no test cuts a retry request or a retry count that was about to be
       raised.
   * - Log size of a hung mutant
     - A mutant that runs to the wall-clock limit can fill its log with one
       assertion message a cycle. One run wrote 10.6 GB in 15 minutes before
       the job-pipeline bench got its cycle limit.
   * - Order of repeated uplink LLRs at the top
     - The order of the saturating sum matters only where one position
       receives three or more LLRs of mixed signs, which needs E above 2N.
       The ingress bench checks the order of arrival at several thousand
       such positions in each seed (``unit_ingress``, ``unit_ingress_seed2``),
       and fails when its expected buffer is summed in k order. No top-level
       case has such a position, so the case files of ``make cases`` come
       out the same when the model adds in k order.
   * - Limits of the cover points
     - Which block of a segmented decode failed, and the N and mode of an
       encode job, come from the model's lines of the case file rather than
       from anything seen at the ports. The jobs that pass on an RNTI they
       were not sent on have LLRs erased where the two codewords differ, and
       no noisy case reaches that point. A job that writes nothing cannot
       count as held by a full ring. Several points are hit by one test only
       (N = 32 through the encoder, segmented decode and both encode kinds
       held by a full ring, the one-block points, the stream-frame points).
   * - Layout checks left out
     - The router's own DRC is the only rule check. KLayout's DRC of the GDS
       is not run, opens are checked by the router's wiring check alone, and the macro hook
       rests on the pin patterns seen in these runs rather than on a rule.
   * - Independent check of puncturing, shortening, channel interleaving and
       PC bits
     - Partly open. sionna matches the model's encoder and rate recovery
       on 3,536 unsegmented codes, puncturing, shortening and channel
       interleaving included (``make crosscheck``, outside CI, about 6 GB of
       packages). sionna has no PC bits, so they are checked only against the
       cross-check script's own reading of TS 38.212 clause 5.3.1.2, and for
       92 of the 499 PC codes the frozen set is the model's. Segmentation has
       no independent check. sionna 2.2.0 builds the puncture frozen set
       differently from clause 5.3.1.2 in 18 of the codes (see Cross-check
       with sionna), and the script accepts only that difference.
   * - Margin of the tail entries
     - The configured entries hold 0.1 dB at the FER 1e-2 crossing on two
       seeds of 20,000 frames per point in the model (``make fer``), and the
       RTL decides every frame of the two target codes as the model does
       (``make fer-rtl``). The other six codes are measured in the model only.
       DL 60/864 has the least margin (0.098 dB on one seed), and the paired
       bound at the tail-off operating point, which first chose the entries,
       was optimistic where the tail-mode curve is flatter. UL 100/576 runs
       with tail mode off (T = 0), because every state of its search lost
       more than allowed. On a fresh frame set (seed 11) the paired check of
       the search fails on UL 16/216 and UL 200/1024 by about 1% of the
       allowed excess (reference model, "Tail-mode entries"), although their
       losses at the crossing stay within 0.1 dB.
   * - Fork caps of 2 and 3 at the top level
     - In ``top_tail_forks`` no record depends on FORKS of 2 or 3, because
       capping changed about one frame in a hundred in the model at those
       values. Both values are checked bit for bit against the model in
       ``unit_core_tail_l8`` and ``unit_metric_l8``.
   * - Tail entry of block 0 in segmented jobs
     - In the tail_segmented case, leaving tail mode out of block 0 changes
       no record, so the use of the entry by block 0 is checked through
       CYCLES (``top_tail_segmented``) rather than through a decision.
   * - Scope of the ring proof
     - The ring proof leaves out ring clears, changes of ring size and base
       while a ring runs, stream jobs, segmented jobs, descriptors of more
       than two candidates, and the decoder-only and no-tail builds. Ring
       clears are checked only in simulation (``unit_jobq``,
       ``unit_jobq_cases``, ``top_ring_move`` and ``top_cpl_clear_halted``
       tests), and the bounded wait of a descriptor (``progress_a``) only in
       ``unit_rings_sva``.
   * - Scope of the memory ownership proofs
     - The read-back of ``formal/llr_mem`` is proved for stages 1 to 5 (codes
       up to N = 64). The SRAM macros and the row memories of ``cfec_decmem``
       are black boxes in the proofs, so their data is checked by the unit
       benches and the top-level tests only.
   * - Encoder output against py3gpp at the top level
     - The top-level encoder tests compare codewords with the model. py3gpp
       is compared with the model's encoder in ``make model`` and
       ``unit_encoder``, not in a top-level test, and it has no puncturing,
       shortening, channel interleaving or PC bits (see the row on the
       independent check).
   * - Descriptor reads in flight at a ring clear
     - The ring-move tests require every descriptor whose read was issued
       before the clear to complete, but a descriptor that was posted and
       not yet read may end without a record. The enable write takes effect
       a few cycles after its AXI4-Lite handshake, so the bench cannot tell
       from the bus whether a read started in those cycles was allowed. The
       tests do not rewrite the tail table or LLR_SCALE around the clear, so
       the values taken by a descriptor that returns after the clear are not
       checked at the top level.
   * - LLR_SCALE rewritten with jobs queued
     - A job takes LLR_SCALE when CONS moves past its descriptor. CONS is
       not sampled at that edge in ``top_scale_rewrite``, so the test checks
       only that every record matches one of the two values, in ring order,
       and that jobs posted after the queue drained use the new value. A
       design that took the value at another point between the doorbell and
       the record would also pass.
