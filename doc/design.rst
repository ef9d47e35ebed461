Colonsay-FEC design
===================

The block is one clock domain around a decoder job pipeline. Software's
descriptors enter through ``cfec_jobq``, which fetches them over the DMA,
checks them and hands decode jobs in ring order to ``cfec_dec_ctl``. The job
controller runs three stages at once: the next job loads its LLRs
(``cfec_ingress``) and has its code built (``cfec_codecon``), the current job
decodes (``cfec_dec_core``), and the previous job is checked and selected
(``cfec_decision``). Results return to ``cfec_jobq`` in order, which writes the
payload, waits for its B response and writes the completion record.

::

                 AXI4-Lite                         AXI4-Stream LLRs
                     |                                    |
   +-----------+  +--v--------+  jobs   +-----------+  +--v---------+
   | cfec_irq  |<-| cfec_regs |-------->| cfec_jobq |  |cfec_ingress|---+ channel
   +-----------+  +-----------+         +--+-----^--+  +--^---------+   | buffer
                                     jobs  |     |results |loads        |
                                        +--v-----+--+-----+             |
                                        |cfec_dec_ctl|-----> cfec_codecon
                                        +--+-----+---+           | leaves, maps
                                    starts |     | starts        |
                           +---------------v+   +v---------------v+
                           | cfec_dec_core  |-->| cfec_decision   |
                           | seq, array,    |   | CRC, PC, RNTI,  |
                           | sorter, memory |   | selection       |
                           +----------------+   +-----------------+
         cfec_dma (AXI4 master): descriptors, LLRs, payloads and records

Units
-----

Registers and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~

``cfec_regs`` is the AXI4-Lite slave. It takes AW and W in either order, holds
one write and one read in flight, and answers B two cycles after the later of
the AW and W handshakes and R two cycles after AR. Every field that software
writes leaves the unit in one ``regs_cfg_t`` bundle, and hardware state comes
back in ``regs_hw_t``. Ready and valid outputs are gated with the reset input,
so no transfer is accepted in the first cycle of a reset that arrives in
mid-traffic.

``cfec_irq`` holds IRQ_STATUS, applies the enables and coalesces completions by
count and timer. Both interrupt outputs are registered.

Job queues and write-back
~~~~~~~~~~~~~~~~~~~~~~~~~

``cfec_jobq_fetch`` keeps up to two descriptors per request ring in flight and
reads each descriptor with its own 32-byte request. We avoided burst reads of
several descriptors because the DMA's error flag stays set for the rest of a
request, so one bad descriptor would mark its neighbours. Decode and
blind-search descriptors are checked and turned into ``job_t``. A descriptor
read error, a parameter error or an unsupported field makes an empty job that
keeps its place in ring order. Encode descriptors are checked against the
ranges of their link in the same way, with both addresses checked. Every bit of
words 0 and 2 outside TAG, LINK and RNTI is reserved. A segmented uplink encode
descriptor is accepted, because the encoder runs the two blocks itself.

The tail entry and LLR_SCALE are copied at the edge that takes the second beat
of a descriptor, which is the edge that moves CONS past it, and a job without
SCALE_OVR carries the copied FACTOR and SHIFT from then on. The job offered to
the decoder therefore never changes while it waits, and software can tell from
CONS which descriptors a rewrite still reaches.

A ring clear can come while descriptor reads of that ring are in flight. The
fetch unit counts the reads in flight per ring, and at a clear it takes all of
them as stale. Reads return in request order, so the next returns of that ring
are exactly the stale ones. They leave CONS and the read position alone, and
their descriptors still go on as jobs of the old ring. We count rather than tag
each read with an epoch bit, because a one-bit epoch matches again after two
clears and a read can stay out for any number of them.

``cfec_jobq_table`` reads the candidate table of each blind descriptor with one
request on the table client, up to 1 KB, while the previous descriptor's
candidates are still leaving. Here the sticky error flag of the DMA is what we
want, because every entry after a failed beat must get ``TABLE_ERR``. Each
16-byte beat becomes one candidate job with its own A, E, LLR address and result
entry address, checked against the downlink ranges. The candidates carry their
table position and a last flag. ``cfec_jobq`` picks the decode and blind rings
in turn and holds the blind ring until the last candidate of a descriptor has
been dispatched. Every candidate carries the FACTOR and SHIFT of its
descriptor.

``cfec_jobq`` also hands checked encode jobs to the encoder, one at a time. An
empty encode job waits until the encoder has returned its job and then goes
straight to write-back, so encode records stay in ring order. In a build
without the encoder, every encode job that passes the checks completes as
``UNSUPPORTED``. CYCLES of an encode record reads 0.

Write-back is split in two. ``cfec_jobq_result`` takes decode results and
encode completions in turn, stages each job's payload write and its beats, and
queues its completion record. A blind candidate stages its 32-byte result
entry instead, in two beats that place the payload 8 bytes in, and adds to the
descriptor's CAND_PASS, error flag and cycle count. Only the last candidate
queues a record. ``cfec_jobq_cpl`` owns the DMA write client. It issues the
payload writes, waits for their done and then writes each record to the
completion ring, records first when both wait. The next job's payload write
overlaps the current record write. Write dones return in request order, so
the done of the last entry write stands for the whole descriptor and carries
any error of an earlier entry write with it. A record write error halts the
ring with the record latched. ERR_ACK retries the same slot and phase. A clear
of the halted ring also ends the halt, and the retry then goes to slot 0 of the
cleared ring with PHASE 1 once CPL_EN is set.

CPL_EN gates the start of every request on the write client, payload writes
as well as records, and ``cfec_jobq_result`` takes no new job while it is
low. A request already made goes out in full. Only one request at a time can
be waiting for its data, so at most one write reaches the bus after CPL_EN
falls.

Decoder job pipeline
~~~~~~~~~~~~~~~~~~~~

``cfec_dec_ctl`` works in code blocks. An unsegmented job is one block, and a
segmented uplink job is dispatched twice, once per block. Each block takes a
code context (of three) and a channel-buffer half (of two) at its own dispatch,
and the load and the build are issued together. The second block of a job
therefore waits only for a free half, so it loads while the first block
decodes, and the next job loads as soon as a half is free. A decision-memory
slot (of four) is taken when a block's decode starts. Four slots hold the
blocks of two segmented jobs, so one job can be in decision while both blocks
of the next one decode. Decoding starts once the block's load is done, even
while the leaf schedule is still being emitted. The decision of a job starts
when all its blocks have decoded, and one start carries the slots of both.
Empty jobs skip load, build and decode, except that a stream job with a
parameter error gets a drain-only load so that its frame is consumed. The
decision unit releases the context and the decision-memory slot of every
block, first block first. A failed load frees its half inside the ingress.

The unit is split into ``cfec_dec_ctl_dispatch`` (the dispatch register and
the code parameters), ``cfec_dec_ctl_release`` (which context, half and
decision-memory slot each block owns, and the releases the decision owes) and
``cfec_dec_ctl_retry`` (flip lists, attempts and the decoder stop), with the
job table and the decode and decision stages in ``cfec_dec_ctl``.

Retries in the job pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~

