=========================================
Purchase-AVC Interface Specification
=========================================

1. Overview
===========

Purchase-AVC encodes 8-bit 4:2:0 pictures held in memory into an H.264 Main
profile byte stream of I and P slices. Software writes a frame's configuration
and buffer addresses into staging registers and pushes a job. The encoder reads
the source and reference pictures over its AXI4 manager port, writes the
reconstructed picture and appends the coded frame to a bitstream ring in
memory. When the frame's last write has been answered, a status record is
queued and the interrupt can be raised.

Each macroblock is coded as P_Skip, as a P macroblock with one 16x16, two
16x8, two 8x16 or four 8x8 partitions, as intra 16x16, as intra 4x4 (I_NxN)
or as I_PCM. The encoder specification gives the rules that choose between
them, so software sets no option for the macroblock types.

The whole block runs on one clock (``clk``) with one synchronous, active-low
reset (``rst_n``). There is no other clock domain.

The build parameters in the following table size the block. Everything else is
set through registers.

============== ================= ======= ===========================================
Parameter      Range             Default Effect
============== ================= ======= ===========================================
MAX_WIDTH      352 to 2048       1920    largest picture width in luma samples
SEARCH_RANGE_X 32 or 64          64      horizontal search range in luma samples
AXI_DATA_WIDTH 64 or 128         128     AXI data width in bits
============== ================= ======= ===========================================

With AXI_DATA_WIDTH = 64 the picture must not exceed 1280x720 luma samples.
The vertical search range is fixed at ±32.

2. Ports
========

The ports of ``pav_top`` are listed in the following table. AXI signals follow
the AMBA AXI4 protocol, APB signals the AMBA APB4 protocol.

===================== ===== ================== =======================================
Port                  Dir   Width              Description
===================== ===== ================== =======================================
clk                   in    1                  clock, 96 MHz
rst_n                 in    1                  synchronous reset, active low
paddr                 in    12                 APB byte address
psel                  in    1                  APB select
penable               in    1                  APB enable
pwrite                in    1                  APB write
pwdata                in    32                 APB write data
pstrb                 in    4                  APB write strobes
pprot                 in    3                  APB protection, ignored
prdata                out   32                 APB read data
pready                out   1                  APB ready, low during reset
pslverr               out   1                  APB error response
irq                   out   1                  interrupt, level, active high
m_axi_awid            out   4                  write ID
m_axi_awaddr          out   32                 write address
m_axi_awlen           out   8                  write burst length minus one
m_axi_awsize          out   3                  log2 of the bus width in bytes
m_axi_awburst         out   2                  INCR (01)
m_axi_awlock          out   1                  0
m_axi_awcache         out   4                  0011
m_axi_awprot          out   3                  000
m_axi_awvalid         out   1
m_axi_awready         in    1
m_axi_wdata           out   AXI_DATA_WIDTH
m_axi_wstrb           out   AXI_DATA_WIDTH/8
m_axi_wlast           out   1
m_axi_wvalid          out   1
m_axi_wready          in    1
m_axi_bid             in    4
m_axi_bresp           in    2
m_axi_bvalid          in    1
m_axi_bready          out   1
m_axi_arid            out   4                  read ID
m_axi_araddr          out   32
m_axi_arlen           out   8
m_axi_arsize          out   3
m_axi_arburst         out   2                  INCR (01)
m_axi_arlock          out   1                  0
m_axi_arcache         out   4                  0011
m_axi_arprot          out   3                  000
m_axi_arvalid         out   1
m_axi_arready         in    1
m_axi_rid             in    4
m_axi_rdata           in    AXI_DATA_WIDTH
m_axi_rresp           in    2
m_axi_rlast           in    1
m_axi_rvalid          in    1
m_axi_rready          out   1
===================== ===== ================== =======================================

3. AXI4 Manager
===============

3.1 Transactions
----------------

Every burst is of type INCR with the full bus width per beat, and no burst
crosses a 64-byte address boundary, so none crosses a 4 KB boundary. The IDs in
the following table identify the traffic. Responses of one ID must return in
request order. Responses of different IDs may return in any order.

===== ========= ===========================================
ID    Direction Traffic
===== ========= ===========================================
0     read      reference window, luma
1     read      reference window, interleaved chroma
2     read      source picture, luma
3     read      source picture, interleaved chroma
0     write     reconstructed picture, luma and chroma
1     write     bitstream ring
===== ========= ===========================================

