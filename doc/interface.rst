Colonsay-FEC interface specification
====================================

Colonsay-FEC is a 5G NR polar codec on one clock. Software posts 32-byte
descriptors on three request rings in system memory (decode, blind search,
encode), rings a doorbell register, and reads 16-byte completion records from
one completion ring. The block fetches descriptors, LLR buffers and payloads
through its AXI4 master and writes payloads and records through the same port.
LLRs may also arrive on an AXI4-Stream port. This document gives everything
that is seen at the ports and registers. Codes follow TS 38.212 (clauses 5.1
for CRC, 5.3.1 for polar coding, 5.4.1 for rate matching, 6.3.1 for UCI and
7.3 for DCI).

Parameters and builds
---------------------

============ ======= ===================================================
Parameter    Default Meaning
============ ======= ===================================================
``L``        8       list size (2 and 4 for bring-up and proofs)
``ENCODER``  1       0 leaves the encoder out (decoder-only build)
``TAIL``     1       0 leaves tail control out
============ ======= ===================================================

A feature that a build leaves out reads as 0 in ``CAP``, and a descriptor
that needs it completes with status ``UNSUPPORTED``: an encode descriptor when
``ENCODER`` is 0, and a decode or blind-search descriptor with TAIL_EN when
``TAIL`` is 0. The tail-table registers stay mapped in a build without tail mode
and read back what was written. TAIL_ET keeps its effect there, because early
termination is part of every build, and the other tail-table registers have no
effect.

Ports
-----

All ports belong to ``i_clk``. Every output is driven from a register or from
logic of the same clock.

AXI4-Lite slave (32-bit, 4 KB window):

================== ===== ====== ===================================
Port               Dir   Width  Notes
================== ===== ====== ===================================
``i_clk``          in    1      320 MHz target
``i_rst_n``        in    1      synchronous, active low
``i_axil_awvalid`` in    1
``o_axil_awready`` out   1
``i_axil_awaddr``  in    12     byte address, bits [1:0] ignored
``i_axil_wvalid``  in    1
``o_axil_wready``  out   1
``i_axil_wdata``   in    32
``i_axil_wstrb``   in    4      byte enables
``o_axil_bvalid``  out   1
``i_axil_bready``  in    1
``o_axil_bresp``   out   2      OKAY or SLVERR
``i_axil_arvalid`` in    1
``o_axil_arready`` out   1
``i_axil_araddr``  in    12
``o_axil_rvalid``  out   1
``i_axil_rready``  in    1
``o_axil_rdata``   out   32
``o_axil_rresp``   out   2      OKAY or SLVERR
================== ===== ====== ===================================

AXI4 master (128-bit data, 40-bit address, 4-bit ID). Only INCR bursts of
``AxSIZE`` = 4 (16 bytes) are issued, of at most 16 beats, never crossing a
4 KB boundary. ``AxCACHE``, ``AxPROT``, ``AxLOCK`` and ``AxQOS`` are not
ports and should be tied to 0 by the integrator.

================== ===== ====== ===================================
Port               Dir   Width  Notes
================== ===== ====== ===================================
``o_axi_awvalid``  out   1
``i_axi_awready``  in    1
``o_axi_awid``     out   4
``o_axi_awaddr``   out   40     16-byte aligned
``o_axi_awlen``    out   8      beats minus one, at most 15
``o_axi_awsize``   out   3      always 4
``o_axi_awburst``  out   2      always INCR
``o_axi_wvalid``   out   1
``i_axi_wready``   in    1
``o_axi_wdata``    out   128
``o_axi_wstrb``    out   16
``o_axi_wlast``    out   1
``i_axi_bvalid``   in    1
``o_axi_bready``   out   1
``i_axi_bid``      in    4
``i_axi_bresp``    in    2
``o_axi_arvalid``  out   1
``i_axi_arready``  in    1
``o_axi_arid``     out   4
``o_axi_araddr``   out   40     16-byte aligned
``o_axi_arlen``    out   8      beats minus one, at most 15
``o_axi_arsize``   out   3      always 4
``o_axi_arburst``  out   2      always INCR
``i_axi_rvalid``   in    1
``o_axi_rready``   out   1
``i_axi_rid``      in    4
``i_axi_rdata``    in    128
``i_axi_rresp``    in    2
``i_axi_rlast``    in    1
================== ===== ====== ===================================

AXI4-Stream LLR input and interrupts:

================== ===== ====== ===================================
Port               Dir   Width  Notes
================== ===== ====== ===================================
``i_llr_tvalid``   in    1
``o_llr_tready``   out   1
``i_llr_tdata``    in    128    16 signed 8-bit LLRs, lane j in [8j+7:8j]
``i_llr_tkeep``    in    16     lanes present, contiguous from lane 0
``i_llr_tlast``    in    1      last beat of a frame
``i_llr_tid``      in    8      stream tag of the frame
``o_irq_cpl``      out   1      completion interrupt, level
``o_irq_err``      out   1      error interrupt, level
================== ===== ====== ===================================

AXI IDs
~~~~~~~

Each client of the master has its own ID, so the read data of one client
returns in order. Up to 16 reads are in flight in total.

======= ===== ==============================================
ID      Dir   Client
======= ===== ==============================================
0       read  descriptor fetch
1       read  LLR buffers
2       read  blind-search candidate tables
3       read  encoder payloads
0       write decoder payloads, results and completion records
1       write encoder output
======= ===== ==============================================

A read is issued only when its client has room for every beat of it, so
read data is never held back on the bus. Read data of different IDs may
arrive interleaved. ``o_axi_rready`` and
``o_axi_bready`` are high whenever the block is out of reset.

Reset
-----

``i_rst_n`` is synchronous and active low, and the block has one clock
domain, so a reset always covers the whole block. While ``i_rst_n`` is low and
in the first cycle after it rises, every ready and valid output is low.
From the second cycle after reset the AXI4-Lite slave accepts an access, and
``o_llr_tready`` follows the rules of the stream section. Every register
returns to its reset value, every ring is disabled with both indices at 0,
the completion phase returns to 1, and every job in flight is dropped without
a completion record. AXI transactions outstanding at reset are abandoned, so
the system must reset the interconnect and the memory controller's view of
the block together with the block. The LLR stream source must be reset with
it as well, and every frame it holds dropped, because the block takes the
first beat after a reset as the first beat of a frame and cannot tell the rest
of a frame cut by the reset from a new frame. The first stream job after a
reset may take any stream tag.

Memory formats
--------------

All multi-byte fields are little-endian. Word *i* of a structure is at byte
offset 4 *i*. Reserved fields must be written as 0 and read as 0.

A bit vector in memory (payloads, codewords, result payloads) places bit *i*
at byte ``i / 8``, bit position ``i % 8``. Bit 0 is the first bit of the
sequence in TS 38.212 order (``a_0`` for a payload, ``f_0`` for a codeword).
A vector of *n* bits written by the block covers exactly ``ceil(n/8)`` bytes
(write strobes are off beyond them), and the unused high bits of the last byte
are written as 0.

An LLR buffer holds one signed 8-bit LLR per byte, LLR *j* at byte *j*.
Positive values mean that the coded bit is more likely 0.

Decode descriptor (decode ring)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===== ======= ============== ==========================================
Word  Bits    Field          Meaning
===== ======= ============== ==========================================
0     15:0    TAG            returned in the completion record
0     23:16   STREAM_TAG     TID of this job's stream frame
0     24      SRC_STREAM     1: LLRs from the stream port, 0: from memory
0     25      LINK           0: downlink (DCI), 1: uplink (UCI)
0     26      TAIL_EN        1: tail mode with entry TAIL_IDX
0     27      SCALE_OVR      1: use FACTOR and SHIFT of word 2
0     31:28   TAIL_IDX       tail-table entry
1     10:0    A              payload bits
1     15:12   RETRIES        retries after a failed decision, 0 to 8
1     29:16   E              rate-matched length
2     7:0     RNTI_MASK      bit *i* enables RNTI entry *i* (downlink, ignored on the uplink)
2     15:8    FACTOR         LLR scale factor, used if SCALE_OVR
2     19:16   SHIFT          LLR scale shift, used if SCALE_OVR
3     31:0    reserved
4-5   63:0    LLR_ADDR       LLR buffer, 16-byte aligned (memory source)
6-7   63:0    OUT_ADDR       payload destination, 16-byte aligned
===== ======= ============== ==========================================

