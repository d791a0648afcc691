# Purchase-AVC

Purchase-AVC is an H.264 Main profile video encoder IP in SystemVerilog. It
reads 8-bit NV12 pictures over a 128-bit AXI4 manager, codes I and P slices
with one reference picture, writes the reconstructed picture back and appends
the Annex B byte stream to a ring buffer in memory. Software drives it through
an APB4 register port and one level interrupt. The whole block runs on one
96 MHz clock with one synchronous reset. The reference flow targets IHP
SG13G2.

## Block diagram

```
            APB4                                      AXI4 manager (128 or 64 bit)
              |                                                  ^
      +-------v--------+   stage starts    +---------------------+-----------------+
      | registers, job |------------------>|             AXI engine                |
      | and pipeline   |   frame config    |  16 reads outstanding, write merging, |
      | control        |<--- irq           |  first-error capture                  |
      +-------+--------+                   +----^-----------^-----------^----------+
              |                                 |           |           |
              |            +--------------------+---+       |           |
              |            |  search window cache   |       |           |
              |            |  source fetch, window  |       |           |
              |            |  ring, decimated window|       |           |
              |            +--+--------+---------+--+       |           |
              |               |        |         |          |           |
   S1         v          S2   v        |    S3   v          |    S4     |
 +----------------+   +----------------+   +-------------------+   +-------------------+
 | integer motion |-->| fractional ME  |-->| mode decision     |-->| deblocking and    |
 | estimation     |   | intra search   |   | motion comp.      |   | reconstruction    |
 | (skip check)   |   |                |   | transform, quant. |   | writer            |
 +----------------+   +----------------+   | reconstruction    |   +-------------------+
         ^                                 +---------+---------+   | entropy coder,    |
         |  macroblock QP                            |  syntax     | headers, ring     |
 +-------+--------+                                  +------------>| writer            |
 | rate control   |<-------------------- bits per macroblock -----+-------------------+
 +----------------+
```

The four stages work on different macroblocks at once and hand over through
two-entry buffers. Every unit gates its own clock while it has no work. The
microarchitecture is described in the design documents under `doc/`.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, registers, job and status queues, memory formats, ring, errors, reset, concurrent requests |
| `doc/encoder.rst` | every rule that fixes the bitstream, for the bit-exact reference model |
| `doc/design_review.rst` | review findings with their fixes and the tests that cover them |
| `sw/pav_regs.h` | register offsets and fields for software |
| `tools/README.rst` | the tool set, its versions and which tool runs each step |
| `doc/test_plan.rst` | unit and top-level cases, measurements, coverage and proofs |
| `dv/model/README.rst` | the bit-exact reference model |

## Running the checks

The test command is

```
make check
```

which runs `lint` (Verilator `-Wall` and slang on the default, smallest,
largest and 64-bit builds), `test` (the unit and top-level tests listed in
`UNIT_TESTS` of the Makefile, on fixed seeds, with random initial state and
assertions on), `elab` (the synthesis tool's elaboration with no latch, loop,
undriven or multiply driven net), `coverage` (line, branch and cover point
coverage of the runs of `make test`), `mutants` (deliberate one-line faults
that the unit tests must catch, listed in `dv/mutants/table.tsv`) and
`formal`. `.ci/run`
installs the Debian packages it needs (a C++ compiler, ccache, Python with
NumPy, ffmpeg) and calls `make check` with one job per core, `--keep-going`
and `--output-sync=target`, so every part runs and the log names each one
that failed. Verilator, slang, Yosys and
SymbiYosys come with the machine. The commands of the synthesis tool, the
router, the simulator and the equivalence checker are kept in `tools/`.

The top-level tests of `make test` are `test-top` (registers, queues,
interrupt, resets and races), `test-top-encode` (short encodes against the
model at the default and the 64-bit bus build, with two short CABAC
sequences), `test-top-streams` (the sequence, corner, robustness, intra 4x4,
CABAC and short rate control cases of `doc/test_plan.rst`, the corner and
robustness cases at a second seed),
`test-top-cases-model` (the same cases on the model alone), `test-top-rate`
(CBR and column refresh against the model, with the CPB and one-second window
checks) and `test-top-measure` (the figures of the requirements). Their sequences are
generated into `build/cases` by the scripts in `dv/tests/cases`. Top-level
tests that are expected to fail are listed with their reasons in
`dv/top/known_failures.tsv`. The harness reports a listed test that fails as
KNOWN without failing the run, reports a listed test that passes so that its
line can be removed, and fails on any other failure. The model tests keep
their expected failures in `dv/model/known_failures.tsv` and treat them the
same way.