Up to 16 read bursts are outstanding at a time. The encoder keeps ``m_axi_rready``
and ``m_axi_bready`` high outside reset, from the first cycle after reset ends, because space for every requested beat
is reserved before the request is made. A write burst is issued only when all
its data is held, so ``m_axi_wvalid`` is not withdrawn once raised. The write data
of the bursts follow the order of their addresses. Bitstream bursts at the start
and end of a frame can carry partial beats with byte strobes. All other writes
write whole beats.

Reads stay inside the pictures described in section 7. A source read never
reaches past the last line of the source picture. Each row read of the source
ends with the bus beat that holds the last column, and the rest of that beat
lies inside SRC_STRIDE and is never used as a sample. A reference read never
reaches past the coded size of the reference picture.

3.2 Error responses
-------------------

An SLVERR or DECERR response on any read beat or write response while a frame
is active aborts that frame. Only the first error of a frame is captured, in
ERR_ADDR and ERR_INFO. Its address is the start address of the failing burst.
After the abort, no new macroblock enters the pipeline and the stages drop their
work. Bursts already issued are completed: read data is accepted and discarded,
and write bursts already issued are completed with their data. Write bursts not
yet issued are dropped, except one whose address the manager had already
queued, which is still issued and completed. When the AXI manager and every
unit of the pipeline are idle, the frame ends with a status record that has
AXI_ERROR and ABORTED set (section 6.3). The next frame is coded as an IDR
picture.

An error response that arrives while no frame is active cannot occur, because a
frame ends only after its last response.

4. Reset
========

Reset is synchronous. ``rst_n`` must be held low for at least 16 clock cycles
(RESET_MIN_CYCLES). During this time every unit's clock gate is held open so
that all state sees the reset.

While ``rst_n`` is low, ``pready`` is low, no VALID output is asserted, and
``m_axi_rready`` and ``m_axi_bready`` are low, so no port accepts a transfer.
Because AXI requires both sides of an interface to be reset together, the
subordinate must drop all transactions in flight when it sees the reset. On the
first rising edge of ``clk`` with ``rst_n`` high, every register holds its reset
value, the job and status queues are empty, no frame is active and ``irq`` is
low. An APB access may start in the first cycle after reset ends and completes
normally.

A reset during a frame drops the frame. No status record is queued for it, and
the bitstream and reconstruction it left in memory are incomplete. The ring
pointers return to zero, and the next frame is an IDR picture.

5. Registers
============

5.1 Access rules
----------------

Registers are 32 bits wide at word-aligned byte addresses in a 4 KB space.
Every access completes with one wait state or none (``pready`` is high in the
access phase outside reset). An access ends with ``pslverr`` high, and has no
effect, in each of the following cases:

* the address is not word aligned or is not in the register table;
* a write to a read-only register;
* a write with ``pstrb`` other than 1111;
* a read of STAT_INFO, STAT_OFFSET or STAT_BYTES while the status queue is
  empty, or a write to STAT_POP while it is empty (such a read returns 0);
* a write to JOB_PUSH while the job queue is full, or while the staged
  configuration breaks a rule of section 5.4;
* a write to RING_BASE or RING_SIZE while the encoder is not idle, or with a
  value that breaks a rule of section 8;
* a write to RING_RDPTR with a value not below RING_SIZE.

A read of a write-only register returns 0 with ``pslverr`` low. Reserved bits
read as 0 and are ignored on write.

5.2 Register map
----------------

The registers are listed in the following table. Access types are RW (read and
write), RO (read only), WO (write only) and W1C (write 1 to clear). Staged
registers are copied into the job at JOB_PUSH and have no other effect.

====== ================== ====== ============ ==================================================
Offset Name               Access Reset        Fields
====== ================== ====== ============ ==================================================
0x000  ID                 RO     0x50415643   identification, ASCII "PAVC"
0x004  VERSION            RO     0x00010000   [31:16] major, [15:0] minor
0x008  PARAMS             RO     build        [11:0] MAX_WIDTH, [22:16] SEARCH_RANGE_X,
                                              [31:24] AXI_DATA_WIDTH
0x00C  CTRL               RW     0x00000000   [0] ENABLE, jobs start only while set
0x010  STATUS             RO     0x00001000   [0] FRAME_ACTIVE, [1] RING_STALLED,
                                              [6:4] JOB_LEVEL, [10:8] STATUS_LEVEL,
                                              [12] IDLE (no frame active, job queue empty)