Blind-search descriptor (blind ring)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Word 0 has the layout of the decode descriptor, but SRC_STREAM, STREAM_TAG
and LINK are ignored (every candidate is a downlink DCI read from memory).
Word 1 bits [6:0] give the number of candidates (1 to 64), and bits [31:30]
give KIND, which is 0 for a search of DCI candidates as described here and 1
for a PBCH descriptor (see PBCH descriptor). A KIND of 2 or 3 is a parameter
error. Word 2 is as for decode, and word 3 is reserved. Words 4-5 give the
candidate table address and words 6-7 the result buffer address, both 16-byte
aligned.

A candidate table entry is 16 bytes: words 0-1 hold the candidate's LLR
buffer address, word 2 holds A in [10:0] and E in [29:16], and word 3 is
reserved. A result entry is 32 bytes, one per candidate in table order:

===== ======= ============== ==========================================
Word  Bits    Field          Meaning
===== ======= ============== ==========================================
0     7:0     STATUS         status of this candidate
0     10:8    RNTI_IDX       matched RNTI entry
0     11      RNTI_HIT       RNTI_IDX and RNTI are valid
0     14:12   PATH           selected path slot
0     25:16   METRIC         metric of the selected path
1     15:0    RNTI           matched RNTI value
2-7           PAYLOAD        payload bits 0 to A-1, rest 0
===== ======= ============== ==========================================

An error met by one candidate affects only that candidate's result entry,
and the block goes on with the next candidate. After an error on the table
read itself, every candidate not yet read gets an entry with status
``TABLE_ERR``. Every candidate therefore always gets an entry. The
descriptor's completion status is ``OK`` when every entry holds ``OK``,
``CRC_FAIL`` or ``EARLY_TERM``, and ``CAND_ERR`` otherwise. CAND_PASS in the
completion record counts the entries with ``OK``.

Word 1 bit 11 (ET_EN) turns on early termination of the descriptor's
candidates with the P and THETA of tail-table entry TAIL_IDX, whether TAIL_EN
is set or not (see Early termination). The other bits of word 1 from bit 7 to
bit 29 are reserved, RETRIES among them, because blind candidates are never retried.
A count of 0 or above 64 is a parameter
error, and so is an address bit above bit 39 or a misaligned table or result
address. TAIL_EN applies the tail entry to every candidate, and makes the
descriptor ``UNSUPPORTED`` in a build without tail mode. A
descriptor that fails with ``DESC_READ_ERR``, ``PARAM_ERR`` or ``UNSUPPORTED``
reads no table and writes no entries.

A candidate gets ``PARAM_ERR`` in its entry when A is outside 12 to 140, E is
0 or above 8,192, E is below A + 24, a reserved bit of its table entry is set,
or its LLR address has a bit above bit 39 set or is not 16-byte aligned. An
entry read with an error gets ``TABLE_ERR`` whatever its fields hold. Only an
entry with ``OK`` carries RNTI_IDX, RNTI_HIT, PATH, METRIC, RNTI and the
payload, and every other field of the entry is written as 0.

When a result write fails, the descriptor completes with ``WRITE_ERR``, and
CAND_PASS still counts the entries that hold ``OK``. CYCLES of a blind-search
record is the sum of its candidates' decode cycles, those of a candidate
stopped by early termination included, saturating at 65,535.

The decoder takes jobs from the decode and blind rings in turn. A blind
descriptor counts as one job, so its candidates are dispatched back to back
with no decode job between them, and the other ring goes next when it has a
job waiting. Every candidate is loaded and built while the one before it
decodes, so at nominal memory latency the decoder never waits for a
candidate. A candidate then costs its decode cycles plus 7 cycles of the
decoder's own start and end, the same spacing as two decode jobs of the same
code back to back: 452 cycles for the DCI (A = 40, E = 432) at L = 8. A
candidate that takes longer than that is a failure of ``top_blind_throughput``
(44 candidates).

PBCH descriptor (blind ring)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A blind-ring descriptor with KIND 1 asks for the PBCH of up to eight bursts
to be combined and decoded (see PBCH soft combining). It points at a burst
table and a result record:

===== ======= ============== ==========================================
Word  Bits    Field          Meaning
===== ======= ============== ==========================================
0     15:0    TAG            returned in the completion record
0     27      SCALE_OVR      1: use FACTOR and SHIFT of word 2
1     6:0     COUNT          bursts in the table, 1 to 8
1     25:16   CELL_ID        physical cell ID, 0 to 1,007
1     27:26   LMAX           L_max of the cell, 0: 4, 1: 8, 2: 64
1     31:30   KIND           1
2     15:8    FACTOR         LLR scale factor, used if SCALE_OVR
2     19:16   SHIFT          LLR scale shift, used if SCALE_OVR
3     15:0    HYP_MASK       bit *t* enables the hypothesis t0 = *t*
4-5   63:0    TABLE_ADDR     burst table, 16-byte aligned
6-7   63:0    RESULT_ADDR    result record, 16-byte aligned
===== ======= ============== ==========================================

STREAM_TAG, LINK, TAIL_IDX and RNTI_MASK are ignored. SRC_STREAM (word 0
bit 24), TAIL_EN (word 0 bit 26), ET_EN (word 1 bit 11) and RETRIES (word 1
[15:12]) must be 0, and every other bit of words 1 to 3 is reserved. The
descriptor is a parameter error when any of them is set, when COUNT is 0 or
above 8, CELL_ID is above 1,007, LMAX is 3 or HYP_MASK is 0, or when an
address has a bit above bit 39 set or is not 16-byte aligned. Because
PARAM_ERR comes before UNSUPPORTED, TAIL_EN is a parameter error in the
build without tail mode as well. A descriptor that fails with
DESC_READ_ERR or PARAM_ERR reads no table and writes no result.

A burst table entry is 16 bytes:

===== ======= ============== ==========================================
Word  Bits    Field          Meaning
===== ======= ============== ==========================================
0-1   63:0    LLR_ADDR       the burst's 864 LLRs, 16-byte aligned
2     7:0     OFFSET         half frames from the first burst
===== ======= ============== ==========================================

The other bits of words 2 and 3 are reserved. The job completes with
PARAM_ERR, decoding nothing, when the OFFSET of entry 0 is not 0, the
offsets do not rise strictly, an OFFSET is above 15, an LLR_ADDR has a bit
above bit 39 set or is not 16-byte aligned, or a reserved bit of an entry is
set.

The result record is 16 bytes and is written only when the job completes with
OK:

===== ======= ============== ==========================================
Word  Bits    Field          Meaning
===== ======= ============== ==========================================
0     31:0    PAYLOAD        payload bits 0 to 31 (MIB and timing bits)
1     3:0     T0             half frame of the first burst in its TTI
1     11:8    BURSTS         bursts combined in the passing group
1     14:12   PATH           selected path slot
1     25:16   METRIC         metric of the selected path
2     4:0     GROUPS         groups decoded, the passing one included
===== ======= ============== ==========================================

The rest of the record is written as 0. The completion record of a PBCH
descriptor carries STATUS, PATH, METRIC and CYCLES as for a decode job, and
its RNTI fields, CAND_PASS and ATTEMPT read 0.

Encode descriptor (encode ring)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===== ======= ============== ==========================================
Word  Bits    Field          Meaning
===== ======= ============== ==========================================
0     15:0    TAG            returned in the completion record
0     25      LINK           0: downlink (DCI), 1: uplink (UCI)
1     10:0    A              payload bits
1     29:16   E              rate-matched length
2     15:0    RNTI           scrambles the last 16 CRC bits (downlink, ignored on the uplink)
3     31:0    reserved
4-5   63:0    IN_ADDR        payload, 16-byte aligned
6-7   63:0    OUT_ADDR       codeword destination, E bits
===== ======= ============== ==========================================

A segmented codeword of odd E ends with one bit written as 0.

Completion record
~~~~~~~~~~~~~~~~~

