==============================
Purchase-AVC Test Plan
==============================

1. Approach
===========

Every check is self-checking and runs on fixed seeds with random initial state
and assertions on. Expected values come from the reference model in
``dv/model``, written from the interface and encoder specifications, or from an
independent implementation written from the same documents. The hardest units
have testbenches of their own. The top-level harness in ``dv/top`` drives the
APB port, runs the AXI memory model of ``dv/common`` and reads the bitstream
out of the ring as software would.

2. Unit tests
=============

The unit tests in the following table run in ``make test``.

============== =================================================================
Target         Main cases
============== =================================================================
test-lib       clock gate held open in reset, FIFO against a reference queue,
               RAM wrappers against an array (same-cycle reads of the written
               address checked for old data in flip-flops, unchecked in
               macros, whose models return X in the written bits)
test-model     model kernels against worked cases, unit DC gain of the 4x4,
               chroma DC and intra 16x16 luma DC paths, CAVLC parse-back,
               second implementation of the search and decision rules, CABAC
               coder and bins against worked cases, CABAC slice parse-back
test-model-    model streams decoded by ffmpeg equal the model reconstruction,
ffmpeg         reconstructions within the source bounds at QP 0 and 26
test-axi-mem   memory model protocol checks, latency, errors, reset
test-apb-      APB driver against a small register responder
driver
test-ctrl      registers, push rules, queues, status reservation, interlocks,
               abort, reset in mid-traffic, first-cycle access, the entropy
               coder started on the transform's commit while mode decision
               still holds S3 done
test-axi       16 outstanding reads out of order, back-pressure, merge
               boundaries, error capture, abort, reset, both widths
test-wcache    fill across row ends, clamping at all picture edges, stalls on
               unfilled slots, source fetch of odd sizes, both ranges
test-ime       partition SADs, early skip, early exit, ties, range limits,
               stalled ports; macroblocks left of a refresh column at 1, 3
               and 7 (no early skip, candidates past the limit left out of
               the coarse search and the refinement) against the model's
               search
test-fme       every candidate cost of every partition against the testbench's
               own bilinear SATD, final vectors and costs against the model,
               S2 predictor from the top neighbours, candidates out of range,
               windows far off the picture, early-skip and refresh-column
               entries, stalled ports, both ranges
test-intra     16x16, chroma and 4x4 modes at every picture edge, all nine 4x4
               modes, the three predicted-mode cases, missing top-right
               blocks inside the macroblock and at the right picture edge,
               QP 0 to 51 under CAVLC and CABAC, top-row modes of I_NxN and
               other macroblocks, chroma rows after the last 4x4 block, reset
               between pictures, the stage budget at 1 to 2 cycles of port
               latency, block 5 of refresh-column macroblocks without modes 3
               and 7 on diagonal stripes
test-md        decisions with I_NxN against I_16x16 and the inter types in I and
               P pictures, ties, intra 4x4 modes in the decision, skip service,
               skip and I_PCM re-decision, both ranges, CABAC flags against
               the capped limit with normal and I_PCM verdicts, some before
               mode decision waits, an I_PCM verdict at a row end read by the
               skip service of the row below, forced P_Skip and
               forced intra 16x16 (also over the I_PCM limit) and the refresh
               column, pictures coded by the model under CBR with a tight CPB,
               where rate control forces macroblocks, and macroblocks forced
               left of a refresh column, coded as P_Skip or, with the skip
               vector past the limit, as forced intra 16x16
test-mc        every quarter and eighth position, far-off vectors, both ranges
test-tq        every QP, intra 16x16, intra 4x4 and inter, chroma offsets,
               level clip, CAVLC length against the model kernels with
               neighbour counts, skip runs and prediction modes, CABAC length
               bound against the model's bound (also for intra 4x4 and the
               last macroblock of a picture), length 0 at the skip vector,
               I_PCM re-coding under CAVLC and at QP 0, CABAC flags with the
               reconstruction as PCM words and both verdicts (QP_Y,PRED and
               the top-row modes after an I_PCM verdict, also at a row end), the
               intra 4x4 closed loop in all nine modes at every picture edge
               with and without top-right samples, prediction-mode syntax
               with final neighbours, top-row modes port, forced intra 16x16
               (every level 0, mb_qp_delta 0, QP_Y,PRED) under both entropy
               modes, P_Skip SADs with prediction rows in random order
test-dbk       every bS value and filter path, disable modes, offsets,
               flagged CABAC entries with a normal and an I_PCM verdict
test-ec        every CAVLC table and escape, headers, ring wrap and stall,
               emulation prevention, ``Hd`` of every frame against the
               testbench's own count, once per frame; CABAC frames through the binarizer and
               coder against the model's coder (I and P, QP 0 to 51, I_PCM,
               levels past the CAVLC clip, cabac_zero_words, filler, an
               abort, a return to CAVLC), every macroblock bit count of rate
               control equal to the model's bits(k) under both entropy modes,
               the clock gate of the unused path closed in every frame
test-ec-cabac  CABAC coder bit for bit against the model's coder: decisions on
               random and repeated contexts, bypass runs steered into
               outstanding runs of several hundred bits, terminate bins, I_PCM
               flushes and engine starts, forwarded elements at the model's
               bit position, the bit count offset of every macroblock end
               (the model's shifts, with three bits for each I_PCM flush,
               less the bits written) also after the last flush of a slice,
               abort, every initialization type at random QP,
               random output stalls, every table entry against the model's,
               and 20,000 bins without stalls in 20,000 cycles
test-ec-       CABAC binarizer through the syntax buffer against the model's
cabac-bin      bins: I and P frames of every macroblock type, P_Skip runs,
               I_PCM inside the slice and above later rows, neighbour
               contexts at every picture edge at widths of 1 to 120
               macroblocks, levels to the 16-bit limit, vector differences
               of any size, stray fields in records, aborts, stalls on both
               sides
test-rc        rate control through its interfaces against the arithmetic of
               the model's rate control, reproduced in a DPI-C file: about
               750 pictures in fixed QP, CBR and VBR at random rates, CPB
               sizes, frame rates of 1 to 255, QP ranges, bounds, IPCM_LIMIT,
               sizes, skip counts, macroblock bit counts and ``Hd``; frame QP,
               filler, macroblock QP (lifted to 51 or not), refresh flag and
               forced flag compared at every step; ``Hd`` up to 120 cycles
               after frame start, macroblock 0 answered only after it; a CPB
               driven past its size followed by a quiet scene; small CPBs in
               CBR and VBR, with and without column refresh, with large
               macroblocks and with small ones from a budget near the limit
               at macroblock 0; CBR pictures of one macroblock whose access
               unit size arrives during the frame start multiplications; IDR
               raise, filler cap, window cap, skip rule, the lift and forced
               macroblocks in IDR pictures, in P pictures and in the refresh
               column each reached; the unit clock stopped while idle
test-top       register map, push rules, queues, interrupt, resets, races
============== =================================================================

The intra search testbench fails when one of the nine 4x4 modes, one of the
predicted-mode cases (mode equal to, below or above predIntra4x4PredMode) or
one of the seven availability cases of the 4x4 blocks does not occur in the
expected results. The same cases are cover points of the bound checker.
The transform testbench fails when an intra 4x4 mode never occurs, when modes
3 and 7 do not occur both with and without top-right samples, or when a coded
mode never equals or never differs from its predicted mode. The modes and the
top-right cases are also cover points of the transform's bound checker.

``make test-model-ffmpeg-cabac`` decodes the model's CABAC streams (I and P
at QP 0, 26 and 51, I_PCM inside a slice, P_Skip runs, escape codes,
cabac_zero_words, CBR with forced macroblocks and filler) with ffmpeg against
the reconstruction. It is part of ``make test``.

``make test-model-rate`` runs CBR on the model over sequences of
``dv/tests/cases`` at 320x240: a pan at 500 kbit/s (every one-second window
from picture 10 on within ±5%), the static test card after a pan and the
detailed scene after a static one of section 3.7 at 300 kbit/s. It checks the
CPB of every case from the access unit sizes. From the model's record of each
macroblock it counts the pictures with a forced macroblock, the forced P_Skip
and forced intra 16x16 macroblocks and the macroblocks lifted to QP 51, and
prints them as a table at the end of the run. A case that stops before its
last picture is shown as missing in the table and fails. It is part of
``make test``.

The kernel test of ``make test-model`` runs constant residual blocks through
forward transform, quantization, scaling and inverse transform at QP 0 to 12:
sixteen blocks through the intra 16x16 luma DC path, four through the chroma
DC path and single 4x4 blocks. The sample error must stay within
``floor(n (1 - f) Qstep / d + 0.55)``, where n levels of a step of
``Qstep / d`` reach a block (n = 16 and d = 16 for the luma DC, 4 and 8 for
the chroma DC, 1 and 4 for a 4x4 block), and ``1 - f`` is 2/3 for the luma
DC and 5/6 for the other paths, which are run both intra and inter. The
terms are those of the source bounds below. For the luma DC the limit is 0
at QP 0, 1 at QP 1 to 10 and 2 at QP 11 and 12. The gain over a ramp of -255
to 255 must be within 1%.

Reconstructions are held to the source by bounds that follow from the
quantization and scaling arithmetic of clause 8.5 alone. They hold where no
edge is filtered: in the model's picture before deblocking, with DEBLOCK_IDC
1, and in a picture where every macroblock's QP_Y and QPc plus FilterOffsetA
stay below 16, because alpha' is 0 there (table 8-16). Each macroblock is
checked per component, as given in the following table.

================================ ==============================================
Macroblock                       Bound
================================ ==============================================
I_PCM                            equal to the source, edges repeated
P_Skip                           SAD_Y under SKIP_THRESHOLD.LUMA and SAD_Cb and
                                 SAD_Cr under SKIP_THRESHOLD.CHROMA (early
                                 skip), or the bounds of an inter macroblock
intra and inter, with residual   RMS error at most ``1.03 (1 - f) Qstep + 0.75``
                                 and mean error at most
                                 ``(1 - f) Qstep / d + 0.75``
forced by rate control, or a     none, counted as exempt
level at the CAVLC clip of 2063
================================ ==============================================

``Qstep`` is normAdjust4x4 of class a over 16, times ``2^(QP/6)`` (0.625 at QP
0, 13 at QP 26), taken from QPc for chroma. A level is
``floor(x + f)`` of its exact quotient ``x``, with ``f = 1/3`` for intra and
``1/6`` for inter macroblocks, so it lies less than ``1 - f`` steps below
``x``. The basis functions of the inverse transform are orthogonal and one
level step carries the energy of ``Qstep`` per sample, up to 2.8% more for
position classes b and c, which gives the RMS term. The final
``(x + 32) >> 6`` adds up to 0.5 per sample. The truncations of the inverse
transform, the roundings of the DC scaling and the mismatch of ``MF`` and
LevelScale (their product is within 5e-5 of ``2^(qbits + 6)``) add up to
0.21, and 0.25 is allowed. The mean of a component moves only with its DC
levels, by ``Qstep / d`` per step of the one level that reaches every block,
with d = 16 for the intra 16x16 luma DC, 8 for the chroma DC and 4 for a 4x4
block. A component with a reconstructed sample at 0 or 255 is not held to the
mean bound, because the clip to 0..255 can move its mean. The PSNR floor of a
picture is the PSNR that the RMS bounds of its checked macroblocks allow
together. The resulting limits are given in the following table.