0x014  IRQ_STATUS         W1C    0x00000000   [0] FRAME_DONE, [1] FRAME_ERROR, [2] RING_STALL
0x018  IRQ_ENABLE         RW     0x00000000   same bits as IRQ_STATUS
0x040  PIC_SIZE           RW     0x04380780   staged. [11:0] WIDTH, [27:16] HEIGHT (1920x1080)
0x044  CODING             RW     0x00000000   staged. [0] ENTROPY_MODE (0 CAVLC, 1 CABAC),
                                              [2:1] DEBLOCK_IDC, [7:4] ALPHA_OFFSET_DIV2,
                                              [11:8] BETA_OFFSET_DIV2, [20:16] CHROMA_QP_OFFSET
                                              (offsets in two's complement)
0x048  QP                 RW     0x33001C1A   staged. [5:0] QP_I, [13:8] QP_P,
                                              [21:16] QP_MIN, [29:24] QP_MAX
                                              (reset 26, 28, 0, 51)
0x04C  GOP                RW     0x00000000   staged. [15:0] IDR_PERIOD, [16] REFRESH_ENABLE
0x050  RC_MODE            RW     0x00021E00   staged. [1:0] MODE (0 fixed QP, 1 CBR, 2 VBR),
                                              [15:8] FRAME_RATE in frames per second,
                                              [19:16] MB_QP_BOUND (0 to 6)
0x054  RC_BITRATE         RW     0x00000000   staged. target bit rate in bits per second
0x058  RC_CPB_SIZE        RW     0x00000000   staged. CPB size in bits
0x05C  SKIP_THRESHOLD     RW     0x00800200   staged. [15:0] LUMA, [31:16] CHROMA (SAD)
0x060  EXIT_THRESHOLD     RW     0x00000000   staged. [15:0] integer search early exit
0x064  IPCM_LIMIT         RW     0x00000C80   staged. [15:0] macroblock bit limit (3200).
                                              Under CABAC the limit that applies is
                                              min(IPCM_LIMIT, 3200)
0x080  SRC_LUMA           RW     0x00000000   staged. source luma plane address
0x084  SRC_CHROMA         RW     0x00000000   staged. source chroma plane address
0x088  SRC_STRIDE         RW     0x00000000   staged. [15:0] source stride in bytes
0x08C  REF_LUMA           RW     0x00000000   staged. reference luma plane address
0x090  REF_CHROMA         RW     0x00000000   staged. reference chroma plane address
0x094  REC_LUMA           RW     0x00000000   staged. reconstruction luma plane address
0x098  REC_CHROMA         RW     0x00000000   staged. reconstruction chroma plane address
0x09C  PIC_STRIDE         RW     0x00000000   staged. [15:0] reference and reconstruction stride
0x0A0  JOB_FLAGS          RW     0x00000000   staged. [0] FORCE_IDR, cleared by JOB_PUSH
0x0A4  JOB_PUSH           WO     -            any value pushes the staged job
0x0C0  RING_BASE          RW     0x00000000   bitstream ring base address
0x0C4  RING_SIZE          RW     0x00000000   bitstream ring size in bytes
0x0C8  RING_RDPTR         RW     0x00000000   software read offset into the ring
0x0CC  RING_WRPTR         RO     0x00000000   hardware write offset into the ring
0x100  STAT_INFO          RO     -            head status record. [0] VALID, [2:1] FRAME_TYPE
                                              (0 IDR, 1 I, 2 P), [7:4] FRAME_NUM, [13:8] QP,
                                              [16] AXI_ERROR, [17] RING_STALLED, [18] ABORTED
0x104  STAT_OFFSET        RO     -            head record, bitstream start offset in the ring
0x108  STAT_BYTES         RO     -            head record, bitstream byte count
0x10C  STAT_POP           WO     -            any value removes the head record
0x110  ERR_ADDR           RO     0x00000000   first failing burst address of the last error
0x114  ERR_INFO           RO     0x00000000   [1:0] CHANNEL (1 read, 2 write), [5:4] RESP,
                                              [11:8] ID
0x118  FRAME_COUNT        RO     0x00000000   frames ended since reset, aborted ones included
====== ================== ====== ============ ==================================================

5.3 Interrupt
-------------

``irq`` is high while any bit of IRQ_STATUS is set together with the same bit of
IRQ_ENABLE. FRAME_DONE is set when a status record is queued, FRAME_ERROR when
that record has AXI_ERROR set, and RING_STALL when the bitstream writer enters
the ring-full stall. Writing 1 to a bit clears it. When an event sets a bit in
the same cycle as a write clears it, the bit stays set.

5.4 Job rules checked at push
-----------------------------

A write to JOB_PUSH queues a copy of all staged registers as one job. The job is
refused with ``pslverr`` when the job queue holds four jobs or when the staged
values break any of the following rules:

* WIDTH and HEIGHT are even, WIDTH is 16 to MAX_WIDTH and HEIGHT is 16 to 2048;
* with AXI_DATA_WIDTH = 64, WIDTH is at most 1280 and HEIGHT at most 720;
* every address register is a multiple of 64;
* SRC_STRIDE and PIC_STRIDE are multiples of 64, SRC_STRIDE is at least WIDTH,
  and PIC_STRIDE is at least WIDTH rounded up to 16;
* QP_I, QP_P, QP_MIN and QP_MAX are at most 51 and QP_MIN is at most QP_MAX;
* DEBLOCK_IDC is at most 2, ALPHA_OFFSET_DIV2 and BETA_OFFSET_DIV2 are -6 to 6,
  and CHROMA_QP_OFFSET is -12 to 12;
* MODE is at most 2, MB_QP_BOUND is at most 6, and for CBR or VBR the
  FRAME_RATE, RC_BITRATE and RC_CPB_SIZE are not zero;
* RING_SIZE is not zero.

A refused push leaves the queue and the staged registers unchanged.

6. Jobs and Frames
==================

6.1 Job queue
-------------

The job queue holds up to four jobs. A job leaves the queue when its frame
starts. A frame starts when CTRL.ENABLE is set, no frame is active, and the
status queue has room for the frame's record, counting the records already
queued. Jobs therefore wait in the job queue while the status queue is full, and
no record is ever lost. The configuration of a job takes effect at its frame
start, so a register write never changes a frame in progress. Clearing ENABLE
during a frame lets that frame finish and holds the next job.

6.2 Frame type and numbering
----------------------------

A frame is coded as an IDR picture when any of the following holds, and as a P
picture otherwise:

* it is the first frame after reset;
* its job has FORCE_IDR set;
* the previous frame was aborted;
* its WIDTH or HEIGHT differs from the previous frame's;
* IDR_PERIOD is not zero and IDR_PERIOD frames have been started since the last
  IDR picture, that IDR picture included, so with IDR_PERIOD = N and no other
  cause the frames 0, N, 2N and so on are IDR pictures.

frame_num is 0 for an IDR picture and increases by one, modulo 16, with every
later frame. idr_pic_id is 0 for the first IDR picture after reset and
increases by one, modulo 65536, with every later IDR picture. SPS and PPS are
written before every IDR picture and before any picture whose ENTROPY_MODE or
CHROMA_QP_OFFSET differs from the previous frame's. The frame QP follows
section 6.4.

6.4 Rate control
----------------

RC_MODE.MODE selects the rate control of a job. Like every staged register,
RC_MODE, RC_BITRATE, RC_CPB_SIZE, QP and GOP are copied at JOB_PUSH, and the
copy takes effect when the job's frame starts, so a write never changes a frame
in progress. The modes are listed in the following table.

====== ======== ===============================================================
MODE   Name     Behaviour
====== ======== ===============================================================
0      fixed QP frame QP is QP_I for an IDR picture and QP_P for a P picture,
                and every macroblock is coded at the frame QP
1      CBR      frame QP from the CPB model of the encoder specification
                (section 9.4), macroblock QP within MB_QP_BOUND of it, and a
                filler data NAL unit after the slice when the picture falls
                short of the rate
2      VBR      as CBR, but without filler and without the one-second
                history
====== ======== ===============================================================

In CBR and VBR the QP of each macroblock stays within QP_MIN to QP_MAX, except
where the frame bit limit lifts it to 51. The
CPB model starts empty, with QP_P as the P frame QP, after reset and at the
first frame whose RC_MODE, RC_BITRATE or RC_CPB_SIZE differs from the previous
frame's. An aborted frame leaves the model as the frame before it left it,
wherever the abort falls, because software drops the frame's bytes and no
decoder sees them (encoder specification, section 9.4).

The filler data NAL unit is written into the ring after the slice and counts
in STAT_BYTES. STAT_INFO.QP holds the frame QP, which is the slice QP.

With GOP.REFRESH_ENABLE set, one macroblock column of every P picture is coded
intra. The column advances by one with every P picture and starts at column 0
after each IDR picture (encoder specification, section 9.6).

Near the frame bit limit of the encoder specification (section 9.5) rate
control lifts the macroblock QP to 51 and then forces macroblocks. A forced
macroblock of a P picture outside the refresh column is coded P_Skip. A forced
macroblock of an IDR picture or of the refresh column is coded intra 16x16.
The transform does not code it with zero levels and mb_qp_delta 0 yet, so a
picture with such a macroblock can exceed the limit.

6.3 Frame end and status queue
------------------------------

A frame ends when all its macroblocks have been coded and the responses of its
last reconstruction and bitstream bursts have returned, or, after an abort, when
the AXI manager and every unit of the pipeline are idle. Its status record is
then queued, FRAME_COUNT increases, and the next frame may start. The next
frame's reference reads therefore see every reconstruction write of the frame
before.

The status queue holds up to four records in frame order. STAT_INFO,
STAT_OFFSET and STAT_BYTES show the oldest record, and STAT_POP removes it. The
record fields are given in the following table.

============= ================================================================
Field         Meaning
============= ================================================================
FRAME_TYPE    0 IDR, 1 I (non-IDR), 2 P
FRAME_NUM     frame_num of the slice header
QP            frame QP (slice QP)
AXI_ERROR     an AXI error response aborted the frame
RING_STALLED  the bitstream writer stalled on a full ring during the frame
ABORTED       the frame was aborted and its bitstream is incomplete
STAT_OFFSET   ring offset of the frame's first bitstream byte
STAT_BYTES    bitstream bytes of the frame written into the ring
============= ================================================================

7. Memory Formats
=================

Pictures are 8-bit NV12. A picture has a luma plane of one byte per sample and
a chroma plane of interleaved Cb and Cr bytes at half the vertical and
horizontal resolution, so a chroma row holds as many bytes as a luma row. Both
planes of a picture share one stride.

The source picture is WIDTH by HEIGHT samples at SRC_LUMA and SRC_CHROMA with
stride SRC_STRIDE. Its chroma plane holds HEIGHT/2 rows. The encoder reads only
these samples. Where a macroblock reaches past the right or bottom picture
edge, the last column or line is repeated.

The reference and reconstructed pictures use the coded size, which is WIDTH and
HEIGHT rounded up to a multiple of 16, with stride PIC_STRIDE. The
reconstruction of every frame is written at REC_LUMA and REC_CHROMA in full
coded size, after deblocking. A P picture reads its reference at REF_LUMA and
REF_CHROMA, normally the reconstruction of the frame before. Software swaps
the two buffers between jobs. Reference reads stay inside the coded size. Edge
samples for vectors that point outside the picture are formed inside the
encoder.

The bitstream is an Annex B byte stream. Every NAL unit starts with the
four-byte start code 00 00 00 01.

Buffers must not overlap each other or the ring.

8. Bitstream Ring
=================

The ring is RING_SIZE bytes at RING_BASE. RING_BASE and RING_SIZE must be
multiples of 64, and RING_SIZE must be at least 256. They can be written only
while the encoder is idle (STATUS.IDLE set), and a write to either resets
RING_RDPTR and RING_WRPTR to 0.

RING_WRPTR is the offset of the next byte the encoder will write. It advances
when the response of a bitstream burst returns, by the bytes of that burst, and
wraps from RING_SIZE to 0. RING_RDPTR is written by software with the offset of
the next byte it will read. The ring is empty when the two are equal. The
encoder never writes a byte whose offset is RING_RDPTR or lies between
RING_RDPTR and the end of the unread data, so it keeps at most RING_SIZE - 1
unread bytes. Before a burst is issued, the free space is computed as
(RING_RDPTR - offset - 1) modulo RING_SIZE, where offset is the burst's first
byte. A burst that would not fit waits, and the bitstream writer stalls without
losing bytes. The stall sets STATUS.RING_STALLED while it lasts, IRQ_STATUS.RING_STALL
when it begins, and RING_STALLED in the frame's status record. Back-pressure
stops the pipeline until software moves RING_RDPTR.

Each frame's bitstream starts at the byte after the previous frame's last byte.
Bursts never cross a 64-byte boundary, so a burst at a frame boundary carries a
partial beat. A burst never runs past the end of the ring.

9. Concurrent Requests
======================

Where two requests meet on one register or resource in the same cycle, the
outcomes are as follows.

* A write to a staged register in the cycle a job starts has no effect on that
  job, because jobs carry their own copy.
* A write to JOB_PUSH in the cycle a job leaves a full queue is refused, because
  the push sees the queue level at the start of the cycle.
* A write to STAT_POP in the cycle a record is queued removes the head record and
  keeps the new one.
* A write of 1 to an IRQ_STATUS bit in the cycle its event occurs leaves the bit
  set.
* A write to RING_RDPTR while the writer is stalled takes effect on the next
  cycle, and the writer resumes as soon as a burst fits.
* A write to RING_RDPTR in the cycle RING_WRPTR advances is applied, and the
  free space is computed from both new values in the next cycle.
* A write to CTRL in the cycle a job would start decides the start by the value
  before the write.
* An error response in the same cycle as the last response of a frame aborts
  the frame.