For every decision-memory slot we keep the attempt of its block and the flip
list that the core reports with the end capture of attempt 0. A block with
RETRIES above 0 keeps its channel-buffer half after its decode, and the half
goes back with the block's decision-memory release. Blocks without retries
give their half back at decode end as before. At the decision start the
pipeline sets ``retry_due`` of a block when its attempt is below both RETRIES
and the length of its list. A job with a retry due stays in the decision
register until the decision is final, and no later job is sent to the
decision in the meantime, so completions stay in ring order.

When the decision sends the job back, the pipeline drops the releases it
expected for it and starts the retry of the named block:

* cycle 0: ``o_retry_valid`` from the decision. If no decode is started or
  pending, the retry start (attempt + 1, the flip-list entry of the current
  attempt as ``flip_step``, the block's own context, half and slot) is
  loaded at once and is taken in cycle 1.
* Otherwise ``o_dec_stop`` rises in cycle 1 and no other start is issued.
  In the cycle of the core's acknowledge the block that was running or
  whose start was still pending moves to the restart register, and the retry
  start replaces any pending start. The core takes it in the next cycle.
* The stopped block keeps its context, half and slot, and it is the next
  block to start once the retry has been taken. It starts again at attempt 0
  in its old slot, ahead of every block behind it.
* When the retry's decode is done, the job goes to the decision again in the
  next cycle with ``retry_due`` computed from the new attempt.

The held job keeps at least one half, so at most one other block can be
started or pending when a stop is needed, and one restart register is enough.
Assertions check that a retry starts only on a context, half and slot that
its block still owns, that a stopped block keeps all three, that every half
is freed exactly once, either at decode end or at its release, and that the
retry is taken within 66 cycles of the request (the core's 64-cycle stop
limit plus the raise and the start).

The specification bounds the extra latency of each retry by D + 3 + T + 80
cycles, where T is the job's decision time, and gives 620 cycles for the DCI
and 1,420 for the UCI. Beyond the D + 3 cycles of the retry decode, a retry costs the
decision up to its request, one cycle to raise the stop, the core's stop
(at most 35 cycles at L = 8, ``unit_core_stop_l8``), one cycle for the retry
start, the five cycles that every decode spends between its start handshake
and its first step and between its last update and its end capture, and two
cycles from the end capture to the next decision start. The decision times
are from ``unit_decision_retry_l8``.

===================================== ======== ======== ==================
Code at L = 8                         Decision Total    Total without stop
===================================== ======== ======== ==================
DCI (A = 40, E = 432)                 51       95       59
UCI (A = 200, E = 1,024)              113      157      121
UL, A = 1,012, N = 1,024              153      197      161
Segmented UL, A = 1,706, second block 325      369      333
===================================== ======== ======== ==================

Every row stays within T + 44 cycles beyond D + 3, under the T + 80 of the
bound, and the two target codes cost at most 551 and 1,330 cycles a retry.
For a segmented job T holds the decision of both blocks, because the decision
stages the first block before it decides the second.

DMA
~~~

``cfec_dma`` has four read clients and two write clients, each with its own
AXI ID. ``cfec_dma_split`` cuts each request into INCR bursts of at most 16
beats that never cross 4 KB. On each side ``cfec_dma_addr`` picks the next
burst round robin and holds the AR or AW register. The read side issues a
burst only when the client's buffer has room for every beat still in flight,
and holds at most 16 reads in flight. An error response marks that beat and
every later beat of the same request, and every beat is still delivered so the
client can drain. The write side issues AW and W in the same order and pulses
done for a request once its last B has arrived.

``cfec_dma_buffer`` holds the read data of one client. The descriptor, table
and payload clients have 16-beat flop queues. The LLR client holds 256 beats,
room for 16 bursts of 16 beats, in two one-port 64 x 256 SRAM macros. Two
beats share a word, and consecutive words alternate between the macros, so one
beat in and one beat out per cycle costs each side one access every other
cycle. A write always takes its macro because RREADY is never lowered, and a
read of the same macro waits one cycle. A burst that ends on the low half of a
word leaves the high half empty, which is why the LLR credits count words. A
four-word flop queue behind the macros covers the read latency and those
waits. With 150 cycles of memory latency the LLR client keeps 16 reads in
flight and takes one beat per cycle (``unit_dma_long_latency`` in
``make test``).

LLR ingress and rate recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cfec_ingress_stream`` applies the framing rules of the stream port, including
the tag-difference rule, the timeout and draining. ``cfec_ingress_map`` walks
the rate-matched index of every lane with counters (the uplink triangle needs
no divide), and ``cfec_ingress_pipe`` scales, saturates, applies bit selection
and the sub-block pattern J and schedules bank writes. ``cfec_chbuf`` holds the
two halves in 32 flop banks (position modulo 32), with a written bit per entry,
so a half is cleared in one cycle and unwritten entries read 0 or +31 by mode.
A beat whose lanes hit one bank several times is held until every lane is
written.

The two blocks of a segmented job share one LLR request or stream frame. The
first block takes the first ``floor(E/2)`` LLRs and the second the next
``floor(E/2)``, and a trailing odd LLR is read and dropped. When the split
falls inside a beat, the first block writes its lanes of that beat without
taking it, and the second block takes it. The second block's index walk
starts with those first-block lanes as empty slots, so every later beat lines
up with its group of indices and no lane realignment is needed. Between the
blocks the read data waits and ``o_llr_tready`` stays low until the second
block's command has arrived and its half is free. If the first block of a
stream job fails, the second completes at once with the same status, because
the frame has already ended or is drained by the next stream job. A memory job
needs no such rule, because a read error marks every later beat of the
request.

Code construction
~~~~~~~~~~~~~~~~~

``cfec_codecon_frozen`` scans the reliability sequence 16 entries per cycle from
the most reliable end, skipping the puncture and shortening exclusions, and
records the rank threshold of the selected set, the parity-check positions and
the weight-matched bit. ``cfec_codecon_walk`` then marks one 64-bit row per
cycle. The tables of TS 38.212 are in ``cfec_codecon_tables_pkg``, generated
by ``rtl/gen/cfec_codecon_tables.py``.

The exclusion does not change while a code is walked, so the walk loads the
terms that depend only on the code size and the cut when it starts: the
one-hot block shift, the block flags, and per column the in-code, split-offset
and low-limit compares. The block flags move down by one row's worth of blocks
per row. A row's usable bits are then a short AND-OR of registers, which
adds no cycle to construction.

The context keeps the information and parity-check rows rather than a list of
leaves. A leaf is aligned and at most 64 bits long, so the leaf that starts at
a given index depends only on the row that holds the index. The read port
decodes it from that row when the sequencer asks: the largest aligned node at
the index, up to 64 bits and holding no parity-check bit, that is Rate-0,
Rate-1, repetition or SPC (tested in that order), and otherwise the single
bit. The next leaf starts where this one ends. A row can be read as soon as
the walk has marked it, so the sequencer starts on the first leaf while later
rows are still being marked. Keeping the rows saves the three copies of a
leaf list (1,024 entries of 6 bits each) that a separate schedule memory
would need.

Decoder core
~~~~~~~~~~~~

``cfec_seq`` fetches leaves and derives the F, G and combine steps between
consecutive leaves from their indices. Every step is applied to all paths at
once. ``cfec_array`` has 32 min-sum f/g elements per path. ``cfec_llr_mem``
keeps stage vectors of 128 or more LLRs in two ``fakeram7_64x256`` macros per
path bank (one per half of the vector) and smaller ones in flops, with a
pointer per path and stage and a reference count per stage and bank. A path
always writes its own bank, because every live path rewrites the stage in
the same step. The core captures a leaf's stage vector, up to 64 LLRs per
path, from the array's last step.

``cfec_metric`` decides each leaf in fork steps and one-candidate steps as the
interface specification states. A fork step sends two ordered candidates per
path through ``cfec_sorter``, which selects the L smallest of 2L in two
pipeline stages from pairwise comparisons and ranks, and the next step's
candidates follow three cycles after the previous ones. Before a Rate-1 or SPC
leaf, ``cfec_leaf_order`` finds each path's reliability order in five
register stages. Every group of L lanes is ranked by counting, because the
offsets rise inside a group and only the magnitudes need comparing, and the
groups are then merged by bitonic merges that keep the lower half. The order,
the decided codeword bits and the origin slot of every path follow the
survivors through the fork steps, so the leaf ends with one update that
carries each slot's composed parent and codeword bits. Metrics are normalized
after every step and saturate at 1,023. The penalty sums of repetition and
Rate-0 leaves are formed over two cycles in ``cfec_metric_sum``.

``cfec_psum`` stores a leaf's codeword bits as its partial sums, with the same
pointer scheme as the LLRs. A G step reads each path's own bank without the
pointer, because it always follows the left child's leaf update or final
combine, which point every live path at its own bank. An assertion checks
this, and the pointer mux would otherwise sit on the slowest path of the
unit. ``cfec_decmem`` turns the codeword bits into u bits with a 64-bit polar
transform per path, advances each path's PC register over the whole leaf in
one cycle (five class parities and a rotation by the leaf size modulo 5),
keeps each path's open 64-bit row in flops and writes completed rows to one
``fakeregfile_128x64`` per path bank. At decode end the row pointers, metrics
and live flags are captured per decision slot, so the next decode can start
at once.

Retries and stops
~~~~~~~~~~~~~~~~~

``cfec_flip_list`` numbers the fork steps of a decode and keeps its flip list.
A step is counted when its first sorter pass leaves ``cfec_metric``, so list
leaves in tail mode and capped leaves are numbered like any other. When the
survivors return, the unit marks the kept candidates from the survivor
indices, finds the smallest metric among the valid candidates that were not
kept and registers it with the metric of survivor L - 1. The next cycle forms
the gap and inserts the step into the list, which is sorted by gap with ties
to the earlier step. The entries at or below the new gap form a prefix of the
list, so the new entry goes right behind that prefix, and a full list whose
entries are all at or below the gap stays as it is. The last fork step can
end with the last leaf update, and the list is complete one cycle before the
end capture. A start loads the attempt and the shifted step and clears the
count. Entries past the count are not cleared and hold those of an earlier
decode.

A retry names its shifted step in the start. When the first pass of that step
returns, ``cfec_metric`` keeps the candidate metrics in its sorter flops,
clears the valid flag of every kept candidate and sends the candidates again.
The second pass therefore ranks the discarded candidates first, and the
unchanged sorter places them from slot 0 on. The mask enters through the D
side of the valid flops, so no logic is added in front of the sorter. The
second pass goes out in the cycle after the first returns, and a leaf with the
shifted step takes exactly 3 cycles more than without it (448 decode cycles
against 445 for the DCI at L = 8, ``unit_core_retry_l8``). A step that
discarded nothing gives no mask, and its second pass repeats the first. A
flip list never names such a step.

``cfec_seq`` registers ``i_stop`` and takes the stop at its next issue. It
issues nothing more and waits in an abort state until the leaf in flight has
updated. By then the last step has written its row, and the decision-memory
row write of the update lands in the cycle before the acknowledge. A decode
in its last leaf is not abandoned. It runs to its end capture and done, and
the acknowledge then reports no abandon. The next start initializes the
lazy-copy pointers and counts, the open rows, row pointers and PC registers,
the metric state, the flip list and the cycle counter, as it does after a
decode that ended. ``cfec_llr_mem`` and ``cfec_decmem`` assert this state in
the cycle after every start.

The longest wait from the request to the acknowledge is 35 cycles at L = 8.
Because the request is registered, the sequencer can still issue a leaf in
the cycle that raises ``i_stop``. The longest list leaf, a 64-bit SPC leaf
with its shifted step, updates 30 cycles after its execute cycle. When that
leaf is the last one, settle, end capture and done follow, and the acknowledge
comes in the idle state 35 cycles after the request. Any other leaf ends the
abort state in the cycle after its update, 33 cycles after the request. A stop
that finds the core idle is acknowledged in the next cycle. ``cfec_seq``
asserts the limit of 64 cycles, and ``unit_core_stop_l8``, which also stops
in the issue cycle of random leaves, reaches 35.

Tail mode
~~~~~~~~~

We build the whole-leaf rule. Tail mode leaves the leaf schedule as it is and
only changes how a leaf is decided. A leaf is in tail mode when its first
index is at least N - T and it holds no index of S, so a leaf that crosses
N - T or holds an index of S is decoded in list mode, whole. A list leaf that
starts at N - T or later therefore holds an index of S, and FORKS caps its
fork steps.

``cfec_jobq_fetch`` copies the tail entry (T, FORKS and eight S slots, five
registers) into ``job_t`` at the edge that moves CONS past the descriptor. It
takes TAIL_IDX from the first beat, which is already registered, so the copy
costs no cycle and software can tell from CONS which descriptors a rewrite
still reaches. A write that commits at that edge is not in the copy, because
the copy samples the registers as they were before the edge. The copy stays
with the job, with every candidate of a blind descriptor and with both code
blocks of a segmented job, and ``cfec_dec_ctl`` puts it in the build command.

The code context keeps the entry from the start of construction, with N - T
already formed and FORKS reduced to a cap. No leaf takes more than L - 1 fork
steps, so FORKS is kept as the cap only from 1 to L - 2, and any other value is
stored as 0. The read port marks the leaf it decodes. Each S index is compared
with the leaf's first index at every node size beside the pattern tree, and
the leaf size picks one compare at the end, which keeps the marks off the slow
path of the port. A leaf that starts at N - T or later is marked tail when it
holds no S index, and capped, with the cap, when it holds one and the cap is
not 0.

``cfec_seq`` carries both marks to the execute cycle. A capped leaf goes to
``cfec_metric`` like any list leaf. The metric unit loads its fork counter
with the smaller of the cap and f for a Rate-1 or SPC leaf, and with f for
every other leaf and for an unmarked one, where f is the fork count of the
list rules. The reliability order, the decided bits and the origin slots
follow the survivors as before, so a capped leaf ends after its first
min(FORKS, f) fork steps with the usual update. An SPC leaf keeps its parity
step.

A tail leaf bypasses ``cfec_metric`` and goes to ``cfec_tail``, which
registers no metric change, keeps the live flags and makes every slot its own
parent. Each live path decides alone:

================ ================================================================================
Leaf             Decided codeword bits
================ ================================================================================
Rate-0           all 0
information bit  the hard decision
Rate-1           the hard decisions
repetition       all 1 when the exact sum of the LLRs is negative, else all 0
SPC              the hard decisions, with the least reliable bit flipped when their parity is odd
parity-check bit ``y[0]`` of the path's PC register
================ ================================================================================

Rate-0, information, Rate-1 and parity-check tail leaves need no reduction
over the leaf. ``cfec_tail`` forms their bits in the execute cycle from the
sign bits of the leaf vector, the PC bit or zeros, and drives the update
bundle in that cycle, as ``cfec_metric`` does for a one-bit Rate-0 leaf. The
partial sums, the open decision row and the PC register of ``cfec_decmem``
and the pointers of the LLR memory take the bundle at the end of that cycle.
The step that the sequencer issues in the update cycle therefore reads the
new partial sums in its own execute cycle, and the next leaf reads the
advanced PC register. These leaves update one cycle after their issue. Their
path runs from the array's result flops through the leaf vector select, the
sign mask and the kind select into the update logic that the list leaves
already use. In the synthesis of ``cfec_dec_core`` at L = 8 (``make
synth-units``, +77 ps) the 200 worst endpoints, down to +196 ps, all start
at the sorter's survivor flags or at the start port, so this path has more
slack than that.

Repetition and SPC tail leaves keep two pipeline stages. The least reliable
bit comes from a six-level minimum tree over the 64 magnitudes of the path,
with ties to the lower offset, and the repetition sum is an exact 14-bit
adder tree. The first stage reduces every group of eight lanes, and the
second finishes both trees over the groups. Node 0 of level k covers exactly
a leaf of 2^k bits, so the leaf size only selects a level and lanes beyond
the leaf need no mask. These leaves update two cycles after the execute
cycle, three after their issue, because the vector select, the minimum tree
and the polar transform of ``cfec_decmem`` do not fit one cycle at L = 8.
``cfec_decmem`` advances the PC register over a tail leaf as over any other
leaf.

Assertions check the tail path in ``unit_core_tail_l2``, ``unit_core_tail_l8``
and ``unit_core_tail_random_state``. ``cfec_tail`` checks that each kind
updates at its own latency and that the two kinds never update together.
``cfec_dec_core`` forms the decisions again from the leaf vector by the table
above, and checks them against the update bundle and, a cycle later, against
the slot of ``cfec_psum`` that the update wrote. The sequencer spends one
issue cycle on a tail leaf, as on a frozen bit. With ``TAIL`` = 0 the
generate blocks leave out ``cfec_tail``, the tail storage of the code
contexts and the entry copy of the fetch, whose field in ``job_t`` then reads
0. ``CAP.TAIL`` reads 0, and a decode or blind-search descriptor with TAIL_EN
completes as ``UNSUPPORTED``.

Decision
~~~~~~~~

``cfec_decision`` reads each live path's u rows, extracts the information bits
with the maps of the code context, checks the CRC (with RNTI recovery on the
downlink) and the parity-check bits (on the uplink), and selects the passing
path of lowest metric. The payload leaves as 128-bit beats for the write-back.

The unit is split by stage, and ``cfec_decision`` only connects the parts.
``cfec_decision_ctl`` sequences the job and holds the decode-end capture and
the result. ``cfec_decision_extract`` issues the row reads, compacts the
information bits of each row and rebuilds every downlink path in natural
order. ``cfec_decision_check`` keeps the CRC, syndrome and PC state of every
path and gives a pass flag per path. ``cfec_decision_select`` chooses the path
and stages its payload.

The downlink input interleaver is undone without reading a pattern. The
164-entry table of TS 38.212 is eight increasing runs, and for any K the
entries kept from a run are its tail, so each run is filled from one window
of the decoded bits whose start depends only on K. Eight shifters place a
whole path into table order in one cycle, and fixed wiring puts it into
natural order. In natural order the CRC contribution of each position no
longer depends on K, so the CRC is a set of XOR trees over constant masks.
The decision of a DCI at L = 8 ends 53 cycles after its start, within the
budget of 60 (``unit_decision_l8``).

A segmented job is decided block by block from one start, each block with its
own extraction, checks and selection. The first block's payload bits stay in
the staging accumulator and the second block's bits follow them, so the
payload leaves as one vector of A bits. With an odd A the first block starts
with a filler zero, which the block's checks include and which is shifted out
as the block is staged. If no path of the first
block passes, the second is not decided and the job completes with CRC_FAIL.
The record carries the selected path and metric of the second block and the
sum of the two decode cycle counts, saturated at 65,535.

The second block is decoded even when the first block fails, because the
first block's checks run only in the decision, which starts after both blocks
have decoded. We kept it that way. Skipping the decode would need a decision
start for the first block alone and an abort of the core in mid-decode that
restores the lazy-copy pointers and reference counts and hands back the
decision-memory slot and the context. CYCLES of such a job would then depend
on when the abort arrived rather than only on the code. The cost is one
block's decode, and only on a segmented job whose first block fails (see the
known issues of the verification notes).