===== ======= ============== ==========================================
Word  Bits    Field          Meaning
===== ======= ============== ==========================================
0     15:0    TAG            from the descriptor
0     27:16   INDEX          slot of the descriptor in its ring
0     29:28   RING           0 decode, 1 blind search, 2 encode
0     31      PHASE          1 on the first lap, toggles on every lap
1     7:0     STATUS         see below
1     10:8    RNTI_IDX       matched RNTI entry (downlink decode)
1     11      RNTI_HIT       RNTI_IDX and RNTI are valid
1     14:12   PATH           selected path slot
1     25:16   METRIC         path metric of the selected path
2     15:0    RNTI           matched RNTI value
2     31:16   CYCLES         decode cycles, saturating at 65,535
3     6:0     CAND_PASS      blind search: result entries with status OK
3     11:8    ATTEMPT        decode: the attempt whose decision is reported
===== ======= ============== ==========================================

Fields that do not apply to a job read 0. A record whose status is not OK has
RNTI_IDX, RNTI_HIT, RNTI, PATH and METRIC at 0. A blind-search record carries
STATUS, CYCLES and CAND_PASS, and its RNTI fields, PATH, METRIC and ATTEMPT
read 0. CYCLES is kept for every job that was decoded (CRC_FAIL and WRITE_ERR
included), and reads 0 for every job that ends with LLR_READ_ERR, LENGTH_ERR,
TIMEOUT or MISSING_FRAME, a segmented job whose second block fails included.
The record of a failed descriptor fetch has TAG 0, because the descriptor never
arrived. Software should clear the ring memory to zero before enabling the completion ring, so that a slot with
PHASE equal to the current lap's value is always new.

Status codes
~~~~~~~~~~~~

====== ================= =================================================
Code   Name              Meaning
====== ================= =================================================
0x00   OK                payload written
0x01   CRC_FAIL          no path passed its CRC, PC and RNTI checks, no payload written
0x02   DESC_READ_ERR     the descriptor fetch returned SLVERR or DECERR
0x03   LLR_READ_ERR      a read of the job's LLRs or payload failed
0x04   WRITE_ERR         a payload or result write failed
0x05   PARAM_ERR         a descriptor field is out of range
0x06   LENGTH_ERR        the stream frame was shorter or longer than E
0x07   TIMEOUT           no stream frame before the stream timeout
0x08   UNSUPPORTED       the build lacks the feature
0x09   MISSING_FRAME     a later job's frame arrived first
0x0A   TABLE_ERR         the candidate-table or burst-table read failed
0x0B   CAND_ERR          blind search: an entry holds an error status
0x0C   EARLY_TERM        blind search, result entries only: the candidate was stopped by its metric threshold
====== ================= =================================================

When several errors apply to one descriptor, the status is the first of
DESC_READ_ERR, PARAM_ERR and UNSUPPORTED. A descriptor is out of range
(``PARAM_ERR``) when A is outside 12 to 140
(downlink) or 12 to 1,706 (uplink), RETRIES is above 8, E is 0 or above 8,192, E (per code
block) is below K plus the parity-check bits, a reserved field or an
address bit above bit 39 is set, or an address is not 16-byte aligned.
LLR_ADDR is checked only for jobs that read their LLRs from memory.

Ring order
~~~~~~~~~~

Completion records are written in the order jobs finish. Jobs of one ring
complete in ring order in every case, including errors: a job that fails
before decoding travels down the job pipeline as an empty job carrying its
status. The order between rings is free. A completion record is written only
after the B responses of all the job's payload and result writes have
arrived. When the completion ring is full, finished jobs wait and the
pipeline behind them stalls; nothing is dropped.

Register map
------------

Registers are 32 bits wide at 4-byte offsets. An access to an unmapped
offset returns SLVERR and has no effect. Write strobes select bytes. Fields
not listed read 0 and ignore writes. RW1C bits clear when written with 1. A
write to a read-only register is ignored and answered OKAY, and ERR_ACK reads
0.

========= ================== ===== ============ ==============================================
Offset    Name               Type  Reset        Fields
========= ================== ===== ============ ==============================================
0x000     ID                 RO    0xCFEC0101   [31:16] 0xCFEC, [15:8] major, [7:0] minor
0x004     CAP                RO    build        see below
0x008     CTRL               RW    0            [0] DEC_EN, [1] BLIND_EN, [2] ENC_EN, [3] CPL_EN
0x00C     STATUS             RO    0x00000008   [0] DEC_BUSY, [1] ENC_BUSY, [2] CPL_HALTED, [3] IDLE
0x010     LLR_SCALE          RW    0x00000001   [7:0] FACTOR, [11:8] SHIFT
0x014     STREAM_TIMEOUT     RW    0            [31:0] cycles, 0 turns the timeout off
0x020     IRQ_STATUS         RW1C  0            [0] CPL, [1] CPL_WRITE_ERR, [2] STREAM_DROP, [3] JOB_ERR
0x024     IRQ_ENABLE         RW    0            same bits as IRQ_STATUS
0x028     COAL_COUNT         RW    1            [7:0] completions per interrupt, 0 acts as 1
0x02C     COAL_TIMER         RW    0            [15:0] cycles from the first pending completion, 0 off
0x030     ERR_ACK            WO    -            [0] write 1: retry the halted completion write
0x040     ERR_REC0..3        RO    0            the latched completion record, words 0 to 3
0x050     ERR_SLOT           RO    0            [11:0] completion ring slot of the latched record
0x060     STAT_JOBS          RO    0            completion records written
0x064     STAT_CRC_FAIL      RO    0            jobs completed with CRC_FAIL
0x068     STAT_STREAM_DROP   RO    0            stream frames drained for a stale tag
0x06C     STAT_ERRORS        RO    0            jobs completed with any other non-OK status
0x070     STAT_RETRIES       RO    0            retry decodes run to their end
0x074     STAT_RETRY_OK      RO    0            jobs completed with OK on a retry
0x078     STAT_EARLY_TERM    RO    0            blind candidates stopped by early termination
0x100     DEC_BASE_LO        RW    0            [31:4] ring base address bits [31:4]
0x104     DEC_BASE_HI        RW    0            [7:0] ring base address bits [39:32]
0x108     DEC_SIZE           RW    0            [3:0] log2 of the entries, 0 to 12
0x10C     DEC_PROD           RW    0            [11:0] producer index (doorbell)
0x110     DEC_CONS           RO    0            [11:0] consumer index
0x120     BLIND_*            -     -            as DEC_*, offsets 0x120 to 0x130
0x140     ENC_*              -     -            as DEC_*, offsets 0x140 to 0x150
0x160     CPL_BASE_LO/HI     RW    0            as DEC_BASE_LO/HI
0x168     CPL_SIZE           RW    0            as DEC_SIZE
0x16C     CPL_PROD           RO    0            [11:0] producer index (hardware)
0x170     CPL_CONS           RW    0            [11:0] consumer index (software)
0x200     RNTI0..7           RW    0            [15:0] RNTI, [16] ENABLE; entry *i* at 0x200 + 4 *i*
0x300     TAIL_T(i)          RW    0            [10:0] T, [15:12] FORKS; entry *i* at 0x300 + 32 *i*, *i* from 0 to 15
0x304     TAIL_S01(i)        RW    0            [9:0] S0, [15] S0_VALID, [25:16] S1, [31] S1_VALID
0x308     TAIL_S23(i)        RW    0            [9:0] S2, [15] S2_VALID, [25:16] S3, [31] S3_VALID
0x30C     TAIL_S45(i)        RW    0            [9:0] S4, [15] S4_VALID, [25:16] S5, [31] S5_VALID
0x310     TAIL_S67(i)        RW    0            [9:0] S6, [15] S6_VALID, [25:16] S7, [31] S7_VALID
0x314     TAIL_ET(i)         RW    0            [10:0] P, [31:16] THETA
========= ================== ===== ============ ==============================================

Offsets 0x318 and 0x31C + 32 *i* are unmapped, so the tail table spans 0x300 to 0x4FF. ``SIZE`` values above 12 read back as 12.
``CAP`` holds [0] DECODER, [1] BLIND, [2] ENCODER, [3] TAIL,
[4] SEGMENTATION, [5] FAST_NODES, [6] RETRY, [7] EARLY_TERM, [11:8] L, [15:12] log2 of the largest
mother code (10), [19:16] log2 of the largest ring (12), [20] PBCH.