Testbenches compile through ccache, with the cache in `build/ccache`. Every
testbench is built once, with coverage, and that build serves `make test`,
`make coverage` and the mutant copies. A mutant copy compiles through the
cache of the tree that made it, so it recompiles only the generated files
that its fault changed, and each mutant row runs after its unit test has
passed. The control and encoding groups of the top level run on the two
builds of the sequence cases (default and 64-bit bus), which hold every test
of the harness. The transform and deblocking
testbenches are built with `--unroll-count 4`, because Verilator otherwise
unrolls their checking loops into 12 MB and 7 MB of C++.

`make formal` runs the SymbiYosys proofs of `dv/formal` and fails unless
every proof passes. `make coverage` runs `make test`, whose runs each write a
database of their own with Verilator's line and user coverage (Verilator
counts both arms of every `if` and `?:` as branch points), merges the
databases and reports line and branch coverage of `rtl/` per unit and the
cover points of the bound checkers. It fails below 90% of lines or branches,
on a cover point that was never hit, on a checker of the test plan's cover
point table without cover points in the databases or a checker with cover
points missing from that table, and on a missing database or report section.
Both are described in sections 4 and 5 of the test plan.

A further target is not part of `make check`, because of its run time:

```
make test-top-rc-long
```

It runs the CBR and VBR cases of 60 pictures at 320x240 of section 3.7 of
the test plan, on the model and then on the design (about 14 minutes of
wall time for the design step).

## Status

Every unit is written as final RTL and runs in the top level. The encoder
codes I and P pictures end to end with CAVLC and with CABAC, with intra
16x16, intra 4x4, I_PCM and the P macroblock types of the encoder
specification. `make test-top-encode` and
`make test-top-streams` require the stream and the reconstruction of every
case to equal the reference model's bit for bit, ffmpeg to decode every
stream without a message, the decoded pictures to equal the design's
reconstruction, no memory access outside the allocated buffers and no coded
vector outside the configured range. The cases cover 352x288, 640x360,
250x134 and 302x170 (cropping), a 1920x1080 pair, ffmpeg test sources and
NumPy sub-sample pans and rotations, QP 0 and 51, I_PCM fallback (also with a
lowered limit), vectors far off every picture edge, ring wrap and ring-full
stall, SLVERR on reads and writes in mid-frame and on the last writes of a
frame, reset in mid-frame, configuration changes with jobs queued, equal
streams at 0 and 60 cycles of read latency with back-pressure, an
early-skip macroblock followed by an intra one, a colour change at equal luma
and one-sample stripes under a half-sample skip vector. The two skip cases
fail unless the model's early-skip macroblocks include rejections on Cb
alone, Cr alone and both, and at a half-sample vector after an integer skip
SAD that passed. The corner and robustness cases run at seeds 1 and 2, which
differ in memory latency and back-pressure, initial state and the timing of
register accesses and polls. `make test-top-seeds` runs any case at further
seeds.
The CABAC cases (the group `cabac` of `make test-top-streams`, two cases of
`make test-top-encode` and two measurements) pass on the design.

Because the model, the design and ffmpeg can agree on a reconstruction that a
rule of the specification has made wrong, reconstructions are also held to
the source. The bounds follow from the quantization arithmetic of the
standard (section 2 of `doc/test_plan.rst`) and apply wherever no edge is
filtered. `make test-model` checks that the intra 16x16 luma DC, chroma DC
and 4x4 paths have unit gain. `make test-model-ffmpeg` holds the picture
before deblocking of every frame of its cases to the bounds, and codes six
sequences of `dv/tests/cases` at QP 0 (CAVLC and CABAC) and QP 26 (loop
filter off) against them. `make test-top-cases-model` holds the model's
picture before deblocking to them in every frame of every top-level case,
and the top-level harness holds the design's reconstruction to them in every
picture where no edge is filtered, with new cases at QP 0 (`qp0_testsrc`)
and with the loop filter off (`unfiltered_testsrc`, `unfiltered_pan_crop`).

