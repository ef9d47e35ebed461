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

``cfec_jobq_table`` reads the candidate table of each blind descriptor with one
request on the table client, up to 1 KB, while the previous descriptor's
candidates are still leaving. Here the sticky error flag of the DMA is what we
want, because every entry after a failed beat must get ``TABLE_ERR``. Each
16-byte beat becomes one candidate job with its own A, E, LLR address and result
entry address, checked against the downlink ranges. The candidates carry their
table position and a last flag. ``cfec_jobq`` picks the decode and blind rings
in turn and holds the blind ring until the last candidate of a descriptor has
been dispatched. LLR_SCALE is applied there, as each job leaves.

``cfec_jobq`` also hands checked encode jobs to the encoder, one at a time. An
empty encode job waits until the encoder has returned its job and then goes
straight to write-back, so encode records stay in ring order. In a build
without the encoder, every encode job that passes the checks completes as
``UNSUPPORTED``. CYCLES of an encode record reads 0.

``cfec_jobq_cpl`` takes decode results and encode completions in turn. It
writes the payload of each result through the DMA write client, waits for its
done, then writes the completion record. The next job's
payload write overlaps the current record write. A blind candidate writes its
32-byte result entry instead, in two beats that place the payload 8 bytes in,
and adds to the descriptor's CAND_PASS, error flag and cycle count. Only the
last candidate queues a record. Write dones return in request order, so the
done of the last entry write stands for the whole descriptor and carries any
error of an earlier entry write with it. A record write error halts the ring
with the record latched. ERR_ACK retries the same slot and phase.

Decoder job pipeline
~~~~~~~~~~~~~~~~~~~~

``cfec_dec_ctl`` allocates a code context (of three) and a channel-buffer half
(of two) at dispatch, and issues the load and the build together. A
decision-memory slot (of two) is taken when the decode starts, so the next
job can load while one job is in decision and another decodes. Decoding
starts once the load is done, even while the leaf schedule is still being
emitted. Empty jobs skip load, build and decode,
except that a stream job with a parameter error gets a drain-only load so that
its frame is consumed. The decision unit releases the context and the
decision-memory slot. A failed load frees its half inside the ingress.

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

Code construction
~~~~~~~~~~~~~~~~~

``cfec_codecon_frozen`` scans the reliability sequence 16 entries per cycle from
the most reliable end, skipping the puncture and shortening exclusions, and
records the rank threshold of the selected set, the parity-check positions and
the weight-matched bit. ``cfec_codecon_walk`` then marks one 64-bit row per
cycle. The leaf schedule of this release is implicit: leaf *i* is bit *i*,
with its kind taken from the maps. The tables of TS 38.212 are in
``cfec_codecon_tables_pkg``, generated by ``rtl/gen/cfec_codecon_tables.py``.

Decoder core
~~~~~~~~~~~~

``cfec_seq`` fetches leaves and derives the F, G and combine steps between
consecutive leaves from their indices. Every step is applied to all paths at
once. ``cfec_array`` has 32 min-sum f/g elements per path. ``cfec_llr_mem``
keeps stage vectors of 128 or more LLRs in two ``fakeram7_64x256`` macros per
path bank (one per half of the vector) and smaller ones in flops, with a
pointer per path and stage and a reference count per stage and bank. A path
always writes its own bank, because every live path rewrites the stage in
the same step. ``cfec_metric`` computes penalties, orders each path's two
candidates for the sorter and normalizes metrics after every leaf.
``cfec_sorter`` selects the L smallest of 2L candidates in two pipeline stages
from pairwise comparisons and ranks. ``cfec_psum`` keeps beta vectors in flops
with the same pointer scheme. ``cfec_decmem`` keeps each path's open 64-bit row
of u bits in flops, writes completed rows to one ``fakeregfile_128x64`` per
path bank, and holds each path's PC register. At decode end the row pointers,
metrics and live flags are captured per decision slot, so the next decode can
start at once.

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

The figures below were measured at L = 2 with single-bit leaves, the only
leaf type of this release.

.. list-table::
   :header-rows: 1

   * - Quantity
     - DCI (A = 40, E = 432)
     - UCI (A = 200, E = 1,024)
     - Measured by
   * - Latency, last LLR to completion record, idle decoder
     - 3,073
     - 6,416
     - ``make test`` (``top_latency_dci``, ``top_latency_uci``)
   * - Decode cycles, first step to last leaf
     - 3,002
     - 6,279
     - ``make test`` (``unit_core``)
   * - Ingress, cycles per 16-LLR beat
     - 1.00
     - 1.76
     - ``make test`` (``unit_ingress``)
   * - Construction, build command to last leaf
     - 44
     - 46
     - ``make test`` (``unit_codecon``)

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

The same run predicts the tail-mode saving with the T and S values of the
model's greedy search (``make tailsearch``). It averages 3.2% over the code
set, against a target of 10%.

Synthesis
---------

Synthesis maps the design to the ASAP7 RVT cells at the slow corner with the
``fakeram7_64x256`` and ``fakeregfile_128x64`` macros, at 3,125 ps. The whole
top at L = 8 does not fit in the memory of our machines, so the product size
is synthesized unit by unit. A unit run puts the top level's port delays (30%
of the period) on the unit's own ports, so paths that start at a unit input
are pessimistic there.

============================== ======== ========= ========== ==========================
Run                            Cells    Registers Slack      Measured by
============================== ======== ========= ========== ==========================
whole top, L = 2               231,760  45,082    +131 ps    ``make synth SYNTH_SIZES=2``
``cfec_dec_core``, L = 8       192,321  23,581    +32 ps     ``make synth-units``
``cfec_decision``, L = 8       34,266   6,521     +617 ps    ``make synth-units``
``cfec_ingress``               97,594   18,031    +32 ps     ``make synth-units``
``cfec_codecon``               41,383   8,647     +214 ps    ``make synth-units``
``cfec_dma``                   37,997   9,929     +767 ps    ``make synth-units``
``cfec_encoder``               62,304   6,154     +218 ps    ``make synth-units``
``cfec_regs``                  7,769    1,533     +806 ps    ``make synth-units``
``cfec_jobq``                  14,122   3,931     +232 ps    ``make synth-units``
============================== ======== ========= ========== ==========================

The whole top at L = 2 held 4 ``fakeram7_64x256`` and 2 ``fakeregfile_128x64``
macros when it was synthesized. The LLR read buffer of the DMA has since
added 2 ``fakeram7_64x256``, and ``cfec_dec_core`` at L = 8 holds 16 and 8.
Layout has not been run.