====== ============= ============= =================== ======================
QP     RMS, intra    RMS, inter    mean, I_16x16 luma  PSNR floor
====== ============= ============= =================== ======================
0      1.18          1.29          0.78                46.7 dB (intra),
                                                       45.9 dB (inter)
26     9.68          11.91         1.29                28.4 dB (intra),
                                                       26.6 dB (inter)
====== ============= ============= =================== ======================

``make test-model-ffmpeg`` applies the bounds to the picture before
deblocking in every frame of its cases. It then codes testsrc_352x288,
mandelbrot_352x288, smptebars_250x134, pan_302x170, skipintra_320x192 and
directions_208x96 of section 3.2 with the intra 4x4 search, at QP 0 under
CAVLC and under CABAC and at QP 26 with DEBLOCK_IDC 1, and holds the
reconstruction of every frame to them. Under CABAC no level is clipped, so no
macroblock may be exempt. The lowest luma PSNR of these runs is 36.6 dB at QP
26, against floors of 26.6 to 28.4 dB, and 59.2 dB at QP 0 against 45.9 dB.

3. Top-level cases
==================

3.1 Harness
-----------

The top-level harness drives the APB port as software would, runs the AXI
memory model with the latency and back-pressure of each case, drains the
bitstream ring and pops the status queue. Every sequence case is checked as
follows:

* the bytes of every frame that is not aborted equal the model's bit for bit,
  and the reconstruction in memory equals the model's over the coded size;
* the status record's FRAME_TYPE, FRAME_NUM and QP equal the model's, and
  STAT_OFFSET follows the previous frame;
* ffmpeg decodes each run of frames from an IDR picture to the next abort,
  reset or size change with no message, and every decoded picture equals the
  model's and the design's reconstruction, cropped, byte for byte;
* the harness parses every run down to its coded vectors and intra 4x4 modes
  with a parser of its own (CAVLC and CABAC), and no vector leaves the range
  of the build (±SEARCH_RANGE_X by ±32 samples). Where the bytes equal the
  model's, the parsed types, vectors and intra 4x4 modes must equal the
  model's records, which checks the parser;
* no AXI burst leaves the buffers the case allocated;
* the stimulus reaches the corner the case is named for, measured on the
  model's records (an I_PCM macroblock, blocks predicted from wholly outside
  each picture edge, an early-skip macroblock followed by an intra one, the
  skip rejections below);
* the parse of the design's own stream hits every intra 4x4 cover point that
  the case needs (section 3.4);
* in every picture where no edge is filtered, the reconstruction (the
  design's, or the model's in ``make test-top-cases-model``) is within the
  source bounds of section 2, with the macroblock types, QP_Y and levels of
  the harness's parse. Under CBR and VBR a macroblock without mb_qp_delta
  (P_Skip, or coded_block_pattern 0 and not intra 16x16) is held to the
  bounds of QP 51,
  because it was decided at its rate control QP, which the stream does not
  carry, and a macroblock lifted to 51 takes the lower QP_Y of its
  predecessor. The cases qp0_mandelbrot, qp0_testsrc,
  unfiltered_testsrc, unfiltered_pan_crop, skip_half_sample_stripes and
  intra4_directions_qp6 fail when no picture was checked.

Pictures whose edges can be filtered are not held to the source in the design
run, because the strong filter of bS 4 moves p2 by up to a quarter of
``|p3 - p2|``, which the quantization does not bound. ``make
test-top-cases-model`` holds the model's picture before deblocking to the
bounds in every frame of every case.

For the two skip cases the harness forms the prediction of every early-skip
macroblock at its final vector from the model's reference picture and
measures SAD_Y, SAD_Cb and SAD_Cr against the source, as the encoder
specification defines them in section 7.3. A macroblock whose three SADs are
under their thresholds must be P_Skip. skip_colour_change needs early-skip
macroblocks with SAD_Y under its threshold that are coded as P_L0_16x16
because of SAD_Cb alone, of SAD_Cr alone and of both.
skip_half_sample_stripes needs an early-skip macroblock whose vector is at a
half-sample position in both components, whose integer skip SAD passed and
whose SAD_Y at the real prediction did not, coded as P_L0_16x16. Both cases
print these counts.

Each run of the harness takes a seed (``--seed``). The seed draws the memory
model's latencies, back-pressure and response gaps and the simulator's
random initial state (``+verilator+seed``). At seeds other than 1 it also
places 0 to 3 idle cycles before every register access of the sequence cases
and polls the status queue every 64 to 575 cycles instead of every 256, so
that jobs are pushed and records are read at other times. Seed 1 keeps the
fixed software timing of the measurements. ``make test-top-seeds`` runs any
selection at a list of seeds, for example ``make test-top-seeds SEEDS="2 3"
SELECT="--test far_off_edges"``.

The model runs with the full form of the fractional search and with the intra
4x4 search, which is what the design builds. Both options are set in
``dv/top/pav_top_build.h`` only. ``model_match`` of ``make test-top-encode``
fails when no macroblock of the model's frames is I_NxN. ``make
test-top-cases-model`` runs every case on the model alone, with the model's
bytes in place of the design's.

3.2 Sequences
-------------

The sequences are generated into ``build/cases`` at test time by
``dv/tests/cases/pav_cases.sh``. No video is committed. The ffmpeg sources
are written by the following command, with SOURCE and N from the table.

::

   ffmpeg -nostdin -v error -y -f lavfi -i SOURCE -frames:v N -pix_fmt nv12 -f rawvideo OUTPUT

The NumPy sequences come from ``dv/tests/cases/pav_synth.py``. Their texture
is a sum of 48 sinusoids of random direction with periods of 3 to 120 samples
and 24 soft discs, sampled at exact real coordinates, so a pan or rotation
moves it by any fraction of a sample. The sequences are listed in the
following table.

==================== ========================================== ====== ==========================
Sequence             Source                                     Frames Motion
==================== ========================================== ====== ==========================
testsrc_352x288      ``testsrc=size=352x288:rate=30``           3      test card
testsrc2_640x360     ``testsrc2=size=640x360:rate=30``          3      test card
testsrc2_1920x1080   ``testsrc2=size=1920x1080:rate=30``        2      test card
smptebars_250x134    ``smptebars=size=250x134:rate=30``         3      static, cropped
smptebars_640x360    ``smptebars=size=640x360:rate=30``         6      static
mandelbrot_352x288   ``mandelbrot=size=352x288:rate=30``        3      zoom
pan_352x288          NumPy camera, seed 3                       4      (0.37, -0.61) per frame
pan_302x170          NumPy camera, seed 5                       4      (-1.25, 0.75), 0.2 degree
rotate_640x360       NumPy camera, seed 7                       5      (2.3, -1.1), 0.35 degree
edges_352x288        NumPy edge shifts, seed 11                 5      (±40, ±24), whole samples
skipintra_320x192    NumPy static texture, seed 17              3      see the case below
noise_64x48          NumPy uniform noise, seed 13               3      none
noise_176x144        NumPy uniform noise, seed 29               3      none
directions_208x96    NumPy directional textures, seed 21        3      (2, 1), whole samples, and
                                                                       new macroblocks
text_184x58          NumPy glyphs, seed 23                      2      scroll by 4 rows, and
                                                                       retyped glyphs
colour_256x144       NumPy static texture, seed 37              3      chroma only, see below
stripes_256x144      NumPy camera and stripes, seed 41          3      (-1.5, -1.5), see below
pan_320x176          NumPy camera, seed 31                      1      none
pan_320x240          NumPy camera, seed 19                      60     (1.35, -0.55), 0.12 degree
checker_96x64        NumPy macroblock checkerboard              3      chroma inverted per frame
pcmpatch_128x96      NumPy texture and noise macroblocks,       3      (1.5, 0) per frame
                     seed 19
ipcmmix_128x96       NumPy macroblock kinds, seed 89            3      see section 3.5.1
ipcmtile_128x64      NumPy macroblock kinds, seed 97            3      see section 3.5.1
cavlc_noise_96x64    NumPy uniform noise, seed 101              3      none, see section 3.3.1
cavlc_detail_176x144 NumPy camera with luma noise 6, seed 103   3      (1.75, -0.75), 0.3 degree
==================== ========================================== ====== ==========================

Each frame of edges_352x288 is the previous frame moved by a whole-sample
vector with the edge samples repeated, which is the prediction a decoder forms
for a vector that points outside the picture. The vectors of consecutive
frames are (40, 24), (-40, -24), (40, -24) and (-40, 24), so every edge and
corner is left in turn.

In colour_256x144 every luma sample is the same in all three frames. In the
second and third frames three of every five macroblocks, in a pattern that
moves from frame to frame, add an offset of 3 to 24 levels of either sign to
Cb, subtract it from Cr, or both.

In stripes_256x144 the background is the NumPy texture panned by (-1.5,
-1.5) samples per frame, so its vectors are (-6, -6) in quarter samples and
the integer skip check rounds them to (-1, -1). Eleven isolated macroblocks
hold one-sample stripes in both directions (a column term of ±45 and a row
term of ±35 plus random column and row values of up to ±30, clipped to 0 to
255) that move by exactly (1, 1) sample per frame, with flat chroma. The
stripes match the reference at the rounded vector, while the prediction at
(-6, -6) averages them away. Each stripe area reaches one sample left of and
above its macroblock, where the rounded vector reads.

3.3 Cases
---------

The first end-to-end cases are in the group ``encode`` (``make
test-top-encode``, default and 64-bit bus builds): stream headers, an early
read and write error, a ring stall, a decode by ffmpeg and two short model
comparisons (80x56 at QP 26 and 28, 120x64 at QP 30). The sequence cases are
in the groups ``stream`` (``make test-top-stream-group``), ``corner`` (``make
test-top-corner-group``), ``robust`` (``make test-top-robust-group``),
``intra4`` (``make test-top-intra4-group``, section 3.4) and ``cabac``
(``make test-top-cabac-group``, section 3.5).
In the table below the cases named seq and unfiltered form the group stream,
qp0_mandelbrot to skip_half_sample_stripes form corner, and the rest form
robust. ``make test-top-streams`` runs these groups and those of sections
3.3.1, 3.4, 3.5 and 3.7 at seed 1, the groups corner and robust again at seed
2 (``make test-top-corner-group-seed2`` and ``make
test-top-robust-group-seed2``), and the group abort below at seed 2 and on
the 64-bit bus build as well. Unless stated, the memory answers
reads in 0 to 20 cycles with 10% back-pressure on every channel, and two jobs
are queued ahead. The cases are listed in the following table.

======================== ======================================================================
Case                     Stimulus
======================== ======================================================================
seq_testsrc_352x288      testsrc_352x288, all frames, reset register values
seq_pan_352x288          pan_352x288
seq_mandelbrot_352x288   mandelbrot_352x288
seq_testsrc2_640x360     testsrc2_640x360
seq_rotate_640x360       rotate_640x360, first three frames
seq_crop_bars_250x134    smptebars_250x134, width and height not multiples of 16
seq_crop_pan_302x170     pan_302x170, first three frames
seq_1920x1080            testsrc2_1920x1080, one IDR and one P picture
unfiltered_testsrc       testsrc_352x288 with DEBLOCK_IDC 1
unfiltered_pan_crop      pan_302x170, first three frames, with DEBLOCK_IDC 1
qp0_mandelbrot           mandelbrot_352x288 at QP 0 (I and P)
qp0_testsrc              testsrc_352x288 at QP 0, first two frames
qp51_testsrc2            testsrc2_640x360 at QP 51 (I and P)
ipcm_noise               noise_64x48 at QP 10, every macroblock over IPCM_LIMIT
ipcm_limit_lowered       testsrc_352x288 with IPCM_LIMIT 600
far_off_edges            edges_352x288 at QP 16
skip_colour_change       colour_256x144 at QP_I 12 and QP_P 20, SKIP_THRESHOLD.CHROMA 96 in the
                         last frame