STATUS.DEC_BUSY is 1 while the decoder job pipeline holds a job, from the
cycle after the job is dispatched until its decision has released the job's
code contexts, channel-buffer halves and decision-memory slots.
STATUS.ENC_BUSY is 1 while the encoder holds an encode job, from the cycle
after it takes the job until the write-back stage takes its completion, which
follows the B response of the codeword write (or the end of a failed payload
read) and does not happen while CPL_EN is 0. STATUS.IDLE is 1 when every
enabled request ring has been read up to PROD and no descriptor or table read,
job, payload write or record write is in progress or waiting. A record held
back by CPL_EN or by a halted completion ring also keeps IDLE at 0.

Rings
~~~~~

A ring of ``2^SIZE`` entries holds at most ``2^SIZE - 1`` entries, because
equal indices mean empty. A request ring is empty when PROD equals CONS.
Software writes descriptors, then advances PROD (modulo the ring size). The
block fetches the descriptor at CONS, advances CONS once the descriptor is
read, and never reads beyond PROD. The completion ring is full when
``(CPL_PROD + 1) mod 2^SIZE`` equals CPL_CONS.

BASE and SIZE of a ring take effect only while the ring is disabled. A write
to either while the ring's enable bit (or CPL_EN) is set is ignored. A write
to BASE or SIZE of a disabled ring also sets both of its indices to 0 and, for
the completion ring, PHASE to 1. Such a write is called a clear below.

Clearing a request ring's enable stops new descriptor reads, and every
descriptor whose read was issued still completes. This holds for a read that
returns after the ring has been cleared, once or several times. Such a
descriptor completes as a descriptor of the old ring. Its record carries the
TAG that was read and its slot in the old ring as INDEX, and it comes before
the record of any descriptor of the cleared ring. Its return moves neither
CONS nor the read position of the cleared ring, so CONS reads 0 until the
first descriptor of the cleared ring has been read. Its tail entry and
LLR_SCALE are taken when its read returns. At most two descriptor reads of a
ring are in flight at a time, so at most two descriptors complete in this way
after a clear.

Clearing CPL_EN stops the block from starting payload, result-entry and
record writes, and the write-back stage takes no finished job until CPL_EN is
set again. A write that had already been started still goes out in full.
After the B response of the AXI4-Lite write that clears CPL_EN, the bursts of
at most one more write with AWID 0 therefore appear on the AW channel. That
write is one payload, result entry or record, in two bursts where it crosses
a 4 KB boundary. B responses of earlier writes are still taken and counted.
The decision holds each finished decode job or blind candidate until the
write-back stage has taken its result and payload, and starts no further
decision meanwhile, so the jobs dispatched behind it keep STATUS.DEC_BUSY at 1
while CPL_EN is 0. The encoder's own codeword writes (AWID 1) are not held, so
the job in the encoder finishes them and then waits in the encoder, with
ENC_BUSY at 1, until the write-back stage takes its completion.

A record write can still be in flight after CPL_EN is cleared. If the
completion ring is then cleared, that write does not count. Its response is
ignored, CPL_PROD stays at 0, and the record is written again into slot 0 of
the cleared ring with PHASE 1 once CPL_EN is set. A record that halted the
ring and is cleared before ERR_ACK is retried the same way, without ERR_ACK
(see Completion-record write errors). Software should not read the old ring
after clearing it, because the first copy of such a record may still land
there.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A doorbell write while the ring is being fetched
     - Order free. The fetcher sees the old or the new PROD, and no entry is lost or read twice.
   * - A CPL_CONS write while a record is being written
     - Order free. The new value counts from the next cycle.
   * - An IRQ_STATUS clear in the cycle a bit is set
     - The set wins and the bit stays 1.
   * - A COAL_COUNT or COAL_TIMER write with completions pending
     - The new value applies to the next comparison, so a count already at or above the new COAL_COUNT sets CPL in the next cycle.
   * - An RNTI entry rewrite while jobs are queued
     - A job uses the RNTI table as it stands when its decision starts. A job with retries uses, for each attempt, the table as it stands when that attempt's decision starts.
   * - A tail-table rewrite while jobs are queued
     - A job uses the entry as it stood when CONS moved past its descriptor, copied by the rule under Tail mode.
   * - An LLR_SCALE rewrite while jobs are queued
     - A job uses LLR_SCALE as it stood when CONS moved past its descriptor. A write is in the copy when the later of its AW and W handshakes is no later than the R handshake of the descriptor's second 16-byte beat, and not otherwise. The candidates of a blind-search descriptor all use the value of their descriptor.
   * - A STREAM_TIMEOUT rewrite while a job waits
     - The new value applies from the next cycle, counted from the job's start of waiting.
   * - ERR_ACK while the completion ring is not halted
     - Ignored. An ERR_ACK acts on a failed record write when the later of its AW and W handshakes comes after that write's B response, and is ignored when it comes with that response or before it.
   * - A CPL_BASE or CPL_SIZE write while a record write is outstanding
     - The record is written again into slot 0 of the cleared ring, as stated under Rings.
   * - An AXI4-Lite read and write of one register
     - Both complete. The read returns the value before the write when its AR handshake is no later than the later of the write's AW and W handshakes, and the new value otherwise.

Interrupts
~~~~~~~~~~

``o_irq_err`` is high while any of IRQ_STATUS [3:1] is set together with its
enable. It rises four cycles after the B response of a failed
completion-record write (CPL_WRITE_ERR) or of a record written with a status
other than OK and CRC_FAIL (JOB_ERR), and three cycles after the handshake of
the first beat of a stream frame drained for a stale tag (STREAM_DROP). The
last delay holds when that beat is compared with the waiting job's tag in the
cycle after its handshake. A beat that waits in the ingress (behind an earlier
beat, for a stalled ingress pipeline or for the next stream job) is compared
later, and ``o_irq_err`` then rises two cycles after the comparison.

``o_irq_cpl`` is high while IRQ_STATUS [0] is set with its enable. The block
counts completion records written since CPL was last set. A record counts as
written when the B response of its write arrives. CPL is set when
the count reaches COAL_COUNT, or when COAL_TIMER is not 0 and that many
cycles have passed since the first record of the count was written. Setting
CPL clears the count. ``o_irq_cpl`` rises four cycles after the B response of
the record that brings the count to COAL_COUNT.

Each IRQ_STATUS bit is set by its event whatever IRQ_ENABLE holds.

Completion-record write errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An error response on a completion record write halts the completion ring.
The record and its slot are latched in ERR_REC0..3 and ERR_SLOT, CPL_PROD does
not advance, STATUS.CPL_HALTED is set, and CPL_WRITE_ERR is raised. Finished
jobs wait behind the halted record. Writing 1 to ERR_ACK retries the same
record in the same slot with the same PHASE. On success the ring resumes and
nothing after it is lost.

The ring stays halted until ERR_ACK is written or the ring is cleared, and
STATUS.CPL_HALTED then reads 0. After a clear the record is written into
slot 0 of the cleared ring with PHASE 1 once CPL_EN is set, with no ERR_ACK
needed. An ERR_ACK written after the clear is ignored, as the ring is no
longer halted. Neither ERR_ACK nor a clear changes ERR_REC0..3, ERR_SLOT or
IRQ_STATUS, so the latched record stays until the next record write error.
The retried record counts in STAT_JOBS and towards CPL once its write
succeeds, and it raises CPL_WRITE_ERR again only if its own write fails.

Stream input
------------

Stream LLRs are consumed only by decode jobs whose descriptor sets
SRC_STREAM, in decode-ring order. One frame, ended by TLAST, carries the E
LLRs of one job, all code blocks included, in transmission order, 16 per
beat from lane 0. TKEEP may be partial only on the last beat. Every beat of a
frame carries the job's STREAM_TAG on TID.

Software numbers the stream tags of successive stream jobs in ring order,
modulo 256. ``o_llr_tready`` is low while no stream job waits for its frame.
With a job waiting, the first beat of a frame is compared with the job's
tag, using the difference ``d = (TID - STREAM_TAG) mod 256``:

======== =======================================================================
d        Action
======== =======================================================================
0        the frame belongs to the job and is loaded
1-127    the frame belongs to a later job: the waiting job completes with MISSING_FRAME and the beat is held for the next stream job
128-255  a stale frame: drained to TLAST, counted in STAT_STREAM_DROP, STREAM_DROP raised, the job keeps waiting
======== =======================================================================