A start with ``retry_due`` set for a block lets the decision send the job
back. When the first failing block in block order has its retry due, the
unit pulses ``o_retry_valid`` with the block's number one cycle after its
selection and returns to idle, with no result, no payload and no release.
Otherwise the job ends as before. While the second block of a segmented job
may still be retried, the first block keeps its slots after it is staged,
and both blocks are released in order once the second is decided. The
decision keeps the attempt of every slot's last end capture and its decode
cycles, which an end capture of attempt 0 stores and any later one adds,
saturating at 65,535. ATTEMPT in the result is the larger attempt of the
job's blocks, and ``o_stat_retry`` pulses one cycle after every end capture
of an attempt above 0.

Encoder
~~~~~~~

``cfec_encoder`` takes one encode job at a time from ``cfec_jobq``. It reads
the payload into a flop buffer over its own DMA read client, asks code
construction for the job's code, and writes the E rate-matched bits with one
request on its own write client. A segmented uplink job runs its two code
blocks one after the other into the same write. The encoder raises done only
after the write's last B response, and the completion record is queued after
that, so the record always follows the codeword.

Code construction keeps one encoder context beside the three decoder contexts
(``cfec_codecon_enc``). The decoder and the encoder share the frozen-set scan
and the row walk, and the grant alternates when both wait, so a decoder build
waits for at most one encoder build. The encoder reads its context through a
port of its own, one bitmap row or one group of 16 interleaver entries per
request, answered in the next cycle. Row bits beyond N read 0. For a downlink
code the context also holds Pi(k) for the job's K. While the frozen set is
scanned, the 164-entry table of TS 38.212 is read 16 entries per cycle, the
entries below 164 - K are dropped, and the rest are packed in table order,
less 164 - K, into 11 groups of 16. The build is done once the walk and the
packing have both finished.