skip_half_sample_stripes stripes_256x144 at QP_I 12 and QP_P 14
ring_wrap_small          pan_302x170 into a 2,048-byte ring, which must wrap
ring_full_late_read      pan_302x170 into a 1,024-byte ring that is drained only 5,000
                         cycles after STATUS.RING_STALLED is seen
read_error_mid_frame     SLVERR on the middle source luma burst (read ID 2) of frame 1
write_error_mid_frame    SLVERR on the middle reconstruction burst (write ID 0) of frame 1
error_last_recon_write   SLVERR on the last reconstruction burst of frame 1
error_last_stream_write  SLVERR on the last bitstream burst of frame 1
reset_mid_frame          reset halfway through frame 1 with bursts outstanding, an ID read
                         in the first cycle after reset, then frames 2 and 3
config_change_queued     four jobs queued, QP_P changed at frames 1 and 2, size 302x170
                         from frame 3, deblocking offsets and chroma QP offset at frame 4
timing_invariance        pan_302x170 coded again at 0-cycle reads, 60-cycle reads and
                         0 to 60 cycles with 30% back-pressure, all with the same bytes
early_skip_then_intra    skipintra_320x192 at QP_I 12, reads of 0 to 60 cycles and 30%
                         back-pressure
======================== ======================================================================

The error cases are run twice. A clean pass finds the bursts of frame 1, and
the second pass, from reset, answers the chosen burst with SLVERR. The frame
must end with AXI_ERROR and ABORTED in its record, ERR_INFO and ERR_ADDR must
name the burst, IRQ_STATUS.FRAME_ERROR must be set, and the next frame must be
an IDR picture that decodes. The frame next to an event runs with no job
queued behind it.

In skipintra_320x192 every fourth macroblock of the later frames is replaced
by the repeated last column of its left neighbour, and the rest of the
picture does not change. The left macroblock is a skip candidate, and the
replaced one is predicted best by intra 16x16 horizontal prediction from the
left neighbour's source samples, which the source buffer must still hold.

The group ``abort`` (``make test-top-abort-group`` at seed 1, ``make
test-top-abort-group-seed2`` at seed 2 and ``make test-top-abort-group-axi64``
on the 64-bit bus build at seed 3) places a read error so that the abort
meets a pipeline handshake. A probe bound into rate control and the
fractional search records the macroblock QP requests of the integer search
and the quiet starts of S2. A clean pass logs every read data beat of the
error frame, and the real pass replays it cycle for cycle, because the memory
timing restarts at the push of that frame. Every read beat accepted two to
four cycles ahead of a handshake is tried, with a fixed placement and one
beat of every source burst, and then again at fixed read latencies of 0 to 15
cycles without back-pressure. Each run starts from reset, and the frame after
the error must be an IDR picture equal to the model. A case fails when no run
meets its handshake. The cases are listed in the following table.

======================== ======================================================================
Case                     Stimulus
======================== ======================================================================
abort_at_qp_request      pan_48x32, 1 MB ring, reset register values, error in frame 1 (P)
                         so that the abort comes in the cycle of a macroblock QP request,
                         fixed placement beat 0 of the 19th source luma burst
abort_after_quiet_skip   still_58x20, DEBLOCK_IDC 0, ALPHA and BETA offsets -6,
                         CHROMA_QP_OFFSET -2, QP_I 19, QP_P 18, SKIP_THRESHOLD.CHROMA 57,
                         error in frame 2 (P), abort in the cycle after the quiet start of an
                         early-skip macroblock, fixed placement beat 1 of the 33rd luma burst
abort_after_quiet_intra  still_58x20 with the same settings, error in frame 0 (IDR), abort in
                         the cycle after the quiet start of an intra macroblock
======================== ======================================================================

3.3.1 CAVLC residual cases
~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases of the group ``cavlc`` (``make test-top-cavlc-group``, part of
``make test-top-streams``) code dense residual under CAVLC at QPs from 0 to
51, so that each code table, suffixLength and escape of residual_block_cavlc()
(clause 7.3.5.3.2 of the standard) reaches the stream in intra 4x4, intra
16x16, inter and chroma blocks and beside I_PCM macroblocks. They are checked
as in section 3.1, and each codes three frames, an IDR and two P pictures,
with the memory timing of section 3.3. IPCM_LIMIT stays at its reset value of
3,200, the highest value allowed under CAVLC, except in
cavlc_noise_limit_2150.

cavlc_noise_96x64 is fresh uniform noise in every frame, so inter prediction
gains little in its P pictures. Under the limit of 3,200 every macroblock of
it is I_PCM at QP 12, 12 to 16 of the 24 of each picture are at QP 16, and
none is from QP 18 on. cavlc_detail_176x144 is the NumPy camera with Gaussian
luma noise of standard deviation 6, which the P pictures code as inter
partitions with a dense residual. The cases are listed in the following
table, where a set name stands for the cover points given below it.

====================== ==================== ========== ====================================================
Case                   Sequence             QP_I, QP_P Condition and cover points
====================== ==================== ========== ====================================================
cavlc_noise_qp12_20    cavlc_noise_96x64    12, 20     an I_PCM macroblock (every one of the IDR picture),
                                                       dense and chroma_ac
cavlc_noise_qp16       cavlc_noise_96x64    16, 16     an IDR and a P picture with an I_PCM macroblock
                                                       ahead of the last one of the slice, mixed
cavlc_noise_limit_2150 cavlc_noise_96x64    26, 26     as cavlc_noise_qp16 with IPCM_LIMIT 2150, mixed,
                                                       intra16_dc and intra16_ac
cavlc_noise_qp36_51    cavlc_noise_96x64    36, 51     tables, total_coeff_0 to 3 and 6 to 16,
                                                       total_zeros_5 to 15, intra16_dc and intra16_ac
cavlc_detail_qp0_6     cavlc_detail_176x144 0, 6       dense and inter
cavlc_detail_qp12_20   cavlc_detail_176x144 12, 20     tables, total_coeff_1 to 16, total_zeros_1 to 15,
                                                       suffix_length_0 to 5, both escapes and inter
cavlc_detail_qp26_36   cavlc_detail_176x144 26, 36     tables, total_coeff_0 to 12, total_zeros_1 to 12
                                                       and inter
cavlc_detail_qp51      cavlc_detail_176x144 51, 51     trailing_ones_0 to 3, chroma_dc_total_zeros_1 to
                                                       3, total_coeff_0 and 1, nc_chroma_dc and intra16_dc
cavlc_checker_qp0      checker_96x64        0, 0       level_clip, escape_suffix_0 and chroma_dc
====================== ==================== ========== ====================================================

The sets are the following:

* dense: total_coeff_13 to 16, suffix_length_0 to 6, total_zeros_13 to 15,
  level_prefix_14_suffix_0, escape_suffix_0, escape_suffix_above_0,
  level_pair_above_32, nc_8_up and intra4x4;
* tables: trailing_ones_0 to 3, the five nC points, chroma_dc_total_zeros_1
  to 3, run_before_zeros_left_7, run_before_above_6, zeros_left_0_early,
  chroma_dc and chroma_ac;
* mixed: pcm_neighbour, nc_8_up, total_coeff_16 and intra4x4.

The parser of the harness counts the residual syntax of every CAVLC picture,
and the cover points are taken from its parse of the design's own stream.
Each name below carries the prefix ``cavlc_``. The points are listed in the
following table.

============================= ============================================================
Cover point                   Hit by
============================= ============================================================
total_coeff_N                 a luma block of an I_NxN or inter macroblock coded with
                              TotalCoeff N, one point for each N from 0 to 16
trailing_ones_N               a block with TotalCoeff above 0 and TrailingOnes N, N from
                              0 to 3
nc_RANGE                      a coeff_token read with nC in RANGE, one point for each of
                              0_1, 2_3, 4_7 and 8_up (8 and above)
nc_chroma_dc                  a coeff_token of a chroma DC block (nC -1)
suffix_length_N               a level read with suffixLength N, N from 0 to 6
level_prefix_14_suffix_0      level_prefix 14 at suffixLength 0, with its 4-bit suffix
escape_suffix_0               level_prefix 15 or more at suffixLength 0
escape_suffix_above_0         level_prefix 15 or more at suffixLength 1 to 6
level_clip                    a level of magnitude 2,063, the clip of the encoder
                              specification, section 2.2
level_pair_above_32           two consecutive level codes of a block (level_prefix, its
                              stop bit and level_suffix) of more than 32 bits together
total_zeros_N                 total_zeros of a block other than chroma DC with TotalCoeff
                              N, N from 1 to 15
chroma_dc_total_zeros_N       total_zeros of a chroma DC block with TotalCoeff N, N from
                              1 to 3
run_before_zeros_left_7       a run_before read with zerosLeft above 6
run_before_above_6            a run_before above 6
zeros_left_0_early            zerosLeft reaching 0 while a coefficient other than the
                              last is still without run_before
KIND                          a block of the kind KIND with TotalCoeff above 0, one point
                              for each of intra16_dc, intra16_ac, intra4x4 (luma of
                              I_NxN), inter (luma of inter macroblocks), chroma_dc and
                              chroma_ac
pcm_neighbour                 a coeff_token whose nC takes the count of 16 of an I_PCM
                              macroblock to the left or above
============================= ============================================================

A case that misses a point it names fails, and ``make test-top-cases-model``
fails when a point is named by no case. The parser builds its coeff_token,
total_zeros and run_before code tables from the model's writers of single
syntax elements, so a fault in those tables of the model is found by the
ffmpeg decode and not by the parse. The level clip keeps level_prefix at 15
or below, so the longer escapes of the standard never occur. The clip is
reached by chroma DC levels only, because no luma level of these sequences
reaches 2,063.

3.4 Intra 4x4 cases
-------------------

The cases of the group ``intra4`` code I and P pictures whose content is
predicted best by intra 4x4 prediction, and check them as in section 3.1
(bit-exact stream and reconstruction, ffmpeg decode, parser against the
model). They use the two sequences described below.

directions_208x96 is 13 macroblocks wide, which is not a multiple of 32
samples. Its first frame is divided into regions of 2x2 macroblocks. Each
region holds one of nine kinds of content, laid out so that the directions
that need the top samples meet the left picture edge and the last column,
and those that need only the left samples meet the top edge. Six kinds are a
fine one-dimensional texture ``f(a * x + b * y)`` of random smoothed values
with an amplitude of ±70, which only one 4x4 mode predicts well. The other
three are vertical stripes beside horizontal stripes in every macroblock,
glyphs, and a smooth ramp that intra 16x16 codes best. The kinds are listed
in the following table.

==== =============================== ===============================
Kind Content                         Mode it favours
==== =============================== ===============================
0    stripes, left half vertical,    vertical (0), horizontal (1)
     right half horizontal
1    glyphs                          vertical, horizontal, DC (2)
2    ramp with noise of 0.7          intra 16x16 (a non-I_NxN
                                     neighbour)
3    ``f(x + y)``                    diagonal down-left (3)
4    ``f(x - y)``                    diagonal down-right (4)
5    ``f(2x - y)``                   vertical-right (5)
6    ``f(2y - x)``                   horizontal-down (6)
7    ``f(2x + y)``                   vertical-left (7)
8    ``f(x + 2y)``                   horizontal-up (8)
==== =============================== ===============================