A frame with more than E LLRs is drained to TLAST and the job completes with
LENGTH_ERR. A frame that ends before E LLRs, whose TID changes before TLAST,
or that has a partial TKEEP on a beat other than its last, completes the job
with LENGTH_ERR, and the rest of the frame is drained. When no stream job
waits, the rest stays at the port and is drained, without counting as a stale
frame, once the next stream job waits. A beat whose TID differs
from the frame's also ends a frame that is being drained, and it starts a new
frame that is compared again. A stream job that completes with PARAM_ERR or
UNSUPPORTED still waits for its frame by the rules above and drains it to
TLAST, and its record keeps that status. A stream job starts waiting when it owns the stream input
and a channel-buffer half. When STREAM_TIMEOUT is not 0 and that many cycles
pass from then without the first beat of its frame, the job completes with
TIMEOUT. The count goes on while stale frames are drained. ``o_llr_tready`` may also be low while
no channel buffer half is free.

The ingress writes one LLR per channel-buffer bank (codeword position
modulo 32) per cycle and holds a beat until all its lanes are written. A beat
whose 16 LLRs fall into 16 distinct banks is taken every cycle, which holds
for the downlink with N of 512. The measured rates of the target codes are
1.00 cycles per beat for the DCI (A = 40, E = 432) and 1.76 cycles per beat
for the UCI (A = 200, E = 1,024), whose channel deinterleaving walks the
triangle one column segment per cycle (``make test``, ``unit_ingress``).
A load therefore ends well inside the decode of the previous job.

LLR scaling
-----------

Every incoming LLR ``x`` (signed 8-bit) is scaled by FACTOR ``f`` (unsigned
8-bit) and SHIFT ``s``, rounded half up and saturated to the 6-bit channel
range::

    y = clamp(floor((x * f + r) / 2^s), -31, 31),   r = 2^(s-1) if s > 0 else 0

FACTOR and SHIFT come from the descriptor when SCALE_OVR is set and otherwise
from LLR_SCALE as it stood when CONS moved past the descriptor.

Rate recovery
-------------

The block derives, for each code block, the mother length N, the number of
information bits K (payload plus CRC), the parity-check bits and the
rate-matching mode by TS 38.212 clauses 5.3.1, 5.4.1 and 6.3.1 (uplink) or
7.3 (downlink). Downlink uses CRC24C, N at most 512 and input interleaving.
Uplink uses CRC6 with three parity-check bits for A from 12 to 19, CRC11
for larger A, N at most 1,024 and channel interleaving. Uplink jobs with A at
least 1,013, or A at least 360 with E at least 1,088, are split into two code
blocks of ``ceil(A/2)`` payload bits and ``floor(E/2)`` LLRs each; an odd A
puts one filler zero at the head of block 1, and a trailing odd LLR is
discarded.

The LLR with rate-matched index *k* (after channel deinterleaving on the
uplink) goes to codeword position ``J(y)``, where ``J`` is the sub-block
interleaver pattern and ``y = k + N - E`` for puncturing and ``y = k mod N``
for shortening and repetition. Positions that receive no LLR read 0 when
punctured and +31 when shortened. A position that receives several LLRs
(repetition) holds their sum, saturated to -31..31 at each addition, in the
order of arrival (transmission order, which on the uplink is the order before
channel deinterleaving).

Decoding rules
--------------

The decoder is a CRC-aided successive-cancellation list decoder over the
N-bit codeword in natural order. These rules fix every bit of its result, so
a reference model can reproduce the payload, the selected path and the
metric exactly.

Arithmetic
~~~~~~~~~~

Channel LLRs are 6-bit, internal LLRs 8-bit and saturate to -127..127::

    f(a, b)    = sgn(a) sgn(b) min(|a|, |b|),  sgn(v) = -1 if v < 0 else +1
    g(a, b, u) = clamp(b + (1 - 2u) a, -127, 127)

The hard decision of an LLR ``v`` is 1 if ``v < 0`` and 0 otherwise. Deciding
bit value ``b`` against an LLR ``v`` costs the penalty ``|v|`` when ``b``
differs from the hard decision and 0 otherwise (equation 4 of the tailored
CA-SCL paper). Path metrics are 10-bit unsigned and saturate at 1,023.

List decoding
~~~~~~~~~~~~~

The decoder cuts the successive-cancellation tree into leaves of up to 64
bits and decides them in tree order (``CAP.FAST_NODES`` reads 1). Starting
from the root, a node of 2 to 64 bits that holds no parity-check bit is a
leaf when its bits match one of the patterns below, tested in this order.
Every other node is split into its two children, and so is every node of
more than 64 bits. A single bit is always a leaf.

================= ===============================================
Leaf              Bits of the node
================= ===============================================
Rate-0            all frozen, including a single frozen bit
Rate-1            all information, 2 bits or more
repetition        all frozen except the last
SPC               the first frozen, all others information
information bit   a single information bit
parity-check bit  a single parity-check bit
================= ===============================================

Because repetition is tested before SPC, a two-bit node (frozen,
information) is a repetition leaf.

Decoding starts with one live path in slot 0 with metric 0. A leaf is
decided in steps of two kinds:

* A fork step forms two candidates for every live path in slot *p*: the
  candidate ``c = 2p`` with increment ``d0`` and the candidate ``c = 2p + 1``
  with increment ``d1``. The L survivors are the L smallest candidates in the
  order (metric, c), so a tie goes to the lower candidate index. Survivor *j*
  in that order takes slot *j*, inherits the state of its parent path, and
  applies its candidate. When fewer than L candidates exist, the slots beyond
  them are dead.
* A one-candidate step adds an increment to the metric of every live path in
  place.

Every increment is computed exactly and is never negative. The metric
saturates at 1,023 when the increment is added, and after every step the
smallest metric over live paths is subtracted from every live path.

For a leaf of size S, path *p* holds the leaf LLRs ``a[0..S-1]`` and their
hard decisions ``h[i]``. Its reliability order ``r[0], r[1], ...`` lists the
leaf offsets sorted by ``|a[i]|`` and then by offset, lowest first. The order
is computed once at the start of the leaf and moves with the path when paths
fork, as do the bits that the path has decided so far in the leaf. The leaf
types are decided as follows:

* Rate-0: one one-candidate step with the increment ``sum of |a[i]| over
  a[i] < 0``. Every bit is decided 0.
* Information bit: one fork step. ``d0`` and ``d1`` are the penalties of
  deciding 0 and 1, and the bit takes the low bit of ``c``.
* Parity-check bit: the bit is decided as ``y[0]`` of the path's
  parity-check register, in one one-candidate step whose increment is the
  penalty of that value.
* Repetition: one fork step. ``d0`` is the sum of ``|a[i]|`` over
  ``a[i] < 0`` and ``d1`` the sum of ``a[i]`` over ``a[i] > 0``. Every bit
  of the leaf takes the low bit of ``c``.
* Rate-1: the decided bits start as ``h``. There are ``min(L - 1, S)`` fork
  steps. Step *t* has ``d0 = 0`` and ``d1 = |a[r[t]]|``, and the candidate
  ``2p + 1`` flips bit ``r[t]``.
* SPC: the decided bits start as ``h``, and ``q`` is the XOR of all ``h``.
  Step 0 is a one-candidate step that flips bit ``r[0]`` when ``q = 1``, with
  the increment ``q |a[r[0]]|``. Steps 1 to ``min(L, S) - 1`` are fork
  steps. Step *t* has ``d0 = 0``, and ``d1 = |a[r[t]]| + |a[r[0]]|`` while
  bit ``r[0]`` still equals ``h[r[0]]`` or ``|a[r[t]]| - |a[r[0]]|`` once it
  has been flipped. The candidate ``2p + 1`` flips both ``r[t]`` and
  ``r[0]``.

For Rate-1 and SPC leaves the low bit of ``c`` is the flip decision, not the
bit value. For Rate-1 the two readings order the candidates alike, because
the two candidates of a path tie only when ``a[r[t]] = 0``, where ``h`` is 0.

The bits decided for a leaf are its codeword bits (partial sums). The u bits
of the leaf are their polar transform of size S, and these u bits are the
decisions that the decision stage reads. For a single bit the two are the
same.

Each path carries a 5-bit cyclic parity-check register ``y[0..4]``, cleared
at the start. The register steps over every bit index in order, including
every index of a multi-bit leaf once that leaf is decided. At each index it
first rotates, ``y <- (y[1], y[2], y[3], y[4], y[0])``. At an information
index holding the u bit ``u``, it then sets ``y[0] <- y[0] xor u``. Frozen
and parity-check indices leave it as rotated, and a parity-check bit reads
``y[0]`` after the rotation for its own index (TS 38.212 clause 5.3.1.2).