================== ============= ===============================================
Code               Encoder build Measured by
================== ============= ===============================================
DCI (40, 432)      45 cycles     ``make test``, ``unit_codecon``
UCI (200, 1,024)   47 cycles     ``make test``, ``unit_codecon``
================== ============= ===============================================

Each block passes through four steps. ``cfec_enc_info`` attaches the CRC
(CRC24C over 24 ones with the RNTI on the last 16 bits on the downlink, a
64-bit row per cycle for CRC11 and CRC6 on the uplink) and, on the downlink,
applies the input interleaver with 16 entries per context read. It keeps the
bits in a 192-bit window in placement order. ``cfec_enc_place`` reads the
information and parity-check rows of the context and deposits the window bits
into the information positions of each 64-bit row of u. The parity-check bits
take the value of the 5-bit cyclic register, kept as five class parities
across rows. ``cfec_enc_transform`` applies the 32-point transform to each
32-bit chunk and adds it into every output chunk whose index is a subset of
the chunk's index, so x is complete one cycle after the last chunk.
``cfec_enc_ratematch`` then produces 32 rate-matched bits per cycle. Each lane
computes its index (a column piece of the triangular interleaver on the
uplink), maps it through bit selection and the sub-block interleaver, and
gathers its bit from x. The packer forms 128-bit beats with zeros beyond E.