Intra 4x4 macroblocks (I_NxN) are coded in I and P pictures. The intra
search chooses the sixteen modes and `J_I4` in S2, mode decision weighs
`J_I4` against the other types, and the transform repeats the prediction
block by block from the final reconstruction, nine cycles per block. The
transform keeps the final modes of the row above in a line buffer of its own,
from which it forms the prediction-mode syntax and which the intra search
reads for its own predicted modes. The top-level harness runs the model with
its intra 4x4 search, so every top-level comparison includes I_NxN. The
harness's own CAVLC parser derives the mode of every 4x4 block from the
coded flag and remainder, and the intra 4x4 cases (directional textures of
every mode, stripes, glyphs, 208 and 184 samples wide, I_NxN beside inter
macroblocks in P pictures, QP 6) must hit every cover point of the mode
prediction and of the sample availability at the picture edges in the
design's own stream.

The following table gives the state of each part.

| Part | State | Own test |
|---|---|---|
| Registers, job and status queues, interrupt, pipeline control | built | `make test-ctrl`, `make test-top` |
| AXI engine | built | `make test-axi` |
| Search window cache | built | `make test-wcache` |
| Integer motion estimation | built | `make test-ime` |
| Fractional motion estimation | full form, 49 quarter-sample candidates per partition | `make test-fme` |
| Intra search | 16x16, chroma and 4x4 modes | `make test-intra` |
| Mode decision | built, with the forced-intra and forced-skip inputs | `make test-md` |
| Motion compensation | built | `make test-mc` |
| Transform, quantization, reconstruction | built with the CAVLC length, the CABAC bound, the I_PCM re-coding and the intra 4x4 loop | `make test-tq` |
| Deblocking and reconstruction writer | built | `make test-dbk` |
| Entropy coder (CAVLC and CABAC), headers, ring writer | built, CABAC bit counts for rate control open (known issues) | `make test-ec` |
| CABAC arithmetic coder and context store | built, in the entropy coder | `make test-ec-cabac` |
| CABAC binarizer | built, in the entropy coder | `make test-ec-cabac-bin` |
| Rate control | fixed QP, CBR and VBR frame QP, macroblock QP, filler, column refresh; without the forced modes of the frame bit limit | `make test-rc`, `make test-top-rate` |
| Whole encoder, I and P pictures, CAVLC and CABAC, intra 4x4 | built | `make test-top-encode`, `make test-top-streams` |
| Frame bit limit of rate control (QP lift and forced modes) | specified and modelled, not built | none |
| Reference model (I and P, CAVLC and CABAC) | built | `make test-model`, `make test-model-ffmpeg`, `make test-model-ffmpeg-cabac`, `make test-model-rate` |

## Measured results

Each figure below names the make target that measured it. The cycle figures
of the units are worst cases per macroblock from the unit testbenches, at the
port latencies given there. The top-level figures are averages over the P
frames of the sequences given in `doc/test_plan.rst`. The synthesis figures
are for the IHP SG13G2 slow corner (1.08 V, 125 C) at 96 MHz and are listed
per unit in `tools/README.rst`.