The regions of the three region rows are of the kinds 8 0 3 4 5 6 7, 3 1 2 8
0 1 3 and 7 4 5 6 2 8 7. Frame n is the first frame moved by n times (2, 1)
samples with the edges repeated, and every fifth macroblock on a diagonal
gets new content of kind 0 or of one of the six textures, chosen at random,
which the reference does not hold. These macroblocks are coded as I_NxN
beside inter ones.

text_184x58 has a width and a height that are not multiples of 16, so both
edges are cropped. It holds dark glyphs on a light background, made of bars and
diagonals on a grid of 5x7 cells of 2x2 samples, two samples apart. The
second frame scrolls the page up by 4 rows, and bands 12 samples wide, every
48 samples, are retyped with new glyphs.

The cases are given in the following table. The memory timing is that of
section 3.3. intra4_directions_208x96 is coded again at the three timings of
timing_invariance and must give the same bytes and reconstruction each time,
because the final modes of the row above reach the intra search through a
line buffer.

======================== =================== ====== =================================
Case                     Sequence            Frames QP_I, QP_P
======================== =================== ====== =================================
intra4_directions_208x96 directions_208x96   3      24, 26
intra4_directions_qp6    directions_208x96   2      6, 8 (large levels)
intra4_text_184x58       text_184x58         2      26, 28
======================== =================== ====== =================================

The parser reads prev_intra4x4_pred_mode_flag and rem_intra4x4_pred_mode of
every block and derives Intra4x4PredMode by clause 8.3.1.1 of the standard,
from the modes it has already derived. A block whose neighbour A or B lies
outside the picture is predicted as DC, and a neighbour that is not I_NxN
counts as DC. A mode that needs samples outside the picture (clause 8.3.1.2)
is a parse error. Where the bytes equal the model's, every parsed mode must
equal the mode in the model's macroblock record, and where they differ the
first differing mode is reported with its flag, remainder and predicted mode.

The cover points are taken from the parse of the design's own stream. They
are given in the following table, in which a block is named by
luma4x4BlkIdx and the top-right samples are used by modes 3 and 7.

========================= ==========================================================
Cover point               Hit by a block of an I_NxN macroblock
========================= ==========================================================
mode_NAME                 coded with the mode NAME, one point for each of vertical,
                          horizontal, dc, diagonal_down_left, diagonal_down_right,
                          vertical_right, horizontal_down, vertical_left and
                          horizontal_up
predicted_flag            prev_intra4x4_pred_mode_flag is 1
remainder_below           flag 0, rem_intra4x4_pred_mode below the predicted mode
remainder_above           flag 0, rem_intra4x4_pred_mode at or above the predicted mode
predicted_inside          A and B are blocks of the same macroblock
predicted_left_macroblock A is in the left I_NxN macroblock, B is intra 4x4 too, and
                          the predicted mode is the mode of A
predicted_top_macroblock  B is in the I_NxN macroblock above, A is intra 4x4 too,
                          and the predicted mode is the mode of B
predicted_unavailable     A or B is outside the picture, so the prediction is DC
predicted_other_intra     A and B are in the picture, one in an I_16x16 or I_PCM
                          macroblock
predicted_inter           A and B are in the picture, one in an inter macroblock
top_right_block_N         block N coded with mode 3 or 7, one point for each of the
                          blocks 3, 7, 11, 13 and 15, whose top-right samples are
                          never available
top_right_last_column     block 5 of a macroblock in the last column below the first
                          row, coded with mode 3 or 7
top_edge                  a block on the top picture edge, not the first block,
                          coded with mode 1 or 8
left_edge                 a block on the left picture edge, not the first block,
                          coded with mode 0, 3 or 7
========================= ==========================================================

A cover point that a case needs and does not hit fails the case. The two
directions cases need every point. intra4_text_184x58 needs every point
except predicted_other_intra and top_right_last_column, because it has no
smooth area and its last column holds 8 samples repeated.
``make test-top-cases-model`` fails when a cover point is needed by no case.

3.5 CABAC cases
---------------

The cases of the group ``cabac`` (``make test-top-cabac-group``, part of
``make test-top-streams``) code with CODING.ENTROPY_MODE 1 and are checked as
in section 3.1. The parser of the harness reads CABAC slice data as a decoder
does (clauses 9.3.1 and 9.3.3), with binarization, context selection and
neighbour state of its own and the model's copy of the standard's tables
(rangeTabLPS, transIdxLPS and transIdxMPS, m and n). Besides the types and
vectors it counts the bins of every coeff_abs_level_minus1 suffix and notes
where each I_PCM macroblock lies in its slice. On the model's streams of
every case below it agrees with the model's records in every macroblock, and
ffmpeg decodes the same streams to the model's reconstruction (``make
test-top-cases-model``).

The cases are listed in the following table. Unless stated, the memory
answers as in section 3.3.

============================ ==================================================================
Case                         Stimulus and condition
============================ ==================================================================
cabac_rotate_640x360         rotate_640x360, first three frames
cabac_pan_352x288            pan_352x288, first three frames
cabac_crop_pan_302x170       pan_302x170, first three frames, cropped
cabac_far_off_edges          edges_352x288 at QP 16, blocks predicted from wholly outside every
                             picture edge
cabac_early_skip_then_intra  skipintra_320x192 at QP_I 12, reads of 0 to 60 cycles and 30%
                             back-pressure, an early-skip macroblock followed by an intra one
cabac_qp0_escape             checker_96x64 at QP 0 with IPCM_LIMIT 65535, an IDR and a P
                             picture each with a coeff_abs_level_minus1 suffix of at least 21
                             bins (levels of 1,038 and more)
cabac_qp51_escape            checker_96x64 at QP 51, an IDR and a P picture each with a suffix
                             of at least 9 bins (levels of 30 and more)
cabac_ipcm_mid_slice         pcmpatch_128x96 at QP 26 and 28 with IPCM_LIMIT 2000, an IDR and a
                             P picture each with an I_PCM macroblock ahead of the last one of
                             the slice
cabac_ipcm_bound_qp0         pcmpatch_128x96 at QP 0, macroblock 0 within IPCM_LIMIT by its
                             CAVLC length and over it by its CABAC bound, so flagged, and coded
                             as I_PCM exactly when its shifts pass the limit
cabac_ring_wrap_small        pan_302x170 into a 2,048-byte ring, which must wrap
cabac_ring_full_late_read    pan_302x170 into a 1,024-byte ring drained 5,000 cycles after
                             STATUS.RING_STALLED is seen
============================ ==================================================================

Two short cases are in the group ``encode`` and so run at the default and at
the 64-bit bus build of ``make test-top-encode``: cabac_encode_crop_302x170
(pan_302x170, an IDR and a P picture, cropped) and cabac_encode_ipcm_128x96
(pcmpatch_128x96 with IPCM_LIMIT 2000, an IDR and a P picture, each with an
I_PCM macroblock in mid-slice).

Two sequences are written for these cases by ``pav_synth.py``. The sequence
checker_96x64 is a checkerboard of black and white macroblocks whose Cb and
Cr take the opposite extremes (0 and 255), and its chroma checkerboard is
inverted in every frame while the luma stays. Every intra and inter
prediction of chroma is then the opposite colour, which gives the largest
chroma DC levels that the QP allows. The sequence pcmpatch_128x96 is a
low-contrast texture that moves by 1.5 samples per frame, with uniform noise
in every fifth macroblock (where 3 x column + row + frame is 2 modulo 5).
Under CABAC at QP 26 the CABAC bound of every noise macroblock passes the
limit of 3,200, while their neighbours stay well below it. Their exact
lengths are between 2,000 and 3,200 bits, so the two I_PCM cases lower
IPCM_LIMIT to 2,000 for them to turn I_PCM.

The condition of cabac_ipcm_bound_qp0 is measured on the model. Macroblock 0
of the IDR picture has no neighbour, so its inputs do not depend on the
entropy mode, and the harness codes the first picture a second time with
ENTROPY_MODE 0 to read its CAVLC length. With the sequence as written, that
macroblock has a CAVLC length of 1,588 bits and a CABAC bound of 10,361 bits
against the limit of 3,200, and under CABAC it is flagged and makes 1,449
shifts, so it keeps its normal coding, as ``make test-top-cases-model``
prints. The
suffix conditions are counted by the parser on the stream, which must equal
the model's.

3.5.1 Exact I_PCM check
~~~~~~~~~~~~~~~~~~~~~~~

The cases of the group ``ipcm`` (``make test-top-ipcm-group``, part of
``make test-top-streams``) code under CABAC with flagged macroblocks that
turn I_PCM and flagged macroblocks that fit (encoder specification, section
7.5). They are checked as in section 3.1: the stream equals the model's,
whose rewinds are sequential, and ffmpeg decodes it to the design's
reconstruction. Under CABAC the PCM samples are the reconstruction of a
quantized coding whose QP the stream does not carry, so the source bound
check of section 3.1 leaves out I_PCM macroblocks of CABAC pictures.

The sequences are written by ``pav_synth.py`` from a layout that gives each
macroblock one of the kinds of the following table.

==== ==================================================================
Kind Content
==== ==================================================================
f    flat grey, static
t    static texture
p    texture that moves by (2, 1) samples per frame
m    uniform noise that moves by (-3, 2) samples per frame, with fresh
     Gaussian noise of standard deviation 3 added
n    fresh uniform noise in every frame
g    flat grey with fresh Gaussian noise of standard deviation 24
r    one plane over the picture whose slope changes in every frame, with
     fresh Gaussian noise of standard deviation 6
z    a fixed 4x4 tile added once more in every frame, so every 4x4 block
     has the same residual
==== ==================================================================

ipcmmix_128x96 has the rows ``rrrtntgt``, ``rrrnntft``, ``rrrmpmmm``,
``fffmffmm``, ``ttffffpp`` and ``tnttfftt``. At QP 0 the kinds m, n and g
are rewound, from inter codings in the P pictures and from intra 4x4 and
intra 16x16 codings in the IDR picture. Some plane macroblocks are intra
16x16 with 1,900 to 3,200 shifts, in the IDR and in the P pictures. The m
block reaches the last column with p macroblocks below it. The flat
macroblock in row 3, column 4 has a rewound inter macroblock to its left, a
p macroblock above and a rewound one above to the right, so its P_Skip
vector is the vector of the p macroblock, where the coding before the
rewind would have given the median of three.
ipcmtile_128x64 is z everywhere but one n and one m macroblock, and its
many cheap bins make CABAC add cabac_zero_words at QP 0.

The cases are listed in the following table.

========================== ==================================================================
Case                       Stimulus and condition
========================== ==================================================================
cabac_ipcm_rewind_qp0      ipcmmix_128x96 at QP 0. Every cover point of the table below but
                           rewind_p_i16x16 and rewind_zero_words
cabac_ipcm_limit_1900      ipcmmix_128x96 at QP 0 with IPCM_LIMIT 1900, at least 20 rewinds
                           in every picture, rewind_idr_i16x16 and rewind_p_i16x16
cabac_ipcm_ring_256        as cabac_ipcm_rewind_qp0 into a 256-byte ring, the smallest
                           legal size, read at once. rewind_idr_i4x4, rewind_p_inter,
                           fits_idr and fits_p