The job completes with WRITE_ERR when its write reports an error, and with
LLR_READ_ERR, without writing, when a payload beat carries a read error.

================== ======= =================== ================================
Code               Cycles  Output rate         Measured by
================== ======= =================== ================================
DCI (40, 432)      58      32 bits per cycle   ``make test``, ``unit_encoder``
UCI (200, 1,024)   91      27.7 bits per cycle ``make test``, ``unit_encoder``
================== ======= =================== ================================

Cycles run from the job handshake to the completion, with every ready high,
no read latency and a one-cycle code build. Jobs do not overlap, so the next
payload read waits for the previous write.

Measured figures
----------------

The figures below were measured at L = 8 with fast leaves and tail mode off.

.. list-table::
   :header-rows: 1

   * - Quantity
     - DCI (A = 40, E = 432)
     - UCI (A = 200, E = 1,024)
     - Measured by
   * - Latency, last LLR to completion record, idle decoder (limit)
     - 543 (1,200)
     - 1,392 (3,500)
     - ``make test`` (``top_latency_dci``, ``top_latency_uci``)
   * - Latency of a job queued behind another of the same code
     - 948
     - 2,437
     - ``make test`` (``top_latency_queued_dci``, ``top_latency_queued_uci``)
   * - Decode cycles, first step to last leaf
     - 445
     - 1,170
     - ``make test`` (``top_latency_dci``, ``top_latency_uci``, ``unit_core_l8``)
   * - Decision, start to last payload beat
     - 53
     - 129
     - ``make test`` (``unit_decision_l8``)
   * - Ingress, cycles per 16-LLR beat
     - 1.00
     - 1.76
     - ``make test`` (``unit_ingress``)

Code construction has every row of a code ready at most 83 cycles (N = 512)
and 93 cycles (N = 1,024) after its build command (``unit_codecon``). It
starts at dispatch, while the job's LLRs load, so for both target codes it
ends before the last LLR arrives.

Leaf costs of list leaves at L = 8, from the leaf's execute cycle (the cycle
after its issue) to its update, are 0 cycles for a one-bit Rate-0 or
parity-check leaf, 2 for a larger Rate-0 leaf, 3 for an information bit, 4
for a repetition leaf, and for a 64-bit leaf 26 (Rate-1, seven fork steps)
and 27 (SPC, one one-candidate step and seven fork steps). A capped Rate-1 or
SPC leaf is 3 cycles shorter for every fork step that the cap removes
(``unit_metric_l8``, which checks every leaf against the model's leaf
latency). Against the budget table, a fork step takes 3 cycles instead of 5
and the least-reliable search takes 5 instead of 3, because the merge network
needs five register stages at 3,125 ps. A tail leaf updates in its execute
cycle when it is a Rate-0, information, Rate-1 or parity-check leaf, and two
cycles after it when it is a repetition or SPC leaf (``unit_core_tail_l8``).

With tail mode on, the decode cycles of the configured code set at L = 8 are
as follows, with the tail entry (T, S and FORKS) that the interface
specification lists for each code in its configured code set. They are
measured by ``make test`` in ``top_tail_saving``, and the model's replay
(``make budget``) gives the same cycles. The mean saving meets the 10%
target. The frame-error loss of these entries is given in the model document
(``make tailcap`` and ``make fer``).

================ ======== ======= ======
Code             Tail off Tail on Saving
================ ======== ======= ======
DCI (40, 108)    287      209     27.2%
DCI (40, 216)    349      276     20.9%
DCI (40, 432)    445      372     16.4%
DCI (60, 864)    551      481     12.7%
UCI (16, 216)    258      222     14.0%
UCI (64, 256)    438      382     12.8%
UCI (100, 576)   571      571     0.0%
UCI (200, 1,024) 1,170    1,118   4.4%
Mean                              13.5%
================ ======== ======= ======

Budget with fast nodes
----------------------

Before the decoder RTL was written, the model computed the leaf schedules of
the two target codes with fast nodes and priced them with the budget table of
the architecture (``make budget``, L = 8, tail mode off). Neither prediction
is above 80% of its limit, so the microarchitecture was kept.

====== ====== ======== ===== ============= ======= ======
Code   Leaves Internal Forks Decode cycles Latency Limit
====== ====== ======== ===== ============= ======= ======
DCI    30     29       63    628           798     1,200
UCI    71     70       165   1,627         1,887   3,500
====== ====== ======== ===== ============= ======= ======

The RTL decodes both target codes in fewer cycles than the budget (445 and
1,170), because a fork step takes 3 cycles instead of 5.

The same table priced the tail entries of the first tail search, before the
fork cap was built, and found them below the 10% target. It is kept as an
option (``budget.py --pricing architecture``), and ``make budget`` prices
schedules as the RTL runs them (below).

Tail-mode cycle breakdown
-------------------------

``make budget`` prices a leaf schedule by replaying the ``cfec_seq`` state
machine cycle by cycle, with the leaf latencies of ``cfec_metric`` and
``cfec_tail``. The core bench compares the decode cycles of every case with
this replay (``unit_core`` and the other ``unit_core_*`` tests), except a
case that waited for a row of its schedule, and the 16 runs of
``top_tail_saving`` (8 codes, tail off and on) give the replay's cycles too.
The replay uses these costs at L = 8:

* An F or G step takes one cycle per row of 32 results per path, so a stage s
  above 6 takes 2^(s-6) cycles.
* A step that is not followed by a leaf is followed by one idle cycle, or two
  when it wrote the macros (stage 8 and up).
* At stages 8 and up below the root, a row that reads the macros waits while
  the row issued two cycles earlier writes them, so rows issue two on, two off.
* A combine takes one cycle per stage, and a leaf issue takes one cycle.
* The next step or combine goes out in the cycle of the leaf's update. A step
  that reads the macros waits one more cycle, because the LLR memory moves its
  reference counts in the update cycle.
* From issue to update, a one-bit Rate-0 or parity-check leaf takes 1 cycle, a
  larger Rate-0 leaf 3 (sum and one-candidate step), an information bit 4
  (one fork step), a repetition leaf 5 (sum and one fork step), a Rate-1 leaf
  6 + 3f and an SPC leaf 7 + 3f, where f is 7 from 8 bits up, else the leaf
  size for Rate-1 and one less for SPC. The least-reliable search takes 5 of
  these cycles and every fork step 3. A capped leaf takes min(FORKS, f) fork
  steps.
* A Rate-0, information, Rate-1 or parity-check tail leaf takes 1 cycle from
  issue to update, and a repetition or SPC tail leaf 3.