Decision
~~~~~~~~

After the last leaf, the information bits of each live path (the
non-frozen, non-parity-check positions in ascending index order) form the
sequence ``c'`` of K bits. On the downlink ``c[Pi(k)] = c'[k]`` undoes the
input interleaver of TS 38.212 clause 5.3.1.1; on the uplink ``c = c'``.

* Downlink: the first A bits are the payload. The CRC24C is computed over
  24 ones followed by the payload. The path passes when the first 8 CRC bits
  equal bits A to A+7 of ``c``, and the 16-bit value
  ``rnti = crc[8:23] xor c[A+8:A+23]`` (first bit most significant) equals the
  RNTI of an entry that is enabled and selected by RNTI_MASK. RNTI_IDX is the
  lowest such entry.
* Uplink: the CRC6 or CRC11 of the payload must equal the last bits of
  ``c``, and every parity-check bit must equal the value of the path's
  parity-check register, run again over the path's decisions. On a
  segmented job with odd A, a path of the first block that decided its
  filler bit as 1 fails.

The passing live path with the smallest metric is selected, ties to the
lower slot. Its payload is written to OUT_ADDR and the completion carries its
slot and metric. If no path passes, the job completes with CRC_FAIL, no
payload is written, and PATH and METRIC read 0.

Retries
~~~~~~~

A decode job with RETRIES set to *R* above 0 may decode a code block again
after its decision fails, up to *R* times, each time with one pruning
decision changed. Attempt 0 is the ordinary decode, and attempt *r* is retry
*r*. Every attempt decodes the same channel LLRs from the first leaf with the
rules above, so attempt *r* repeats attempt 0 exactly up to its flipped step.

Fork steps are numbered from 0 in decoding order in every attempt, each fork
step of an information bit, repetition, Rate-1 or SPC leaf counting once, in
list and tail mode alike. One-candidate steps and tail leaves decided without
a sort are not numbered. At a fork step the candidates of the live paths are
ranked in the order (metric, c), where the metric is the saturated sum of the
parent metric and the increment. Let *V* be the number of these candidates.
When *V* exceeds L the step discards at least one candidate, and its gap is
the metric of the candidate ranked L minus that of the candidate ranked
L - 1 (ranks counted from 0).

Attempt 0 builds the block's flip list, a list of at most 8 entries (step,
gap) sorted by gap, ties to the earlier step. Every fork step that discards
a candidate is offered to the list in step order. It is inserted behind the
entries whose gap is at most its own when the list holds fewer than 8
entries or its gap is below the largest gap in the list, and the last entry
then falls off a full list. Retries do not change the list.

Retry *r* flips the step of list entry *r* - 1 (counted from 0) by shifted
pruning. At that step the survivors are the candidates ranked L to
``V - 1``, in rank order: the candidate ranked L takes slot 0, and slots from
``V - L`` on are dead. Every other step follows the rules above, and
normalization follows every step as before.

After every attempt the decision runs over every live path as described
below. The block ends on the first attempt that passes, or with CRC_FAIL when
*R* retries have run or the flip list has no entry for the next retry. For
a segmented job each code block has its own list and up to *R* retries of its
own. The first block in block order that fails with a retry left is retried,
and the decision then runs again over both blocks. A block that fails with no
retry left ends the job with CRC_FAIL. The completion record of a decode job
carries in ATTEMPT the attempt whose decision is reported: the attempt that
passed for OK and WRITE_ERR, and the last attempt decoded for CRC_FAIL (for
a segmented job, the larger value of its two blocks). Every other status
reads 0. CYCLES is the sum of the decode
cycles of every attempt of the job. STAT_RETRIES counts every retry decode
that runs to its end, and STAT_RETRY_OK every job that completes with OK and
an ATTEMPT above 0. With RETRIES at 0 a job decodes, completes and is counted
exactly as in a build without retries, and ATTEMPT reads 0.

A flipped fork step takes 3 cycles more than the same step unflipped, so a
retry takes the decode cycles of attempt 0 plus 3. While a code block waits
for its decision, the next block may already be decoding. When a retry is
due, that block is stopped within 64 cycles, the retry decodes at once, and
the stopped block then decodes again from its first leaf, counting only the
cycles of that last start. A stopped block keeps its channel-buffer half,
code context and decision-memory slot, and its results are those of a block
that was never stopped. Decisions stay in job order: once a job is sent back
for a retry, no later job, an empty job included, starts its decision until
that job's decision is final. Only a first attempt is ever stopped.

Latency with retries. The latency limits of the specification apply with
RETRIES at 0. A job that is retried *n* times completes at most *n* times
a retry cost later than the same job with RETRIES at 0, and every job queued
behind it is delayed by at most the same amount. A job with RETRIES above 0
also holds its channel-buffer halves until its decision is final, so a job
queued behind it may start its load up to that decision's time later even
when no retry runs. The retry costs and that hold are:

========================= ========== =================== =====================
Code                      Retry cost Failing, RETRIES 8  Hold of a queued load
========================= ========== =================== =====================
DCI (A = 40, E = 432)     620        6,160               120
UCI (A = 200, E = 1,024)  1,420      14,860              200
========================= ========== =================== =====================

The failing column is the latency limit of the code plus eight retry costs,
for a job that fails every attempt. For other codes a retry costs at most
``D + 3 + T + 80`` cycles, where *D* is the decode cycles of the retried
block per attempt and *T* the decision cycles of the job, both blocks of a
segmented job included.

Retries trade frame errors for false alarms, because every attempt is one
more chance for a wrong path to pass its checks. In the fixed-point model
(``make fer``) RETRIES at 8 moves the FER 1e-2 point by 0.10 dB for the DCI
and by 0.03 dB for the UCI. On noise-only input at the same noise level, the
DCI against eight enabled RNTIs passed 0 of 100,000 frames with RETRIES at 0
and 8 (8e-5) with RETRIES at 8, and the UCI passed its CRC11 at a rate of
3.9e-3 with RETRIES at 0 and 3.4e-2 with RETRIES at 8.

Tail mode
~~~~~~~~~

Tail mode is built when ``TAIL`` is 1 (``CAP.TAIL`` reads 1). A job with
TAIL_EN set takes T, FORKS and the valid S entries (up to eight) of
tail-table entry TAIL_IDX. Tail mode changes which leaves update metrics and
sort, and it leaves the leaf schedule as it is:

* a leaf is in tail mode when its first index is at least ``N - T`` and it
  holds no index of S;
* every other leaf, one that crosses ``N - T`` included, is decoded whole by
  the list rules above.

In tail mode every live path decides the leaf on its own, keeps its slot and
its metric, and no candidates are formed. For a leaf with LLRs ``a[i]`` and
hard decisions ``h[i]``:

============= ==============================================================
Leaf          Decided bits
============= ==============================================================
Rate-0        all 0
information   ``h[0]``
Rate-1        ``h``
repetition    all 1 when the exact sum of ``a[i]`` is negative, all 0 otherwise
SPC           ``h``, with the least reliable bit flipped when the XOR of ``h`` is 1
parity check  bit ``y[0]`` of the path's parity-check register
============= ==============================================================

The least reliable bit is the one of smallest ``|a[i]|``, the lowest index on
a tie. The parity-check register advances over a tail leaf as it does in list
mode, and the decision rules are unchanged.

A list leaf that starts at ``N - T`` or later is one that holds an index of
S. When FORKS is not 0, such a leaf is decoded with at most FORKS fork steps: a
Rate-1 leaf takes ``min(FORKS, f)`` fork steps and an SPC leaf its parity
step and ``min(FORKS, f)`` fork steps, where f is the fork count of the list
rules above. The decode is exactly the first ``min(FORKS, f)`` fork steps of
the uncapped decode followed by the leaf's update. Information, repetition
and Rate-0 leaves take no more than one fork step, so FORKS does not change
them. FORKS of 0, and any value of L - 1 or more, leaves every leaf uncapped,
and a leaf that starts before ``N - T`` is never capped.