cabac_ipcm_zero_words_qp0  ipcmtile_128x64 at QP 0, rewind_zero_words and rewind_p_inter
cabac_ipcm_cbr             ipcmmix_128x96 in CBR at 1,800,000 bit/s with a CPB of 3,600,000
                           bits and QP 0 to 6, the CPB checks of section 3.7,
                           rewind_idr_i4x4 and rewind_p_inter
========================== ==================================================================

The harness takes the cover points from its own parse of the design's
stream, where under CABAC every I_PCM macroblock is a rewind, and the type
before the rewind from the model's record of the same macroblock. A case
that misses a point it names fails, and ``make test-top-cases-model`` fails
when a point is named by no case. The cover points are listed in the
following table.

================================= ==============================================================
Cover point                       Hit by
================================= ==============================================================
rewind_idr_i16x16                 a rewind of an intra 16x16 coding in an IDR picture
rewind_idr_i4x4                   a rewind of an intra 4x4 coding in an IDR picture
rewind_p_inter                    a rewind of an inter coding (any partition) in a P picture
rewind_p_i16x16                   a rewind of an intra 16x16 coding in a P picture
rewind_p_i4x4                     a rewind of an intra 4x4 coding in a P picture
fits_idr, fits_p                  a flagged macroblock that keeps its coding, in an IDR and a P
                                  picture
rewind_after_i4x4                 a rewind whose left neighbour is I_NxN
rewind_after_skip                 a rewind whose left neighbour is P_Skip
rewind_inter_then_skip            a rewound inter coding with a P_Skip macroblock to its right
rewind_inter_then_inter           a rewound inter coding with an inter macroblock to its right
rewind_i4x4_then_i4x4             a rewound intra 4x4 coding with an I_NxN macroblock to its
                                  right or below
rewind_last_column_above_inter    a rewound inter coding in the last column of a P picture with
                                  an inter or P_Skip macroblock below
rewind_zero_words                 a picture with rewinds and cabac_zero_words
verdict_changes_vector_prediction a P_L0_16x16 macroblock right of or below a rewound inter
                                  coding, whose 16x16 predictor differs from the one that the
                                  vectors before the rewind give
verdict_changes_skip_vector       the same for the P_Skip vector of a P_Skip macroblock
verdict_changes_intra_prediction  an I_NxN macroblock right of or below a rewound intra 4x4
                                  coding, with a predicted mode that differs from the one that
                                  the modes before the rewind give
================================= ==============================================================

The harness counts a job as hung after 20,000 cycles plus 3,000 per
macroblock. For these cases and cabac_ipcm_bound_qp0 it allows 12,000 per
macroblock, because CABAC codes one bin per cycle and their noise
macroblocks have several thousand bins, which a flagged macroblock codes
before its verdict.

An early normal verdict is not visible at the ports, because it changes only
when the next macroblock starts and never the stream, so it has no top-level
cover point. It is left to the testbench of the entropy coder.

3.6 Measurements
----------------

``make test-top-measure`` runs the group ``measure`` on the default build.
Each case prints a line that starts with ``FIGURE`` and the name of its
target, and fails when the figure is above the target. The measurements are
listed in the following table.

=============================== ======================================================= ==========
Case                            Figure                                                  Target
=============================== ======================================================= ==========
measure_cycles_per_macroblock   cycles from the end of the IDR picture to the end of    360
                                the last frame over the P macroblocks, rotate_640x360,
                                reset register values, every read answered in exactly
                                60 cycles
measure_reference_reads         bytes requested on the AR channel with IDs 0 and 1 over 2,304
                                the P macroblocks, rotate_640x360, ±64x±32 build
measure_static_enables          share of clock edges with the enable of the clock gate  20%
                                asserted in u_ime, u_fme, u_intra and u_tq over the P
                                frames of smptebars_640x360
measure_cabac_entropy_cycles    cycles with the S4 entropy group busy (start to done)   360
                                per P macroblock, rotate_640x360 under CABAC, every
                                read answered in exactly 60 cycles
measure_entropy_gates           enabled cycles of every clock gate whose instance path  0
                                contains "cavlc" while coding CABAC, and of every gate
                                whose path contains "cabac" while coding CAVLC,
                                pan_302x170, an IDR and a P picture in each mode
=============================== ======================================================= ==========

The budget of 360 cycles per macroblock is also checked on every single
picture, for IDR and P pictures, natural content and noise, under both
entropy modes. Each picture is timed at the ports, from the APB write that
sets CTRL.ENABLE (first picture) or from the rise of ``irq`` at the end of
the picture before, to the rise of ``irq`` at its own end. The harness
clears IRQ_STATUS.FRAME_DONE as it collects each record, so that ``irq``
rises again at the next picture, and a run with fewer rises than pictures
fails. Every read is answered in exactly 60 cycles and every write response
follows after 4, with no back-pressure, jobs are queued two ahead, and every
register holds its reset value (QP_I 26, QP_P 28) except
CODING.ENTROPY_MODE. The runs are listed in the following table.

====================================== ============== ======== =====================
Run                                    Sequence       Entropy  Pictures
====================================== ============== ======== =====================
measure_picture_cycles_natural_cavlc   rotate_640x360 CAVLC    IDR and two P
measure_picture_cycles_natural_cabac   rotate_640x360 CABAC    IDR and two P
measure_picture_cycles_pan_cavlc       pan_320x176    CAVLC    IDR
measure_picture_cycles_pan_cabac       pan_320x176    CABAC    IDR
measure_picture_cycles_noise_cavlc     noise_176x144  CAVLC    IDR and two P
measure_picture_cycles_noise_cabac     noise_64x48    CABAC    IDR and two P
====================================== ============== ======== =====================

Each run is made once per invocation of the harness and serves three cases,
so that a listed budget miss never hides a stream error. The case of the run's
own name checks every picture as a sequence case (section 3.1) and prints,
per picture, a ``FIGURE`` line with its cycles per macroblock, the pipeline
report of its time span and a summary line. The summary holds the
macroblocks coded as I_PCM in the harness's parse and the group with the most
start to done cycles, and under CABAC the bins per macroblock counted by the
harness's own CABAC parser (mb_skip_flag through end_of_slice_flag, I_PCM
samples excluded), the largest macroblock, the macroblocks above 360 bins and
the macroblocks that the model's records flag for the exact I_PCM check. The
case with the suffix ``_idr`` fails when the IDR picture is above 360 cycles
per macroblock, and the case with the suffix ``_p`` when any P picture is. A
budget case selected alone makes the run itself, and it fails with every
error of the run.

The noise run under CABAC allows 12,000 cycles per macroblock before a job
counts as hung, because its macroblocks code several thousand bins each.

The clock enables are counted by ``dv/top/pav_clk_probe.sv``, which is bound
into every instance of ``pav_clk_gate`` and reports its instance path and
counts through DPI-C. Every gate is printed, and a unit without a gate fails
the case. The stage occupancy comes from ``dv/top/pav_pipe_probe.sv``, bound
into the pipeline control.

The two CABAC measurements also check their frames as a sequence case, so
that a figure counts only when the design codes the model's CABAC stream.
measure_entropy_gates finds the gates of the two paths by name only. It
fails when no gate path contains "cavlc" or "cabac", when a gate of a path
never opens in its own mode, and when it opens in the other.

3.7 Rate control cases
----------------------

The rate control cases run the design with RC_MODE, RC_BITRATE, RC_CPB_SIZE
and GOP.REFRESH_ENABLE set per job, and every frame is checked as in section
3.1: bit-exact against the model, and decoded by ffmpeg to the design's
reconstruction. The rate rules are then checked a second time on the
design's own stream by ``dv/top/pav_top_rate.cpp``, which uses no model
value. It splits each access unit at its start codes, checks every filler
data NAL unit (header ``0x0C``, bytes ``0xFF`` and a final ``0x80``) and
parses the slices with the harness's parser, under CAVLC or CABAC. The checks
are the following:

* CPB. The decoder's buffer of the encoder specification, section 9.4, is
  followed from the access unit sizes, filler included. It starts full, gains
  RC_BITRATE per second and loses each access unit at its removal. Under CBR
  it must never hold more than RC_CPB_SIZE after a removal (overflow), and
  under CBR and VBR an access unit must have arrived whole at its removal
  (underflow). Under VBR the arrival pauses while the buffer is full. The
  buffer starts again at every job whose rate settings differ from the job
  before.
* Windows. Under CBR the bits of every F consecutive pictures (F =
  RC_MODE.FRAME_RATE), filler included, are within 5% of RC_BITRATE, for
  every window that starts 10 or more pictures after the settings took
  effect.
* Aborts and resets. An aborted picture never reaches the decoder, so the
  CPB and the windows run over the other pictures in order, and a reset
  starts them again. A case with an abort or a reset takes only these two
  checks, and with windows checked it fails when no whole window remains.
* Forced modes. Every case of the groups ``rate``, ``rc``, ``rc_accept``,
  ``rc_long``, ``rc_random`` and ``rc_sweep``, and any other case that codes under CBR or VBR, counts the
  pictures that hold a forced macroblock, the forced P_Skip and forced intra
  16x16 macroblocks and the macroblocks lifted to QP 51. The counts are taken
  from the model's record of each macroblock, which carries a forced and a
  lifted flag. Every picture with a forced or lifted macroblock is printed
  with its counts, and a table of the cases is printed at the end of the run,
  in the model step of ``make test-top-rc-long`` as well. A frame without the
  model's records, or with fewer records than macroblocks, fails the case and
  leaves its row missing, and so does a case that stops before its checks.
  The stream's own forms are printed beside them: P pictures in which every
  macroblock is P_Skip, intra 16x16 macroblocks without a non-zero level and
  coded macroblocks at QP 51. The forced-mode cases fail when the model's
  stream has no forced intra 16x16 macroblock in an IDR picture, no forced
  P_Skip in a P picture or no lifted macroblock. Otherwise the counts are
  reported, not checked.
* Refresh. In every P picture whose job sets REFRESH_ENABLE, column
  ``(j - 1) mod W`` is intra in every row, where ``j`` counts the P pictures
  since the last IDR picture in the stream. In every W consecutive refreshing
  P pictures every column is wholly intra at least once.
* Recovery. The stream is decoded from each chosen P picture on, with the
  parameter sets of its IDR picture and nothing else before it (``ffmpeg -ec
  0 -flags2 +showall``). Every picture from the end of the first complete
  refresh sweep (refresh columns 0 to W - 1) that begins at or after the
  start must equal the reconstruction, and at least one picture must be
  compared. Messages of the decoder about missing references are expected
  and kept in the log.
* Settings. Each picture has its job's size, is an IDR picture exactly when
  the size changes, and has its job's QP_I or QP_P as slice QP under fixed
  QP. The first picture of new rate settings has the slice QP with which
  rate control starts (QP_P for a P picture, QP_P - 2 clipped to QP_MIN and
  QP_MAX for an IDR picture). Filler data appears under CBR only. Under fixed
  QP every macroblock has the slice QP. Under CBR and VBR the QP of every
  macroblock is the slice QP, 51, or within MB_QP_BOUND of the slice QP and
  within QP_MIN to QP_MAX. The PPS has the job's ENTROPY_MODE, and an access
  unit carries an SPS and a PPS exactly when it is an IDR picture or its job
  changes ENTROPY_MODE or CHROMA_QP_OFFSET.
* Changes. The random reconfiguration cases must change the rate mode, bit
  rate, CPB size, frame rate, QP, entropy mode, refresh and size each at least
  once between two consecutive jobs, and print how often each changed.