* The next leaf is fetched 3 cycles after the previous one is loaded, which
  only shows after one-bit leaves.

The table splits the decode cycles of the configured code set, with the tail
entries of the interface specification and the whole-leaf rule. Bubbles are
the idle cycles after steps, the macro-port and update waits, leaf fetch, the
sum cycle of a repetition leaf, the two wait cycles of a repetition or SPC
tail leaf, and the last update.

================ ==== ====== === === ======= ===== ====== ===== ============= =======
Code             Tail Cycles F   G   Combine Issue Search Fork  One-candidate Bubbles
================ ==== ====== === === ======= ===== ====== ===== ============= =======
DCI (40, 108)    off  287    17  17  13      17    45     144   14            20
DCI (40, 108)    on   209    17  17  13      17    35     78    9             23
DCI (40, 216)    off  349    26  26  17      22    50     162   14            32
DCI (40, 216)    on   276    26  26  17      22    45     93    13            34
DCI (40, 432)    off  445    46  46  24      30    50     165   28            56
DCI (40, 432)    on   372    46  46  24      30    45     96    27            58
DCI (60, 864)    off  551    53  53  31      37    65     219   26            67
DCI (60, 864)    on   481    53  53  31      37    60     156   24            67
UCI (16, 216)    off  258    30  30  19      26    30     66    23            34
UCI (16, 216)    on   222    30  30  19      26    20     39    23            35
UCI (64, 256)    off  438    33  33  24      29    65     192   24            38
UCI (64, 256)    on   382    33  33  24      29    60     141   24            38
UCI (100, 576)   off  571    52  52  31      36    75     234   26            65
UCI (100, 576)   on   571    52  52  31      36    75     234   26            65
UCI (200, 1,024) off  1,170  119 119 65      71    140    447   60            149
UCI (200, 1,024) on   1,118  119 119 65      71    130    405   60            149
================ ==== ====== === === ======= ===== ====== ===== ============= =======

Fork steps are 18% to 50% of a decode, and tail mode only removes the search
and fork steps of the leaves it takes. Every S index keeps its leaf, a Rate-1
or SPC leaf of 2 to 16 bits, in list mode with at most FORKS fork steps. Stage
idle cycles are the largest bubble (83 of 149 on the uplink target). A
repetition or SPC tail leaf adds 2 wait cycles, and every other tail leaf
costs what a one-bit Rate-0 leaf costs in list mode.

The candidate changes below were priced before the fork cap was chosen, at
the T and S of the table that the specification listed then (FORKS of 0,
row "table T" of the second table) and with the tail leaves of that time.
They are kept as the record of that choice. ``make budget`` now prints the
same tables for the current entries of the interface specification.

We priced each candidate change of the tail path with the same replay:

* a, a larger T with more S entries. Every S index keeps its leaf in list
  mode, so more S entries can only lower the saving at a given T. ``make
  budget`` prints the saving at every T step with the table's S, and the row
  "built" of the second table below is read from it.
* b, the split rule for S only. At or past N - T, an S index is a one-bit list
  leaf and the rest of the region is cut into the largest fast tail leaves that
  hold no S index. A leaf that crosses N - T stays whole in list mode.
* c, tail nodes of any size. A fast node above 64 bits that lies in the tail
  is decided from its own stage vector, read at 64 LLRs per cycle after the
  macro write, instead of descending to 64-bit leaves.
* d, repetition and SPC tail leaves that also decide in one cycle. The built
  RTL does this for the other kinds only.
* e1, Rate-0 and parity-check leaves stay in list mode inside the tail.
* e2, no extra wait for a macro read after a tail update, since a tail update
  moves no reference count.
* e3, every S leaf priced as a tail leaf. No rule reaches this, so it bounds
  what any cheaper S leaf can gain.
* f1 to f3, FORKS of 1 to 3 (``make budget CAP=1``). The RTL builds the cap,
  and the rows price the values.

The first table gives the saving at that earlier T and S. The second gives,
per code, the smallest T (at a leaf boundary, with the same S) at which the code saves 10% on its own, so the
mean reaches 10% when every code has it. Each change leaves the tail-off
cycles as they are.

========== ====== ====== ====== ====== ====== ====== ======= ======== =====
Change     DCI    DCI    DCI    DCI    UCI    UCI    UCI     UCI      Mean
           40/108 40/216 40/432 60/864 16/216 64/256 100/576 200/1024
========== ====== ====== ====== ====== ====== ====== ======= ======== =====
built      15.7%  4.3%   5.6%   7.4%   11.6%  5.9%   4.4%    6.7%     7.7%
b          15.7%  7.7%   6.5%   11.6%  11.6%  5.9%   4.4%    6.7%     8.8%
c          15.7%  4.3%   5.6%   7.4%   11.6%  5.9%   4.4%    6.7%     7.7%
d          16.4%  5.2%   6.1%   7.8%   11.6%  5.9%   4.7%    6.7%     8.0%
e1         14.6%  4.3%   5.6%   7.1%   11.6%  5.9%   4.4%    6.7%     7.5%
e2         15.7%  4.3%   5.6%   7.4%   11.6%  5.9%   4.4%    6.7%     7.7%
b, d       16.4%  8.6%   7.0%   12.0%  11.6%  5.9%   4.7%    6.7%     9.1%
e3         15.7%  19.2%  11.5%  21.8%  11.6%  5.9%   4.4%    6.7%     12.1%
d, e3      16.4%  20.1%  11.9%  22.1%  11.6%  5.9%   4.7%    6.7%     12.4%
f1         15.7%  14.6%  9.7%   16.2%  11.6%  5.9%   4.4%    6.7%     10.6%
f2         15.7%  12.9%  9.0%   14.0%  11.6%  5.9%   4.4%    6.7%     10.0%
f3         15.7%  11.2%  8.3%   12.3%  11.6%  5.9%   4.4%    6.7%     9.5%
========== ====== ====== ====== ====== ====== ====== ======= ======== =====

========== ====== ====== ====== ====== ====== ====== ======= ========
T for 10%  DCI    DCI    DCI    DCI    UCI    UCI    UCI     UCI
           40/108 40/216 40/432 60/864 16/216 64/256 100/576 200/1024
========== ====== ====== ====== ====== ====== ====== ======= ========
table T    32     32     24     44     8      16     32      56
built      32     40     40     52     6      24     52      80
b          32     40     40     44     6      24     52      80
d          32     40     32     52     6      24     52      80
b, d       32     40     28     44     6      24     52      80
e3         32     24     24     28     6      24     52      80
f1         32     24     28     30     6      24     52      80
========== ====== ====== ====== ====== ====== ====== ======= ========

At that T and S, only the fork cap reaches a mean of 10%, with FORKS of 1
(10.6%) or 2 (10.0%). Change c gains nothing there,
because no node above 64 bits lies in a tail of at most 64 bits, and it first
acts at T = 128. Change e2 gains nothing, because with T at most 64 no tail
leaf is the left half of a node of 128 bits or more, so no macro read follows
a tail update. Rule b gains on the codes with S, because the Rate-1 leaves it
splits off now update in one cycle. The S leaves are the largest single loss
(e3), and the cap recovers most of it without changing the leaf schedule. The
three uplink codes without S need a larger T on every rule, from 24 to 80.