The bounds follow from the leaf rule. When T is N or more, ``N - T`` is taken
as 0, so every leaf that holds no index of S is in tail mode. With T = 0 no
leaf is, whatever S holds, and the result equals that of a job without tail
mode. An S index of N or more, or below ``N - T``, has no effect. An S index
on a frozen bit keeps that bit's leaf in list mode, where a frozen leaf still
updates the metrics but forms no candidates.

The entry is read once per descriptor, when its fetch completes and before
CONS moves past it. All six registers of the entry are read in one cycle. A
TAIL_* write is in the copy when the later of its AW and W handshakes is no
later than the R handshake of the descriptor's second 16-byte beat, and not
otherwise. A later rewrite does not affect the
descriptor. The entry of a blind-search descriptor applies to every
candidate, and that of a segmented job to both code blocks. Because the six
registers cannot be written at once, software must not rewrite an entry while
a posted descriptor that names it has not yet been passed by CONS.

The entries of the configured code set below are found for one code each. A
blind-search descriptor with TAIL_EN applies its one entry to candidates of
every A and E, and the frame-error bound of the set holds only for the
candidates of the entry's own code. Software that searches candidates of
several codes in tail mode splits them into one descriptor per code.

Configured code set
^^^^^^^^^^^^^^^^^^^

Tail entries are found for, and the tail-mode targets are judged on, the
DCI and UCI configurations below. The set was fixed from the NR rules before
any saving was measured. The DCI rows are the DCI sizes at aggregation levels
1, 2, 4 and 8 (108 coded bits per CCE), and the UCI rows are PUCCH format 2
and 3 allocations with QPSK. K counts the CRC bits and not the
parity-check bits. T, S and FORKS are the tail entry that software programs
for the code, and P and THETA its early-termination fields (see Early
termination). They were found by the reference model's greedy search
(Algorithm 2 of the tailored CA-SCL paper) and confirmed on frames that the
search did not use. The loss of every entry was then measured as the Es/N0
at FER 1e-2 with tail mode on minus that with tail mode off, and an entry
that lost more than 0.1 dB was stepped back to the next state of its search
that did not. The entry of UL 100/576 leaves tail mode off, because no state
of its search held the loss target on the confirmation frames.

==== ===== ====== ====== ===== ======= ============================== ==== ================================= ===== ===== =====
Link A     E      N      K     PC bits Configuration                  T    S                                 FORKS P     THETA
==== ===== ====== ====== ===== ======= ============================== ==== ================================= ===== ===== =====
DL   40    108    128    64    0       aggregation level 1            60   69, 73, 81                        2     0     0
DL   40    216    256    64    0       aggregation level 2            44   213, 217, 227, 232, 240           1     0     0
DL   40    432    512    64    0       aggregation level 4, target    44   469, 473, 483, 485, 496           1     0     0
DL   60    864    512    84    0       aggregation level 8            52   461, 467, 469, 472, 482, 484, 488 2     0     0
UL   16    216    256    22    3       format 3, 1 PRB, 9 symbols     12   245                               1     0     0
UL   64    256    256    75    0       format 2, 8 PRBs, 2 symbols    30   226, 228, 232                     1     0     0
UL   100   576    512    111   0       format 3, 2 PRBs, 12 symbols   0    none                              0     0     0
UL   200   1,024  1,024  211   0       target                         48   none                              1     0     0
==== ===== ====== ====== ===== ======= ============================== ==== ================================= ===== ===== =====

Tail mode must cut the decode cycles of this set by at least 10% on average,
with a frame-error loss of at most 0.1 dB at FER 1e-2 on every code.

Early termination
~~~~~~~~~~~~~~~~~

A blind-search candidate whose LLRs hold no DCI gathers path metric much
faster than one that does, so it can be stopped before its last leaf. Early
termination is part of every build (``CAP.EARLY_TERM`` reads 1), and it
applies only to the candidates of a blind-search descriptor with ET_EN set. A
decode job is never stopped by it, and bit 11 of word 1 stays reserved in
decode and encode descriptors.

Early termination is specified and modelled, but not yet built in the RTL.
Until it is, ``CAP.EARLY_TERM`` reads 0, TAIL_ET and STAT_EARLY_TERM answer
as unmapped offsets, and ET_EN is a reserved bit of the blind-search
descriptor, so a descriptor that sets it completes with PARAM_ERR.

Every decode of a code block keeps a 16-bit accumulator, which is 0 when the
decode starts. The normalization after each step (see List decoding) adds
the value it subtracts, the smallest metric over the live paths, to the
accumulator, which saturates at 65,535. Below saturation it therefore holds
all that normalization has taken off the path metrics so far.

The candidates of a descriptor take P and THETA from TAIL_ET of tail-table
entry TAIL_IDX. The entry is copied once per descriptor as stated under Tail
mode, whether TAIL_EN is set or not, and in a build without tail mode as well.
THETA at 0, its reset value, turns the check off. For any other THETA the
accumulator is compared with THETA after the normalization of every step of
every leaf whose first index is at least P, and the candidate is stopped when
the accumulator is greater than THETA. A leaf that starts below P is not
checked, even when it holds index P. Leaves decided in tail mode take no
step, so they are not checked either, and a P of N or more turns the check
off.

A stopped candidate ends with the update of the leaf that holds the step,
and the sequencer issues nothing after that leaf. The update comes at most 64
cycles after the check, the bound of a stop under Retries. A check that fires
in the last leaf also stops its candidate. The decode cycles of a stopped
candidate run from its first F or G step to that update. Its decision reads
no rows, and its result entry holds EARLY_TERM with every other field at 0.
The descriptor's status counts that entry like CRC_FAIL, CAND_PASS does not
count it, and STAT_EARLY_TERM counts every stopped candidate once.

The accumulator belongs to one decode of one code block. A candidate that is
stopped for the retry of a decode job decodes again from its first leaf with
the accumulator at 0, and only that last start counts (see Retries), so its
entry and its cycles are those of a candidate that was never stopped. With
ET_EN clear or THETA at 0, a candidate decodes, completes and is counted
exactly as in a build without early termination.

P and THETA are found per code, and a descriptor applies its one entry to
candidates of every A and E, so software that searches candidates of several
codes with early termination splits them into one descriptor per code, as for
tail mode. The P and THETA of a downlink code of the configured set are the
pair that saves the most decode cycles on noise-only candidates while the
real DCIs that it stops cost at most 0.1 dB at FER 1e-2 (``make
etsearch``). The search found such a pair for DL 40/216 only, which saves
0.2 of 356 cycles a candidate, and its loss at the crossing has not been
measured, so every row of the set holds THETA at 0, which leaves early
termination off. The uplink rows keep 0, because blind-search candidates are downlink DCIs.

PBCH soft combining
~~~~~~~~~~~~~~~~~~~

The PBCH (TS 38.212 clause 7.1) carries one MIB for a whole 80 ms TTI, but
the SFN's three LSBs, the half-frame bit and the payload scrambling change
from burst to burst. Every step from the scrambled payload to the
rate-matched bits is linear, so two bursts of one TTI differ by a known
codeword once the position of the first burst in its TTI is known. A PBCH
descriptor therefore combines its bursts under hypotheses t0, the half frame
(0 to 15) of the first burst within its TTI, and decodes each sum as one
PBCH codeword of the first burst. The LLRs arrive with the bit scrambling of
TS 38.211 clause 7.3.3.1 removed, as for every other channel of the block.

PBCH soft combining is specified and modelled, but not yet built in the RTL.
Until it is, ``CAP.PBCH`` reads 0 and the RTL takes KIND as a reserved field
of the blind-search descriptor, so a PBCH descriptor completes with PARAM_ERR
and reads no table.

Code and payload
^^^^^^^^^^^^^^^^

The PBCH code has A = 32, K = 56, E = 864 and N = 512, with input
interleaving and repetition, and its CRC24C is computed from a zero register
with no RNTI. The payload bits ``abar_0`` to ``abar_31`` (the a-bar of clause 7.1.1)
are:

========= =====================================================================
Bits      Content
========= =====================================================================
0 to 23   the BCH transport block (the MIB with its leading choice bit)
24 to 27  the SFN's 4th, 3rd, 2nd and 1st LSB
28        the half-frame bit
29 to 31  SSB index bits 6 to 4 for L_max 64, otherwise the MSB of k_SSB and two
          reserved bits
========= =====================================================================