The rate sequences come from ``dv/tests/cases/pav_synth.py`` and are listed
in the following table. A cut sequence switches to a second camera on its
own texture at the given frame. A quiet-start sequence is a camera whose top
macroblock rows are flat grey, luma and chroma 128.

================================ ================================= ====== ====================================
Sequence                         Source                            Frames Motion
================================ ================================= ====== ====================================
rc_pan_320x240                   NumPy camera, seed 41             60     (1.35, -0.55), 0.12 degree, noise 1
rc_static_after_pan_320x240      NumPy cut at 20, seeds 43 and 47  60     (2.1, 0.8), noise 1, then static
rc_detail_after_static_320x240   NumPy cut at 40, seeds 53 and 59  60     static, then (3.3, -2.7),
                                                                          0.6 degree, noise 6
rc_detail_cut_320x240            NumPy cut at 40, seeds 89 and 97  60     (2.1, 0.8), noise 1, then
                                                                          (3.3, -2.7), 0.6 degree, noise 6
rc_pan_128x96                    NumPy camera, seed 61             24     (0.75, 0.5), noise 1
rc_pan_176x96                    NumPy camera, seed 71             30     (2.5, -0.5), noise 1
rc_pan_96x64                     NumPy camera, seed 67             6      (-1.5, 0.25), noise 1
rc_quiet_128x96                  NumPy quiet start, seed 71        16     (2.25, -1.5), 0.4 degree, noise 8,
                                                                          top 3 macroblock rows flat
rc_quiet_176x144                 NumPy quiet start, seed 73        12     (-2.75, 1.25), 0.5 degree, noise 8,
                                                                          top 4 macroblock rows flat
rc_cut_128x96                    NumPy cut at 8, seeds 79 and 83   16     static, then (2.5, -1.5), 0.5 degree,
                                                                          noise 8
================================ ================================= ====== ====================================

The cases are listed in the following table. Every rate case but the random
reconfiguration cases runs at 30 pictures per second with MB_QP_BOUND 2, and
the rate of a case is RC_BITRATE with RC_CPB_SIZE equal to it unless stated.
The groups ``rc`` and ``rc_random`` run in ``make test-top-streams`` (``make
test-top-rc-group`` and ``make test-top-rc-random``). The CBR acceptance
case, rc_cbr_pan_320x240, has the group ``rc_accept`` and runs in ``make
test`` as ``make test-top-rc-accept``. It and the group ``rc_long`` run on a
design build without coverage, which keeps every check of the harness and
the random initial state. ``make test-top-cases-model`` runs the acceptance
case on the model. The group ``rc_long`` runs on the model and then on the
design in ``make test-top-rc-long``, which is not part of ``make test``
because of its run time.