The cap recovers most of what e3 bounds. At that T and S, FORKS of 1 brings the built design from 7.7% to 10.6%, against 12.4% for d with
e3. Only the three downlink codes whose entry holds S gain from the cap. The
one-cycle tail leaf that is built (Rate-0, information, Rate-1 and
parity-check tail leaves) comes within 0.3 points of a one-cycle leaf of
every kind (d), and the difference is the repetition and SPC tail leaves that
keep their 3 cycles.

The model document gives the frame-error loss of the cap and the search that
chose the current entries (``make tailcap``). The greedy search with C = 1 or
2 per code finds larger T and more S entries, and each code's entry is the
best state of that search that also holds the loss target on a second frame
set. Two entries (DL 60/864 and UL 200/1024) were then stepped back to keep
the loss at the FER 1e-2 crossing within 0.1 dB. The result is the table of
the interface specification, with a mean saving of 13.5% in the model
(``make budget``) and on the RTL (``make test``, ``top_tail_saving``).

Synthesis
---------

Synthesis maps the design to the ASAP7 RVT cells at the slow corner with the
``fakeram7_64x256`` and ``fakeregfile_128x64`` macros, at 3,125 ps, with the
constraints of ``syn/cfec.sdc``: 30% of the period on every data port, and
the reset left untimed until its buffer tree is built at placement. The whole
top is synthesized at the product size in every shipped build. A unit run
puts the top level's port delays on the unit's own ports, so paths that start
at a unit input are pessimistic there.

============================== ======== ========= ========== ===========================
Run                            Cells    Registers Slack      Measured by
============================== ======== ========= ========== ===========================
whole top, default, L = 8      708,900  104,722   +148.2 ps  ``make synth``
whole top, decoder-only, L = 8 620,047  92,573    +57.8 ps   ``make synth``
whole top, no tail mode, L = 8 676,107  100,347   +163.5 ps  ``make synth``
whole top, units kept, L = 8   727,375  104,664   +87 ps     ``make synth-hierarchical``
``cfec_dec_core``, L = 8       389,545  43,661    +89 ps     ``make synth-units``
``cfec_metric``, L = 8         174,939  14,458    +124 ps    ``make synth-units``
``cfec_sorter``, L = 8         3,677    362       +1,111 ps  ``make synth-units``
``cfec_seq``, L = 8            769      156       +1,002 ps  ``make synth-units``
``cfec_array``, L = 8          41,560   2,066     +388 ps    ``make synth-units``
``cfec_llr_mem``, L = 8        53,751   8,408     -33 ps     ``make synth-units``
``cfec_psum``, L = 8           52,749   10,480    +411 ps    ``make synth-units``
``cfec_tail``, L = 8           37,680   2,511     +509 ps    ``make synth-units``
``cfec_decmem``, L = 8         18,042   2,552     +674 ps    ``make synth-units``
``cfec_dec_ctl``, L = 8        11,686   3,300     +846 ps    ``make synth-units``
``cfec_irq``                   177      30        +837 ps    ``make synth-units``
``cfec_decision``, L = 8       40,236   7,874     +654 ps    ``make synth-units``
``cfec_ingress``               98,933   18,119    +389 ps    ``make synth-units``
``cfec_codecon``               41,906   9,198     +225 ps    ``make synth-units``
``cfec_dma``                   37,979   9,929     +984 ps    ``make synth-units``
``cfec_encoder``               61,987   6,155     +463 ps    ``make synth-units``
``cfec_regs``                  11,790   2,365     +798 ps    ``make synth-units``
``cfec_jobq``                  18,225   4,872     +437 ps    ``make synth-units``
============================== ======== ========= ========== ===========================

The whole-top rows come from the RTL of release 1.1, and the unit rows from
the RTL just before the ID register moved to 1.1, which changes only the
read data of ``cfec_regs``. Each set is from one run of ``make synth`` or
``make synth-units`` on 6 threads (synthesis gives the same netlist at any
thread count). The units-kept row is of release 1.0. It is the default build
with the 18 units of the table kept as modules of the netlist for the
equivalence proof in pieces.