They are interleaved by the pattern G of clause 7.1.1 into ``a_0`` to
``a_31`` and scrambled by clause 7.1.2 into ``a'``. The scrambling bits are
the Gold sequence of TS 38.211 clause 5.2.1 with ``c_init`` = CELL_ID, taken
from offset ``v M``, where M is 29 for L_max 4 and 8 and 26 for L_max 64 and
``v = 2 a_G(7) + a_G(8)`` (the SFN's 3rd and 2nd LSB). The half-frame bit,
the SFN's 3rd and 2nd LSB and, for L_max 64, the three SSB index bits are
sent unscrambled. Half frame *t* of a TTI has ``SFN mod 8 = floor(t/2)``, so
its four timing bits (3rd, 2nd and 1st LSB, half frame) are bits 3 to 0 of
*t*, and its v is ``floor(t/4)``.

Hypotheses and groups
^^^^^^^^^^^^^^^^^^^^^

Under hypothesis t0, burst *b* with OFFSET ``d_b`` lies at half frame
``t0 + d_b``, and it is included when ``t0 + d_b`` is at most 15. Because the
offsets rise, the included bursts are the first ``n(t0)`` of the table. The
payload difference ``D_b(t0)`` of an included burst is the XOR of ``a'`` at
half frames ``t0 + d_b`` and t0 for one MIB: the XOR of the two halves'
timing bits at ``a_G(7)`` to ``a_G(10)``, and of their scrambling bits. Its
mask is the 512-bit circular buffer of the 56 bits ``D_b(t0)`` followed by
their CRC24C from a zero register, through input interleaving, the polar
transform and sub-block interleaving. ``D_0`` is 0, so the first burst is
never flipped.

Enabled hypotheses with the same ``n(t0)`` and the same ``D_b(t0)`` for every
included burst give the same combined LLRs, so they form one group, which is
decoded once. Groups are decoded in the order of their lowest member. With
every hypothesis enabled:

=================== ===================== =====================================
Bursts              OFFSET                Groups (bursts included)
=================== ===================== =====================================
one                 0                     0 to 15 (1)
every 20 ms         0, 4, 8, 12           0 to 3 (4), 4 to 7 (3), 8 to 11 (2),
                                          12 to 15 (1)
every 10 ms         0, 2, ..., 14         {0, 1} (8), {2, 3} (7), ..., {14, 15}
                                          (1)
every half frame    0 to 7                each hypothesis alone, 0 to 8 with
                                          8 bursts
=================== ===================== =====================================

Combining
^^^^^^^^^

LLR *k* (0 to 863) of an included burst is scaled and saturated to 6 bits as
under LLR scaling, negated where bit ``k mod 512`` of the burst's mask is 1,
and added to codeword position ``J(k mod 512)``, so the two copies of a
repeated position and the included bursts all add into one sum. The sums are
kept at 12 bits. At most 16 terms of magnitude 31 meet at one position, so a
sum never saturates. After the last burst each position becomes the 6-bit
channel LLR::

    y = clamp(floor((S + r) / 2^s), -31, 31),   r = 2^(s-1) if s > 0 else 0

where the combine shift s depends on the number of bursts the group
includes:

=================== =====
Bursts included     s
=================== =====
1                   0
2 to 4              1
5 to 8              2
=================== =====

The shift brings the sum back to the scale of one burst when every burst is
scaled ``2^s`` times finer than a lone burst would be, which lets software
give each weak burst more resolution. With one burst the channel LLRs equal
those of the saturating repetition of Rate recovery.

Decision
^^^^^^^^

A group is decoded by the decoding rules above with the PBCH code, and every
live path is checked. With ``c`` the 56 bits after the input interleaver is
undone, ``a' = c[0..31]``, a path passes when:

* the CRC24C of ``a'`` from a zero register equals ``c[32..55]``;
* the 56 bits of ``c`` are not all 0, because the zero-start CRC passes the
  all-zero word that all-zero LLRs decode to;
* its timing ``t = 8 a_G(7) + 4 a_G(8) + 2 a_G(9) + a_G(10)`` is an enabled
  member of the group, where ``a`` is ``a'`` descrambled with
  ``v = 2 a'_G(7) + a'_G(8)``.

The passing path of smallest metric is selected, ties to the lower slot, and
its t is reported as T0. PAYLOAD holds the payload bits ``abar_i`` of that
path, taken back from ``a`` through the pattern G, so its bits 24 to 28 are
the timing bits of the first burst.

Order of outcomes
^^^^^^^^^^^^^^^^^

The job reports the first group, in group order, that passes or meets an
error. A group that fails its checks hands over to the next one, and the job
completes with CRC_FAIL when every group has failed. Groups behind the
reported one change nothing: a group already dispatched is decoded and
discarded, and no later group is dispatched. The status, the result and
CYCLES therefore never depend on memory latency.

* The burst table is read in full before any group is formed, because every
  group depends on every OFFSET it includes. An error on any entry of the
  read completes the job with TABLE_ERR, and a table that reads cleanly is
  then checked for PARAM_ERR. Neither decodes a group.
* Each group reads the LLRs of its included bursts again. A read error in the
  load of a group makes it an empty group with LLR_READ_ERR. It is reported
  when the groups before it have failed, and it ends the job.
* A result write error completes the job with WRITE_ERR.
* CYCLES is the sum of the decode cycles of the groups decoded up to the
  reported one, and GROUPS counts those groups. A group takes 402 decode
  cycles at L = 8 (``make model``), whatever its bursts.
* A retry of a decode job can stop a group in mid-decode, as it stops a
  blind candidate (see Retries). The group then decodes again from its first
  leaf and only that start counts, so its outcome and cycles are those of a
  group that was never stopped.

The completion record of a PBCH descriptor counts in STAT_JOBS,
STAT_CRC_FAIL and STAT_ERRORS, and raises JOB_ERR, as that of any other job
does.

Latency of a job
^^^^^^^^^^^^^^^^

A PBCH descriptor is one job on the blind ring, and its groups pipeline like
candidates: one loads while the one before it decodes. Its latency runs from
the cycle the decoder takes the descriptor, with the decoder idle, to the last
W beat of its completion record, with the memory model at its fixed nominal
latency. For G groups decoded, where group *i* includes ``b_i`` bursts, it is
at most::

    60 + L_1 + sum over i = 1 to G of max(L_(i+1), 409) + 60 + 60

========================================= ===============================
Step                                      Cycles
========================================= ===============================
table read, checks and grouping           60
load of group *i*                         ``L_i = 54 b_i + 40``, ``L_(G+1) = 0``
decode of a group with its start and end  409 (402 + 7)
decision of the last group                60
write-back (result and completion record) 60
========================================= ===============================

For example, eight bursts with OFFSET 0 to 7 and HYP_MASK ``0x01FF`` form
nine groups of eight bursts, and on noise only the job decodes all nine and
must complete within 4,837 cycles.

Frame-error targets
^^^^^^^^^^^^^^^^^^^

On AWGN with BPSK, with 4 and 8 bursts of equal Es/N0 and with one strong
and three weak bursts, the fixed-point combining and decode must reach FER
1e-2 within 0.25 dB of floating-point combining of the same bursts decoded by
the floating-point CA-SCL at L = 8. The model measures this, and the false
alarms of noise-only bursts with every hypothesis enabled, with ``make
fer-pbch`` (see the model notes).

Measurement
-----------

Latency runs from the handshake of the last LLR beat of a job (on the
stream port, or the R beat that carries the job's last LLR byte for a job
read from memory) to the last W beat of its completion record, for a job that finds the decoder idle when
its last LLR arrives, with the memory model at its fixed nominal latency.
Decode cycles, as reported in CYCLES, run from the first F or G step of a
code block to the update of its last leaf, or of the leaf where early
termination stopped it, summed over the job's code blocks and over every
attempt that ran to its end.
Both blocks of a segmented job are decoded, and counted, even when the first
fails its checks. The decode cycles of one attempt do not depend on the LLRs, because every
leaf takes a fixed number of steps, unless early termination stops it. The tail-mode saving of a code is one minus the ratio of its decode
cycles with and without tail mode, and the saving of the configured code set
is the mean of the per-code savings, with RETRIES at 0. The saving of early
termination on a code is given as the mean cycles per candidate of a blind
search of 44 candidates of that code, of which a stated number carry a DCI and
the rest carry noise only, with the noise variance and LLR scaling of the
real ones, with and without early termination.