| Measure | Target | Result | Make target |
|---|---|---|---|
| Cycles per macroblock, P frames of 640x360 at 60-cycle latency | 360 | 338.9 cycles | `make test-top-measure` |
| Reference reads per macroblock at ±64x±32, AR channel, 640x360 | 2,304 bytes | 1,986.8 bytes | `make test-top-measure` |
| Entropy stage under CABAC, P frames of 640x360 at 60-cycle latency | 360 cycles per macroblock | 45.2 cycles from start to done | `make test-top-measure` |
| Search, intra and transform enables on a static scene | 20% of cycles each | integer search 18.5%, fractional search 0.0%, intra search 0.8%, transform 46.5% (one missed) | `make test-top-measure` |
| Integer search, S1 | 320 cycles | 188 cycles at 1 to 2 cycle window latency, 318 at the window cache profile under bank contention | `make test-ime` |
| Fractional search, S2 | 340 cycles | 290 cycles at 6-cycle window latency, 331 with port stalls | `make test-fme` |
| Intra search with intra 4x4, S2 | 340 cycles | 306 cycles at 1-cycle ports, 310 at 1 to 2 cycles with 10% stalls, 385 with up to 92% stalls | `make test-intra` |
| Transform and reconstruction, S3 | 340 cycles | 295 (intra 4x4, also with I_PCM re-coding), 214 (intra 16x16), 170 (inter), at QP 0 to 3 | `make test-tq` |
| Motion compensation, S3 | inside 340 cycles | 87 cycles from decision to done | `make test-mc` |
| Deblocking, S4 | 300 cycles | 255 cycles | `make test-dbk` |
| CABAC coder rate without output stalls | one bin per cycle | 20,000 bins in 20,000 cycles | `make test-ec-cabac` |
| CABAC binarizer rate | one bin per cycle | one bin or element per cycle plus 2.6 cycles per macroblock, without stalls | `make test-ec-cabac-bin` |
| Reference reads per macroblock at ±64x±32, unit | 2,304 bytes | 2,112 bytes for full-height columns, 1,792 measured at 1920x144 | `make test-wcache` |
| Window read latency of the integer search port, every reader at full rate | none | 7 cycles median, 11 at the 90th and 19 at the 99th percentile (default build) | `make test-wcache` |
| Worst setup slack per unit at 96 MHz | 0 ns or more | every unit meets it in its last run, the smallest margins are 0.01 ns (mode decision, and the transform with intra 4x4, the CABAC bound and the luma DC change) and 0.04 ns (integer search), 0.10 ns for the intra search after intra 4x4, 0.24 ns for the entropy coder with both CABAC modules, 0.20 ns for rate control, the other units not repeated on the merged tree | `make synth`, `make synth-wcache`, `make synth-ime`, `make synth-fme`, `make synth-intra`, `make synth-md`, `make synth-tq`, `make synth-ec`, `make synth-ec-cabac`, `make synth-rc` |
| Line and branch coverage of `rtl/` | 90% | 98.8% of lines (6,051 of 6,127), 98.0% of branches (2,642 of 2,696), all 58 cover points of the ten checkers of the test plan hit, over 207 databases of every test of `make test` | `make coverage` |
| One-second CBR windows from picture 10 on, design, 320x240 pan at 170 kbit/s and 10 pictures per second | ±5% | +4.69% worst, bit for bit with the model, no CPB overflow or underflow | `make test-top-rate` |
| One-second CBR windows after the first ten pictures, model, 320x240 pan at 500 kbit/s | ±5% | -3.12% worst (CAVLC), -3.12% (CABAC), no macroblock forced, no CPB overflow or underflow | `make test-model-rate` |
| Formal proofs | every proof passes | 7 of 7 pass, 5 unbounded (k-induction or PDR) and 2 bounded (depths in the test plan) | `make formal` |
| Wall time of `make check` from a clean clone, 8 cores | 10 minutes | not measured since coverage joined `make check` and the builds were shared; before, 23 min 32 s for `.ci/run` without coverage, so the aim was missed. `make -j4 coverage`, which runs every test of `make test`, took 22 min 25 s on the shared machine under load with a filled compiler cache, most of it in the sequence group of the top level (14 min) | `.ci/run`, `make coverage` |

## Known issues

Each line gives an open point and its reason.

1. The frame bit limit of rate control (the QP 51 lift and the forced modes
   of `doc/encoder.rst` section 9.5) is specified and modelled in
   `dv/model` but not built in the RTL. It needs the bits ahead of the slice
   data (`Hd`) from the entropy coder and a zero-level path in the transform
   for forced intra macroblocks. Rate control never asserts its forced flag,
   so a picture that would need the limit differs from the model and can
   make the decoder's buffer underflow. The unit test compares the flag with
   0 only. The cases `rc_vbr_peak_128x96`, `rc_vbr_peak_320x240` and
   `rc_cbr_detail_after_static_320x240` (section 3.7 of the test plan) pass
   on the model and differ on the design where the model lifts the
   macroblock QP to 51, and the design's stream of `rc_vbr_peak_320x240`
   underflows the CPB at 8 pictures from picture 41 on. They are listed in
   `dv/top/known_failures.tsv`. `make test-top-rc-long` is not part of
   `make check` because its design step takes about 14 minutes.