Every run uses the constraints of the layout (the port clock and the hold
uncertainty described below). Synthesis spends every picosecond that its own
layout estimate leaves on area, while the verdict also takes the slack of its
timing with an ideal clock, and the two differ by a few picoseconds, so a
build can miss by a hair where the estimate calls the clock met. Two paths
that missed were fixed in the RTL without changing a cycle. In the default
build of release 1.0 the shift register of the ingress scaling ran through
the rounding decode into the rounding adders (-29.6 ps), so the rounding
constant is now decoded a stage earlier (``cfec_ingress_pipe``). In the build
without tail mode the CRC kind of the encoder fanned out from the encoder's
code register into the CRC step (-129.6 ps), so the information stage now
latches it at the start of a block (``cfec_enc_info``). In the default build
the bit deposit of the encoder's placement stage ran from the read
multiplexer of its row queue through the rank adders into the bit select
(-57.5 ps), so the head row of that queue now sits in a register of its own
(``cfec_enc_place``). The worst path of the default build now runs inside
the metric unit, from the forced keys into the sort metrics (+148.2 ps), that
of the decoder-only build from the sorter into the flip list (+57.8 ps), and
that of the build without tail mode from the ingress positions into the
channel buffer (+163.5 ps). Just before the ID register moved to 1.1 the
three builds met the clock by +94.6, +2.2 and +91.1 ps, each on a path from
the sorter into the flip list. Before the retries,
with the same constraints, the decoder-only build missed by 2.6 ps from the
context register of the sequencer into the code constructor.
The negative unit row is a path of ``cfec_llr_mem`` from the input
``i_exec_stage`` to an output, and a unit run puts 30% of the period as port
delay on each input and output. Inside the whole top this path meets the
clock. The worst path of ``cfec_codecon`` also starts at a unit input
(``i_leaf_slot``). The default build holds 18 ``fakeram7_64x256`` (16 for the
path LLRs, 2 for the DMA's LLR read buffer) and 8 ``fakeregfile_128x64``.

Elaboration size
~~~~~~~~~~~~~~~~

Whole-top synthesis at L = 8 used to run out of the machine's 23 GB, and
Verilator's lint of the top took about 9 GB. We measured every unit alone.
Two constructs were the cause, and both were rewritten:

* ``cfec_psum`` selected each path's left-child slot through variable part
  selects of 512-bit vectors per path and stage. Synthesis elaborated it into
  a 100 MB flat design with a 626 MB peak. It now picks the child stage per
  bank with an AND-OR of fixed-width slots, which takes 29 MB.
* ``cfec_decision`` computed a constant interleaver table in a function that
  read the 164-entry package table on every one of about 40,000 loop passes,
  which cost Verilator 8.9 GB in its parameter stage. The function now copies
  the table once, and the unit takes 62 MB.

The whole top now lints in about 0.4 GB.

Layout
------

We lay out the synthesized netlist of the whole top of each shipped build
(default, decoder-only and without tail mode, L = 8) with the stock
OpenROAD-flow-scripts flow for ASAP7, from floorplan to GDS,
with ``make pnr``. Nothing is left out or reduced. The inputs are the netlist
of ``make synth``, the settings in ``syn/config.mk`` and the constraints in
``syn/cfec.sdc``, the same file that synthesis reads. ``syn/pnr_report.py``
reads the flow's reports and prints one PASS or FAIL line per check: nets
without wires, opens, the router's DRC count, the worst setup and hold slack
at each corner, a final clock period of 3,125 ps, a reset that every corner
times with no exception on ``i_rst_n`` in the final constraints, and a minimum
and maximum delay on every port. A missing
report, or a report without the line or section that a check reads, is a
FAIL.

The floorplan is square at 40% utilization with a 2 um core margin. The flow's
macro placer places the 18 ``fakeram7_64x256`` and 8 ``fakeregfile_128x64``
macros with the platform's 10 um halo. Hold is repaired to 45 ps above zero,
because routing takes up to about 33 ps of hold from the write data of the
register-file macros at BC, and with 30 ps the decoder-only build missed
hold there by 2.7 ps.
Three hooks add to the stock flow:

* ``syn/macro_snap.tcl``, after macro placement, first mirrors a macro whose
  pins face the nearer side of the core, so that its pins face the core. The
  placer put the register files of the release netlist against the left core
  edge with their pins toward it, and the router left 40 shorts and spacing
  faults in that strip. The hook then moves each macro sideways by less than
  one M5 pitch (48 nm), so that an M5 track runs 12 nm outside its pin edge
  and none runs over its pins. The register-file macros have M4 pins
  24 nm wide with supply shapes 24 nm further in. An access via on a track
  over such a pin breaks the M4 corner and end-of-line rules against those
  shapes, and the router cannot repair it. Without the hook the router left
  1,655 violations at five of the eight register files (and 449 with a 2 um
  halo).
* ``syn/reset_timing.tcl``, before clock tree synthesis, takes back the false
  path of ``i_rst_n``. Placement has built the reset tree by then, so the
  reset is timed like a data input in every later step and in the final
  constraints.
* ``syn/corner_report.tcl``, after the final extraction, writes the count of
  nets with two or more pins and of those without wires, and the worst slack,
  total negative slack and worst path of each corner, and the worst reset
  path, to ``6_corners.rpt``. The router's own wiring check then compares the
  wires of every net with its pins by metal and writes the count of opens,
  dead ends, rings and joints to ``6_wiring.rpt`` (``tools/final_report.tcl``
  runs both).

The final constraints hold no timing exception. Every port but the clock has
its own minimum (5% of the period) and maximum (30%) delay, counted from a
virtual clock, ``port_clock``, with 200 ps of source latency. The blocks
around this one take the same clock through a tree like ours, so their
registers switch about one insertion delay after the edge at ``i_clk``.
Counted from that edge, as in the earlier layouts, every input reached its
register one insertion delay early, and the hold repair buffered each input
path. The 200 ps stay below our insertion delay at WC, because the reset
input had only about 300 ps of setup slack there. Until clock tree synthesis
``core_clock`` carries the same 200 ps as ideal latency, so that the ports are
timed before the tree as they are behind it.

Setup is checked with 50 ps of clock uncertainty and hold with 20 ps. Hold is
checked against the same edge, so jitter drops out, and behind the tree the
skew is timed as built. The clock pins of the macros keep 50 ps for hold. The
macros have one Liberty view, which BC times as well, so their hold at BC is
not characterized.

Results
~~~~~~~

Timing is on the parasitics extracted from the routed layout at 3,125 ps. The
current layouts are of the netlists that ``make synth`` gives for the RTL of
release 1.1, and each passes every check of ``syn/pnr_report.py`` (``make
pnr``, 8 threads):

==================== ============ ============ ========== ==========
Build                Setup WC     Setup BC     Hold WC    Hold BC
==================== ============ ============ ========== ==========
default              +487.3 ps    +844.7 ps    +68.4 ps   +26.3 ps
decoder-only         +620.6 ps    +930.4 ps    +87.1 ps   +8.8 ps
without tail mode    +648.6 ps    +980.6 ps    +85.4 ps   +11.2 ps
==================== ============ ============ ========== ==========

The corners are WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), and the
total negative slack is 0 in every case. The worst setup path of every
layout starts at ``i_rst_n``, which is timed with no exception in the final
constraints, and most end in the descriptor fetch of the job queue. In the
default build the reset has +487.3 ps (setup) and +264.4 ps (hold) at WC,
and +1,266.4 ps and +253.5 ps at BC. The worst hold path at BC of every
build runs from the decision memory (``open_r``) into the write data of one
of its register-file macros, with the 50 ps of the macro clock pins. On the
worst hold paths of the default build the clock tree reaches the registers
after about 330 ps at BC and 520 ps at WC.

============================== ============== ============== ==============
Quantity (``make pnr``)        Default        Decoder-only   No tail mode
============================== ============== ============== ==============
Die (um)                       560.1 x 560.1  532.9 x 532.9  550.2 x 550.2
Utilization of the core        46.0%          45.5%          45.8%
Standard-cell area (um2)       111,735        97,051         106,430
Standard cells                 948,293        823,186        906,220
Registers                      103,286        91,221         99,314
Hold buffers, tree and routing 145,429, 6,850 122,781, 3,598 137,614, 6,276
Nets of two or more pins       944,547        820,608        899,680
Opens, DRC violations          0, 0           0, 0           0, 0
Run time, 8 threads            8.4 min        7.5 min        7.8 min
Peak memory of the flow        10.5 GB        9.1 GB         9.9 GB
============================== ============== ============== ==============

Every layout holds the 26 macros (30,257 um2), its cells include the taps
and leave out the fill, and its final clock period is 3,125 ps. Hold
buffers are those inserted at clock tree synthesis and after global
routing.

The flow's floorplan step removes logic without loads, so the routed netlist
has fewer registers than the synthesized one.

Earlier layouts used a hold margin of 30 ps. With it the netlists of
release 1.1 passed every check in the default build (setup +372.2 ps and
hold +52.8 ps at WC, +806.4 ps and +16.2 ps at BC) and in the build without
tail mode (hold +0.1 ps at BC), and the decoder-only build missed hold at BC
by 2.7 ps. The default netlist of the RTL with retries just before the ID
moved to 1.1 (706,478 cells) passed every check with setup +508.0 ps and
hold +71.8 ps at WC and +889.1 ps and +9.0 ps at BC. The release 1.0
netlist passed
every check then available in two runs (hold +5.6 ps at BC), the release
netlist with the rounding change of the ingress scaling missed hold at BC by
0.1 ps at a decision-memory write-data pin, and the first netlist with
retries left 6 router DRC violations on M4 at the write-data pins of two
register-file macros of the decision memory. With the port delays counted
from the clock at the port and 50 ps of hold uncertainty everywhere, the
release netlist had needed up to 189,156 hold buffers and missed hold at BC
by 2.0 ps at best.

The routed results for the equivalence check and gate-level simulation are in
``build/pnr/NAME/results/asap7/NAME/base``, with NAME ``default_L8``,
``decoder_only_L8`` or ``no_tail_L8``:

=================== ===================================================
File                Content
=================== ===================================================
``6_final.v``       routed netlist, without fill and tap cells
``6_final.sdc``     final constraints, with the reset timed
``6_final.def``     routed layout
``6_final.spef``    extracted parasitics
``6_final.gds``     layout with the cells' views merged (the macros' are empty)
=================== ===================================================