==================================== ========= ===================================================== ==============
Case                                 Group     Stimulus                                              Checks
==================================== ========= ===================================================== ==============
rc_cbr_pan_320x240                   rc_accept rc_pan_320x240, CBR at 500 kbit/s                     CPB, windows
rc_cbr_static_after_pan_320x240      rc_long   rc_static_after_pan_320x240, CBR at 300 kbit/s. The   CPB, windows
                                               pan leaves the CPB short of full (211 of 300 kbit
                                               before the cut in the model's stream), and filler
                                               must then hold the static scene in the band
rc_cbr_detail_after_static_320x240   rc_long   rc_detail_after_static_320x240, CBR at 300 kbit/s     CPB
rc_cbr_detail_cut_320x240            rc_long   rc_detail_cut_320x240, CBR at 300 kbit/s, the cut     CPB
                                               coded as a P picture
rc_vbr_peak_320x240                  rc_long   rc_detail_after_static_320x240, VBR at a peak of      CPB
                                               300 kbit/s
rc_cabac_cbr_pan_320x240             rc_long   rc_pan_320x240 under CABAC, CBR at 500 kbit/s         CPB, windows
rc_vbr_peak_128x96                   rc        rc_pan_128x96, VBR at a peak of 40 kbit/s, CPB 60     CPB
                                               kbit, well under what the scene needs
rc_refresh_128x96                    rc        rc_pan_128x96 at fixed QP with REFRESH_ENABLE         refresh
rc_refresh_recovery_128x96           rc        as rc_refresh_128x96, decoded from P pictures 1, 5,   recovery
                                               8 and 9
rc_refresh_recovery_cabac_128x96     rc        as rc_refresh_128x96 under CABAC, decoded from P      recovery
                                               pictures 3 and 8
rc_refresh_recovery_176x96           rc        rc_pan_176x96 at fixed QP with REFRESH_ENABLE,        refresh,
                                               decoded from P pictures 2 and 12                      recovery
rc_refresh_recovery_cabac_176x96     rc        as rc_refresh_recovery_176x96 under CABAC, decoded    recovery
                                               from P pictures 1 and 7
rc_reconfig_queued                   rc        rc_pan_128x96 and then rc_pan_96x64, four jobs        settings,
                                               queued ahead: QP_P 30 and 34, CBR at 150 kbit/s with  refresh, CPB
                                               QP_P 24, VBR at 150 kbit/s with QP_P 32 and refresh
                                               from its second frame, 96x64 at fixed QP with
                                               refresh, QP_P 20 without it, and CBR at 80 kbit/s
                                               with QP_P 36
rc_cabac_cbr_pan_128x96              rc        rc_pan_128x96 under CABAC, CBR at 100 kbit/s and 10   CPB, windows
                                               pictures per second, which leaves five whole
                                               one-second windows from picture 10 on
rc_cabac_vbr_pan_128x96              rc        rc_pan_128x96 under CABAC, VBR at a peak of 150       CPB
                                               kbit/s
rc_forced_cbr_quiet_128x96           rc        rc_quiet_128x96, CBR at 30 kbit/s, CPB 38.4 kbit,     CPB, refresh,
                                               REFRESH_ENABLE, CAVLC                                 forced
rc_forced_vbr_quiet_128x96           rc        as rc_forced_cbr_quiet_128x96 under VBR and CABAC     CPB, refresh,
                                                                                                     forced
rc_forced_cbr_quiet_176x144          rc        rc_quiet_176x144, CBR at 45 kbit/s, CPB 39 kbit,      CPB, refresh,
                                               REFRESH_ENABLE, CABAC                                 forced
rc_forced_vbr_quiet_176x144          rc        as rc_forced_cbr_quiet_176x144 under VBR and CAVLC,   CPB, forced
                                               without refresh
rc_forced_cbr_cut_128x96             rc        rc_cut_128x96, CBR at 30 kbit/s, CPB 39 kbit, CAVLC,  CPB, forced
                                               FORCE_IDR at the cut (frame 8), without refresh
rc_abort_cbr_128x96                  rc        rc_pan_128x96, CBR at 100 kbit/s and 10 pictures per  CPB, windows
                                               second, SLVERR on a source read in the middle of
                                               frame 12
rc_abort_vbr_128x96                  rc        rc_pan_128x96, VBR at a peak of 150 kbit/s, SLVERR    CPB
                                               on a reconstruction write in the middle of frame 12
rc_reset_cbr_128x96                  rc        six frames of rc_pan_128x96 and then all 24, CBR at   CPB, windows
                                               100 kbit/s and 10 pictures per second, reset in the
                                               middle of frame 5
rc_fidelity_vbr_176x96               rc        16 frames of rc_pan_176x96, VBR at 100 kbit/s and 10  CPB, source
                                               pictures per second, QP_P 27, QP 7 to 48,
                                               MB_QP_BOUND 3, which lifts macroblocks to 51 in
                                               pictures at QP 15
rc_fidelity_cabac_cbr_96x64          rc        rc_pan_96x64 under CABAC, CBR at 400 kbit/s, CPB 60   CPB, source
                                               kbit, QP_I and QP_P 11, QP 0 to 40, MB_QP_BOUND 3
rc_reconfig_random_7                 rc_random 24 jobs drawn from seed 7, four queued ahead          settings,
                                                                                                     refresh, CPB,
                                                                                                     changes
rc_reconfig_random_19                rc_random 24 jobs drawn from seed 19, four queued ahead         settings,
                                                                                                     refresh, CPB,
                                                                                                     changes
==================================== ========= ===================================================== ==============

In the forced-mode cases RC_CPB_SIZE plus one picture's share of RC_BITRATE
lies just under what the frame bit limit of the encoder specification
(section 9.5) reserves at the start of a picture, ``(3/2) (D - 1) Rmax`` for
the macroblocks in the pipeline and ``(3/2) a(k)`` for the rest. Every IDR
picture of these cases is therefore forced from one of its first eight
macroblocks on. A P picture without refresh reserves less and reaches the
limit only when the encoder buffer is fuller. Under refresh the columns left
of the refresh column are reserved as much as in an IDR picture, so in the
model's streams every P picture of the three refresh cases is forced, and
one P picture of rc_forced_vbr_quiet_176x144. In rc_forced_cbr_cut_128x96
the static P pictures 2 to 7 stay clear of the forcing, the IDR picture at
the cut is forced, and so are P pictures 1, 9 and 11.

The random reconfiguration cases take their 24 jobs from rc_pan_128x96,
rc_pan_96x64 and rc_quiet_176x144, each sequence read on from where it was
left. The first job codes rc_pan_128x96 under CBR at 200 kbit/s with a CPB
of 300 kbit, 30 pictures per second, MB_QP_BOUND 2, QP_I 26, QP_P 28,
QP_MIN 10 and QP_MAX 51, under CAVLC and without refresh. A xorshift
generator with the case's seed draws the changes. Each of
the eight kinds of change is taken once, in a drawn order, at the next jobs
with a probability of 2/3 each, and after that each job changes one drawn
kind with a probability of 1/2. The values are drawn from the following
sets:

* RC_BITRATE 100, 200, 400 or 800 kbit/s, and RC_CPB_SIZE 150, 300, 600 or
  1,000 kbit;
* RC_MODE.FRAME_RATE 10, 15, 25, 30 or 60, and RC_MODE.MB_QP_BOUND 0 to 6
  with each change of rate mode;
* QP_I and QP_P 22 to 37, QP_MIN 0 to 17 and QP_MAX 38 to 51.

A change of bit rate, CPB size or frame rate under fixed QP also selects CBR
or VBR, because it would otherwise leave no trace in the stream. The CPB
sizes keep these pictures clear of the frame bit limit, so the cases check
the changes and the forced-mode cases check the limit.

In the cut sequences the detailed scene is far over its picture target, and
the windows that hold the cut picture and the pictures before it leave the
band whatever the later targets are. Only the CPB is checked there, and the
worst window and the number of windows out of the band are reported. Each
CABAC case holds one I_PCM macroblock in the model's stream, so the bit count
of rate control crosses an engine restart.

``make test-model-rate`` runs CBR cases of the same kind on the model alone
(section 2), on sequences of its own.

The figures of the model's streams, as the checker of the harness reports
them in the model step of ``make test-top-rc-long`` and in ``make
test-top-cases-model``, are given in the following table. The lowest
fullness is that of the decoder's buffer after a removal, out of
RC_CPB_SIZE. All-skip pictures are P pictures in which every macroblock is
P_Skip, which a static scene gives without any forcing. The design's streams
of the CAVLC cases are the same bytes.

==================================== ================= =================== ================ ====== ========
Case                                 Worst window      Lowest fullness     Filler           Forced All-skip
                                                       (bits)              (bytes, units)          pictures
==================================== ================= =================== ================ ====== ========
rc_cbr_pan_320x240                   -2.22%            394,482 of 500,000  24 in 1          0      0
rc_cbr_static_after_pan_320x240      -3.12%            126,712 of 300,000  28,025 in 17     0      19
rc_cbr_detail_after_static_320x240   +55.82%, 20 of    73,400 of 300,000   35,936 in 22     0      27
                                     21 out, not
                                     checked
rc_cbr_detail_cut_320x240            +26.15%, 8 of 21  101,504 of 300,000  2,118 in 8       0      0
                                     out, not checked
rc_vbr_peak_320x240                  none              71,488 of 300,000   none             0      29
rc_vbr_peak_128x96                   none              57,733 of 60,000    none             0      0
rc_cabac_cbr_pan_320x240             -3.01%            406,602 of 500,000  1,458 in 1       0      0
rc_cabac_cbr_pan_128x96              -3.12%            87,672 of 100,000   3,577 in 9       0      0
rc_cabac_vbr_pan_128x96              none              79,128 of 150,000   none             0      0
rc_abort_cbr_128x96                  -3.12%            82,360 of 100,000   4,426 in 12      0      0
rc_abort_vbr_128x96                  none              65,384 of 150,000   none             0      0
rc_reset_cbr_128x96                  -3.12%            88,080 of 100,000   4,608 in 13      0      0
==================================== ================= =================== ================ ====== ========

The window figures of the two cut cases before and after the window raise
of the frame QP (encoder specification, section 9.4) are given in the
following table, for the model's streams of ``make test-top-rc-long`` and
of ``make test-model-rate``. The windows start at picture 10 or later. In
each cut case the worst window is the one that ends with the cut picture,
which no later target can change.

==================================== =================== =================== =========================
Case                                 Before              After               Target
==================================== =================== =================== =========================
rc_cbr_detail_after_static_320x240   +64.16%, 20 of 21   +55.82%, 20 of 21   within 5%, not met
rc_cbr_detail_cut_320x240            +26.36%, 10 of 21   +26.15%, 8 of 21    within 5%, not met
cbr_detail_after_static_300k         +40.25%, 30 of 51   +27.32%, 19 of 51   reported only
cbr_detail_cut_300k                  +33.03%, 12 of 21   +32.70%, 10 of 21   reported only
==================================== =================== =================== =========================

``make test-top-rc-sweep`` draws rate configurations from a seed (mode, bit
rate from 20 to 800 kbit/s, CPB size from 30 to 1,000 kbit, 5 to 60
pictures per second, QP_MIN, QP_MAX and QP_P, MB_QP_BOUND 0 to 6, refresh
and entropy mode) and codes each on 6 to 16 pictures of rc_pan_128x96,
rc_pan_96x64, rc_quiet_128x96, rc_cut_128x96 or rc_pan_176x96 on the model,
with the decoder, source, CPB and refresh checks. It is not part of ``make
check``. Seed 1 with 300 configurations passes in 4 min 46 s. With the
stream fidelity check as it was before the bound at QP 51 for macroblocks
without mb_qp_delta, five of them failed (configurations 57, 191, 208, 211
and 247, each with macroblocks lifted to 51 in unfiltered pictures at QP 11
to 15). Configurations 191 and 211 are the cases rc_fidelity_vbr_176x96 and
rc_fidelity_cabac_cbr_96x64 of the group ``rc``.

The forced and lifted counts of the model's streams, as ``make
test-top-rc-group`` and the model step of ``make test-top-rc-long`` print
them, are given in the following table. The other rate cases of the groups
``rate``, ``rc``, ``rc_accept``, ``rc_long`` and ``rc_random`` have no
forced or lifted macroblock.

==================================== ======== ======== ======== ======== ======== ========
Case                                 Pictures Forced   Forced   Forced   Lifted   Lifted
                                              pictures P_Skip   intra    pictures to 51
==================================== ======== ======== ======== ======== ======== ========
rc_vbr_peak_320x240                  60       0        0        0        3        659
rc_vbr_peak_128x96                   24       0        0        0        24       1,033
rc_abort_vbr_128x96                  24       0        0        0        11       154
rc_fidelity_vbr_176x96               16       0        0        0        7        214
rc_fidelity_cabac_cbr_96x64          6        0        0        0        6        96
rc_forced_cbr_quiet_128x96           16       16       301      141      16       326
rc_forced_vbr_quiet_128x96           16       16       302      143      16       323
rc_forced_cbr_quiet_176x144          12       12       561      206      12       421
rc_forced_vbr_quiet_176x144          12       2        5        86       12       1,087
rc_forced_cbr_cut_128x96             16       5        34       73       16       647
==================================== ======== ======== ======== ======== ======== ========

The acceptance case takes 6.42 million cycles. On the build without
coverage ``make test-top-rc-accept`` took 8 min 26 s of wall time on a shared
machine, about 1.5 min of which generated the sequences, and the design run
alone took 10 min 51 s at a load average of 20 on 8 cores. The build took
2 min 29 s to 4 min 34 s with the compiler cache. The design step of
``make test-top-rc-long`` takes 5.5 to 6.7 million cycles per case. On the
same build its five cases ran in three parallel runs of 22 min 0 s, 19 min
36 s (two cases each) and 13 min 37 s (one case) beside other simulations. The model step of
the groups ``rc_long``, ``rc`` and ``rc_accept`` together took 6 min 50 s.
With its five forced-mode cases and before its two CABAC cases were added
(511,154 and 505,502 cycles), ``make test-top-rc-group`` took 4 min 28 s of
wall time on its own on the shared machine (3 min 48 s of CPU time), and
``make test-top-rc-random`` took 1 min 4 s. With all 14 cases of the group
``rc``, the two ran side by side in 6 min 24 s and 2 min 53 s of wall time
(6 min 0 s and 2 min 31 s of CPU time) on the same machine under heavier
load. The five forced-mode cases take 306,000 to 445,000 cycles each, and
the two random reconfiguration cases 560,000 and 833,000.

3.8 Rate cases
--------------

``make test-top-rate`` runs the group ``rate`` on the design against the
model, with the checks of section 3.3 and the checks below, computed from the
access unit sizes of the stream. The cases are listed in the following table.

======================== ======================================================================
Case                     Stimulus and checks
======================== ======================================================================
cbr_pan_320x240          pan_320x240, 24 frames, CBR at 10 pictures per second, 170 kbit/s,
                         CPB 340 kbit, QP_P 30, QP_MIN 10, MB_QP_BOUND 2. The CPB neither
                         overflows nor underflows, some access unit carries filler data,
                         and every one-second window from picture 10 on is within ±5% of
                         RC_BITRATE
refresh_vbr_pan_320x240  pan_320x240, 8 frames, VBR at the same rate with
                         GOP.REFRESH_ENABLE. The CPB does not underflow, and every
                         macroblock of the refresh column of each P picture is intra
rate_change_queued       pan_320x240, 6 frames with four jobs queued ahead: CBR, then VBR
                         with MB_QP_BOUND 4 from frame 2, 120 kbit/s and REFRESH_ENABLE
                         from frame 3, QP_MIN 20 and QP_MAX 36 from frame 4, fixed QP at
                         frame 5. The CPB check starts again with each new rate
                         configuration
======================== ======================================================================

The CPB check follows the leaky bucket of the encoder specification, section
9.4: ``F`` times the encoder buffer level after picture ``k`` is the sum of
``F`` times the access unit sizes with filler, less ``(k + 1) R``, and must
stay within 0 and ``F B``. In VBR the level does not go below 0.

3.9 Known failures
------------------

``dv/top/known_failures.tsv`` lists the top-level cases that are expected to
fail, each with its reason. The harness reports a listed case that fails as
KNOWN and does not fail the run, and reports a listed case that passes so
that its line can be removed. A line whose name ends in ``@`` and a seed
(``far_off_edges@2``) applies at that seed only. ``make
test-top-cases-model`` reads the same list, reports a listed case that fails
on the model as KNOWN, and notes a listed case that passes on the model,
because the list is kept for the design run. A case that fails on the model
itself is listed a second time as ``model/NAME``, which the model runs of
``make test-top-cases-model`` and ``make test-top-rc-long`` look up first.

4. Coverage
===========

4.1 Measurement
---------------

Every testbench of ``make test`` is built with line and user coverage, so
``make coverage`` runs the tests of ``make test`` once and merges their
databases. Verilator 5.052 has no option of its own for branches. Its line
coverage also records both arms of every ``if`` and of every conditional
operator as branch points, and these give the branch figure. Case items are
counted as lines. Points of one source line are merged over instances,
parameter sets and testbenches.

Every run writes a database of its own, so the tests can run in parallel.
Each make run keeps its databases in a folder of its own under
``build/coverage/runs``, and ``make coverage`` merges those of its own run
and removes the folders of earlier runs. The report is written to
``build/coverage/report.txt`` and an annotated copy of the sources to
``build/coverage/annotated``. The target fails when the line or the branch
figure of ``rtl/`` is below 90%, when a cover point was never hit, when a
checker of section 4.3 has no cover point in the databases or a checker with
cover points is missing from that section, when a test fails, or when a
database or a report section is missing.

4.2 Exclusions
--------------

Only files under ``rtl/`` are counted. The exclusions of
``dv/coverage/exclusions.tsv`` are given in the following table. No line or
branch inside a counted file is excluded.

======================= ======================================================
Files                   Reason
======================= ======================================================
``rtl/*/pav_*_chk.sv``  bound assertion checkers, simulation only
``rtl/lib/sram_models`` behavioural models of the SRAM macros, which the
                        netlist holds as hard macros
``dv/``                 testbenches, harnesses and reference models
======================= ======================================================

4.3 Cover points
----------------

Cover points are written as cover properties or covergroups in the bound
checkers, for the unit test cases of section 2 that a line or branch does not
show. They are listed in the following table. Every one must be hit.

======================== =====================================================
Checker                  Cover points
======================== =====================================================
``pav_ctrl_chk``         job queue full, access refused, status queue full,
                         job waiting for a status entry, abort, reset during a
                         frame, access in the first cycle after reset, integer
                         search waiting on the row above
``pav_axi_chk``          16 reads outstanding, read beat while several IDs are
                         reading, AR and W back-pressure, error, abort and
                         reset with reads outstanding
``pav_fifo_chk``         push into a full FIFO, push and pop while full, clear
                         while filled
``pav_clk_gate_chk``     reset with the gate closed
``pav_wcache_chk``       both orders of grant between the motion compensation
                         and fractional search ports
``pav_intra_chk``        each picture edge class, each 16x16 mode, each chroma
                         mode
``pav_intra4_chk``       each chosen 4x4 mode, chosen mode equal to, below and
                         above its predicted mode, a block with no neighbours,
                         with the top only, with the left only, with all four,
                         with the top but no top-right samples, and block 5
                         of a refresh-column macroblock below an unrefreshed
                         one
``pav_ec_cabac_chk``     outstanding run over 64 bits, carry, run cut into
                         several pieces, command queue full, partial chunk
``pav_ec_cabac_bin_chk`` bin output stalled, I_PCM restart of the coder, long
                         Exp-Golomb escape, descriptor queue full
``pav_tq_chk``           each 4x4 mode in the transform's closed loop, a block
                         without left samples, without top samples, with the
                         left only, and modes 3 and 7 with and without
                         top-right samples
``pav_rc_chk``           IDR raise, filler cap, window cap, skip rule, access
                         unit size waiting for the frame start
                         multiplications, a macroblock lifted to QP 51, forced
                         macroblocks in an IDR picture, in a P picture and in
                         the refresh column
======================== =====================================================

The cases of the integer and fractional search, mode decision, motion
compensation and deblocking tests, and those of the transform outside its
intra 4x4 loop, have no cover points yet.

4.4 Results
-----------

The figures of the last run of ``make coverage`` are given in the following
table. It ran every test of ``make test``, merged 207 databases and passed.

======== ======= ======= ======== ========= ======= =========
Unit     Lines   Hit     Line %   Branches  Hit     Branch %
======== ======= ======= ======== ========= ======= =========
axi      48      48      100.0    54        51      94.4
ctrl     235     234     99.6     54        53      98.1
dbk      348     346     99.4     178       174     97.8
ec       2490    2464    99.0     610       599     98.2
fme      179     174     97.2     124       123     99.2
ime      378     363     96.0     248       246     99.2
intra    387     380     98.2     266       256     96.2
lib      12      12      100.0    32        30      93.8
mc       210     209     99.5     68        66      97.1
md       243     239     98.4     150       150     100.0
rc       228     225     98.7     178       176     98.9
tq       1022    1010    98.8     478       466     97.5
wcache   347     347     100.0    256       252     98.4
total    6127    6051    98.8     2696      2642    98.0
======== ======= ======= ======== ========= ======= =========

The total is 98.8% of lines and 98.0% of branches, against the 90% of the
requirements, and all 58 cover points of the ten checkers of section 4.3
were hit. Verilator places its line points on the statements of procedural
blocks, so continuous assignments add no lines, while their conditional
operators count as branches. The largest uncovered regions of each unit are
listed in the report. The run took 22 minutes 25 seconds with ``make -j4
coverage`` on a shared machine under load, with the compiler cache filled by
an earlier run.

5. Formal proofs
================

5.1 Proofs
----------

``make formal`` runs every SymbiYosys file of ``dv/formal`` with the yices
solver (``ctrl_abort`` with PDR), at small parameter sizes, for the
properties that simulation misses most easily. The proof of a property set binds a property module into the
design module. Its properties are immediate assertions or clocked assertions
of one expression, as the proof flow takes them. The proofs are given in the
following table.

============= ================ ===================== ======================================
Proof         Module           Sizes                 Properties
============= ================ ===================== ======================================
fifo          ``pav_fifo``     3 bits, depth 3 and 4 level and flags, empty after reset and
                                                     clear, a chosen entry leaves after
                                                     exactly the entries pushed before it
                                                     and with its own data
clk_gate      ``pav_clk_gate`` latch model           every clock edge in reset reaches the
                                                     units, an edge passes exactly when the
                                                     gate was open, no pulse outside the
                                                     high phase of the clock
ctrl_queues   ``pav_ctrl``     352 width, ±32 range, no overflow or underflow of either
                               64-bit bus, queues of queue, status entries and reservations
                               4 entries             within the queue, a job leaves the
                                                     queue and its frame starts only with a
                                                     status entry reserved, one job open at
                                                     a time and closed by its own status
                                                     entry
axi_rd_route  ``pav_axi_rd``   16-bit data, 4        a routed beat goes to the client of
                               clients, 16 slots     its ID with its data, at most 16
                                                     bursts outstanding, grants onto free
                                                     slots
axi_rd_order  ``pav_axi_rd``   as above              a chosen burst is answered after the
                                                     earlier bursts of its ID, its beats
                                                     carry its address to the error report
                                                     and reach the client unless an abort
                                                     dropped it
ctrl_abort    ``pav_ctrl``     as ctrl_queues        no stage starts in the cycle of a
                                                     frame abort or in the 11 cycles after
                                                     it
============= ================ ===================== ======================================

The environment of each proof is assumed as follows. Reset is asserted in
the first cycle. For the read routing, a beat arrives only for a burst of its
ID that was issued and has not ended, and every beat is taken outside reset,
as the engine does. The other inputs of the registers unit (APB, stage
handshakes, error port, ring and rate control) are free in every cycle. The
clock gate proof lets every input change in every solver step and samples
them as the flip-flops behind the gate do.

5.2 Simulation
--------------

Each proved property is also written as a concurrent assertion in a bound
checker, which the unit tests, the top-level tests and the four-state runs
read. The checkers are listed in the following table.

================ ===================================== =======================
Proof            Checker                               Runs in
================ ===================================== =======================
fifo             ``rtl/lib/pav_fifo_chk.sv``, against  test-lib, test-top
                 a reference queue
clk_gate         ``rtl/lib/pav_clk_gate_chk.sv``,      test-lib, test-top
                 counting gated edges
ctrl_queues      ``rtl/ctrl/pav_ctrl_chk.sv``          test-ctrl
axi_rd_route,    ``rtl/axi/pav_axi_rd_chk.sv``, with   test-axi, test-top
axi_rd_order     a queue of bursts per ID, and the
                 limit in ``rtl/axi/pav_axi_chk.sv``
================ ===================================== =======================

5.3 Results
-----------

The results of the last run of ``make formal`` are given in the following
table. An unbounded proof holds in every reachable state (k-induction, with
the depth of its induction step). A bounded proof holds in every trace of up
to the given number of cycles from reset and says nothing beyond it. The
times are wall-clock times on a shared machine under load.

================ ========= ======= ======== ========
Proof            Kind      Depth   Result   Time (s)
================ ========= ======= ======== ========
fifo_depth3      unbounded 8       pass     3
fifo_depth4      unbounded 8       pass     3
clk_gate         unbounded 6       pass     2
ctrl_queues      unbounded 4       pass     214
ctrl_abort       unbounded PDR     pass     12
axi_rd_route     bounded   18      pass     517
axi_rd_order     bounded   10      pass     188
================ ========= ======= ======== ========

The whole target took 15 min 28 s, before ctrl_abort was added. The
ctrl_abort row was measured alone with ``make formal-ctrl_abort``, with the
PDR engine, after k-induction of depth 14 had not closed in 20 minutes. The read routing proofs are bounded,
because the solver time grows steeply with depth (the step from 18 to 19
cycles alone took over 5 minutes). They cover the first 18 and 10 cycles
after reset only, and whether these depths reach a full slot table was not
checked.

5.4 Mutant equivalence
----------------------

A deliberate test bug that survives its unit test is either given a new test
or proved equivalent to the design. Each proof but that of M95 applies the
row of the mutant table to a copy of its file, so the product RTL is never
changed. A miter proof (SymbiYosys, k-induction) instantiates the module
holding the line and its mutant copy with shared inputs. A partitioned proof
(EQY) matches the two designs by name and proves every partition by
k-induction. A value that the mutant reads past the end of a vector stays x
while the designs are prepared, whose optimizations keep undefined values,
and is then made a free value, so the proof holds for every value that
synthesis could give it. The script of M95 checks that the row changes only
the value of a raw element of length 0 and proves a copy of the element path
in which such values are free. ``make mutants`` counts a row of ``dv/mutants/proofs.tsv`` as
equivalent only when its target passes.

The proofs are given in the following table. The depth is that of the
induction step.

====== ========== ======================== ============== ========================
Row    Target     Module                   Kind           Assumptions
====== ========== ======================== ============== ========================
M04    prove-m04  ``pav_axi_rd``           miter, 4       reset in the first
                                                          cycle, one power-up
                                                          state but for the read
                                                          data register
M15    prove-m15  ``pav_md_decide``        EQY, 4         none
M30    prove-m30  ``pav_tq_record``        miter, 24      reset in the first
                                                          cycle, no macroblock
                                                          between a reset and
                                                          the first frame start,
                                                          at most 24 I_PCM
                                                          source rows, each in
                                                          order, one power-up
                                                          state
M35    prove-m35  ``median`` of            miter, no      none
                  ``pav_fme_pkg``          state
M37    prove-m37  ``pav_fme_select``       EQY, 4         none
M47    prove-m47  ``pav_ec_cabac_arith``   miter, 8       reset in the first
                                                          cycle, BIN_START
                                                          outside a
                                                          trial ahead of every
                                                          coded bin outside a
                                                          trial after a reset or
                                                          clear, BIN_TRIAL marked
                                                          as a trial, bin kinds
                                                          of the enumeration
M71    prove-m71  ``pav_intra4``           EQY, 4         none
M78    prove-m78  ``pav_tq_modes``         EQY, 4         line buffer on the unit
                                                          clock
M81    prove-m81  ``pav_md_cost`` with a   miter, 8       resets of 16 cycles or
                  model of the decision                   more, no stage start in
                  sequence                                reset or within 11
                                                          cycles of an abort, one
                                                          power-up state
M83    prove-m83  ``pav_rc_mb``            EQY, 4         none
M89    prove-m89  ``pav_rc_frame``         EQY, 4         none
M95    prove-m95  element path of          miter, 3       reset in the first
                  ``pav_ec``                              cycle, one power-up
                                                          state but for the
                                                          changed values
M102   prove-m102 ``pav_tq_quant``         EQY, 4         none
M248   prove-m248 ``pav_ec_pack``          EQY, 4         none
====== ========== ======================== ============== ========================

The EQY proofs of M71, M78 and M102 map memories and ROMs to flip-flops and
logic on both sides, and the proof of M15 reads the unchanged cost stage of
mode decision as a black box. The proof of M37 merges the row counter into the
partition that loads the row sums, so that the induction sees the counter's
range, and the proof of M71 reads the unchanged mode and reconstruction
stages of the intra 4x4 search as black boxes, whose inputs are compared and
whose outputs are shared. The miter of M81 runs each copy of the costs with
its own model of how ``pav_md_decide`` starts, waits for and reads them, and
the miter of M95 shows that the element path ignores the value of a raw
element of length 0, while its script checks that the row changes only such
a value and that nothing else reads the changed element. Both miters fail
when their assumption is weakened (an abort gap of one cycle, a free value
of raw elements of length 8).

The miter of M04 compares every output of the read engine in every cycle but
the read data, which the fault also loads while no beat is taken. The read
data is compared in every cycle after a taken beat, the only cycles in which
the beat valid output can be set, and the script checks on the RTL text that
the read data reaches only the read clients, each of which samples it only
under its valid. The miter of M47 leaves the trial input and the I_PCM limit
free and compares the verdict outputs and the trial state as well. Its bin
order assumption is that of the binarizer, which sends the slice start
outside a trial before any coded bin outside a trial, and is not itself
proved. A trial start counted as the slice start lets the fault reach a
write, so that assumption is needed.

In ``make mutants`` a row with a proof runs its proof first and its test only
when the proof does not pass. M24 is killed by the mode scoring case of
``make test-intra``. M50 reads a bit past the end of a vector, which
Verilator reads as 0, and is killed by its further test in
``dv/mutants/further.tsv``, the four-state run ``make test-4state-ec-cabac``
with the coder in two states from drawn values, which draws that bit as
well.

Each proof target was also run on a copy of the table whose row puts a
fault that is not equivalent on a line of the module the proof covers, and
each of these runs failed. For M95 the script's text check stops such a row,
so its miter was also run with the value of raw elements of length 8 left
free, and failed. Two partitioned proofs (M71 and M102) first passed
their faults, because the sat strategy of EQY, which then ran ahead of
SymbiYosys, finds no trace longer than one step, so every partition is now
proved by SymbiYosys alone. The miter scripts report a run in any mode but
``prove`` as a failure. The fault run against the M81 miter failed only in
its induction step, because the base case of depth 8 does not leave the
reset of 16 cycles, and a bounded run of depth 40 reaches its counterexample
at step 22. The model of the decision sequence in the M81 miter and the copy
of the element path in the M95 miter are written by hand, and nothing checks
them against ``pav_md_decide`` and ``pav_ec``.