2. Under CABAC the bit count that the entropy coder reports to rate control
   is not `bits(k)` of `doc/encoder.rst` section 9.2. The coder forwards an
   ELEM_MB_END mark once every bit written before it has left, so the count
   taken at the mark is of written bits, while `bits(k)` counts
   renormalization shifts. The two differ by the outstanding bits, by the
   first bit of each engine start, which is never written, and by the three
   bits that end a flush. `make test-ec` compares every count with the
   model's and reports the differing CABAC counts as KNOWN (180 counts in
   each of its two runs). CBR and VBR run at the top level under CAVLC only.
3. Under CABAC the I_PCM check uses the bound of `doc/encoder.rst` section
   7.5, six bits for every context-coded bin. At QP 26 it makes 529 of the
   920 IDR macroblocks of rotate_640x360 I_PCM (`cabac_rotate_640x360` of
   `make test-top-streams`), so CABAC IDR pictures are larger than CAVLC
   ones at mid QP. The bound is what the specification prescribes, and a
   tighter one needs the context states, which the transform does not have.
4. Column refresh does not let a decoder that starts at a P picture recover
   within one refresh period (`rc_refresh_recovery_128x96`, listed as a
   known failure of the model as well). The intra macroblocks of the
   refresh column are predicted from the column to their left, which the
   decoder has not refreshed yet, and inter prediction and deblocking carry
   unrefreshed samples back into refreshed columns. The encoder
   specification (section 9.6) sets no rule against either path.
5. The clock enable of the transform misses the 20% target on the static
   scene: 46.5% of cycles (`make test-top-measure`, listed in
   `dv/top/known_failures.tsv` as `measure_static_enables`), while the
   integer search takes 18.5%, the fractional search 0.0% and the intra
   search 0.8%. Every P macroblock of the scene is early-skipped, but the
   transform fetches the six source strips of each macroblock one after
   another and keeps its gate open meanwhile.
6. The window banks grant the integer search port first, and motion
   compensation and the fractional search take turns after it. With every
   reader at full rate (`make test-wcache`), motion compensation and
   fractional search reads wait up to 148 and 144 cycles at the 99th
   percentile in the three builds. The fractional search and motion
   compensation unit tests do not run at that profile. The profile that
   `make test-ime` uses was measured with testbench readers, not with the
   real units, and the integer search takes 318 of its 320 cycles under it.
7. The model's CABAC streams decode with ffmpeg to the model's
   reconstruction (`make test-model-ffmpeg-cabac`) for I slices and
   cabac_init_idc 0, which the specification fixes. The m and n values for
   cabac_init_idc 1 and 2 are checked by `make test-model` and by a
   comparison with a second listing of the standard's tables, not by a
   decoder.
8. Under CABAC the reserve `a(k)` of `doc/encoder.rst` section 9.5, counted
   as in section 7.5, does not bound every forced macroblock. A forced intra
   macroblock with an mb_qp_delta outside -2..3 in an IDR picture (outside
   -1..2 in a P picture) counts more than 96 bits, and a forced P_Skip that
   is the last macroblock counts 16. The rule is kept until rate control is
   revised for CABAC.
9. CBR holds the one-second band by the picture targets, the frame and
   macroblock QP and filler, and forces macroblocks only against CPB
   underflow (`doc/encoder.rst` sections 9.4 and 9.5). At a scene cut the
   band is exceeded for up to one second: +40.25% for a detailed scene after
   a static one at 320x240 and 300 kbit/s (`make test-model-rate`, a case
   that checks the CPB only).
10. An aborted frame is counted by rate control when the abort comes after
    the frame's access unit size has reached it, and the model is not run on
    such a case. No top-level case aborts a CBR or VBR frame.
11. The setup margins at 96 MHz are small: 0.01 ns for mode decision and the
    transform (whose latest path runs through the CABAC length report),
    0.04 ns for the integer search. `make synth` as a whole has not been
    repeated on the merged tree; each unit was synthesized on its own after
    its last change (`tools/README.rst`).
12. The synthesis warning check of `make synth` waives a read past the end
    of an array in the transform and constant register bits in several
    units, listed in `tools/synth_waivers.tsv`. Those of the transform are
    listed as not fixed yet. The constant bits of the window cache, the
    integer search and the fractional search stay waived with their reasons,
    because they are pipeline bits that the arithmetic or the port fixes.
13. The transform has no search-range parameter and asserts no range on the
    decision vectors. Mode decision, motion compensation, the integer search
    and the fractional search assert the configured range.
14. A forced intra macroblock is not searched by the fractional search, which
    writes zero vectors with the largest cost into its entry. Mode decision
    chooses intra 16x16 for it by its forced-intra input. The refresh column
    runs at the top level in VBR (`make test-top-rate`) and at fixed QP
    (`rc_refresh_128x96` of `make test-top-streams`).
15. Source fidelity is checked on the design's reconstruction only in
    pictures where no edge is filtered, because the strong filter can move a
    sample by more than the quantization bounds. The model's pictures before
    deblocking are checked in every frame instead.
16. The two AXI read routing proofs of `make formal` are bounded (depths 18
    and 10), because the solver time grows steeply with depth, and
    `ctrl_abort` is proved by PDR.
17. Deliberate test bugs M30, M35, M47, M83 and M89 of
    `dv/mutants/table.tsv` survive their unit tests and are proved
    equivalent to the design (`make prove-m30`, `prove-m35`, `prove-m47`,
    `prove-m83`, `prove-m89`, listed in `dv/mutants/proofs.tsv`). M37
    survives `make test-fme` and looks equivalent by reading, but its proof
    (`make prove-m37`, PDR on the candidate selection) had not closed when
    this list was written, so it stays in `dv/mutants/known.tsv`. M50
    survives `make test-ec-cabac`: it makes the CABAC coder's leading-zero
    loop read one bit past the end of the range, which two-state simulation
    reads as 0. It is not equivalent once that bit is left free, as
    synthesis may leave it, so only a four-state or gate-level run could
    kill it. It is listed in `dv/mutants/known.tsv` as well. M95 survives
    `make test-ec`: it sets the value of the zero-length raw element that
    flushes the packer at the CABAC slice end, and a raw element leaves only
    as many bytes as its length, so it looks equivalent by reading. No proof
    has been run, and it is listed in `dv/mutants/known.tsv`.
18. Deliberate test bugs M71, M78 and M81 of `dv/mutants/table.tsv` survive
    `make test-intra`, `make test-tq` and `make test-md`. M71 adds a loop
    pass that writes past the source block of the intra 4x4 search, and M78
    writes a fifth left mode that does not exist. Both writes are dropped,
    so both look equivalent, but no proof has been run. M81 keeps the cost
    pipeline of mode decision from clearing on an abort. The early-abort case
    of `make test-md` starts the next macroblock 12 cycles after the abort,
    the earliest the control allows, and M81 survives it (the same case
    kills it at a gap of two cycles). The proof `ctrl_abort` of `make formal`
    covers the 11 quiet cycles after an abort, but no miter of the mode
    decision unit under that gap has been run. All three are listed in
    `dv/mutants/known.tsv`, and both waivers are used.
    M102 of `make test-tq` writes a seventeenth product in the
    transform's quantizer, which simulation drops. A proof for it did not
    finish within ten minutes, and it is listed in `dv/mutants/known.tsv`.
    M24 of `make test-intra` sets the finished flag of the 16x16 and chroma
    scoring at every flush. The intra search writes its result only after the
    longer intra 4x4 search, so the early flag is never seen. It looks
    equivalent under that timing, but no proof has been run, and it is
    listed in `dv/mutants/known.tsv`.
19. The sequence, intra 4x4, CABAC and rate groups of the top level run at
    seed 1 only.
20. Place and route, equivalence checks of netlists and netlist simulation
    are not set up.
21. The entropy coder's coefficient store uses two-port macros at 38% of
    their depth, because the RAM wrapper does not tile below 256 words.
22. The transform has no cover points for its intra 4x4 loop, and
    `make test-tq` counts the same cases from its expected results instead.
