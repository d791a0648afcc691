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
wall time for the design step, measured before its CABAC case was added).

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
`make test-top-encode`, two measurements and the CABAC rate control cases of
the group `rc`) pass on the design.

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
| Entropy coder (CAVLC and CABAC), headers, ring writer | built | `make test-ec` |
| CABAC arithmetic coder and context store | built, in the entropy coder | `make test-ec-cabac` |
| CABAC binarizer | built, in the entropy coder | `make test-ec-cabac-bin` |
| Rate control | fixed QP, CBR and VBR frame QP, macroblock QP, filler, column refresh, the QP 51 lift and forced flag of the frame bit limit | `make test-rc`, `make test-top-rate` |
| Whole encoder, I and P pictures, CAVLC and CABAC, intra 4x4 | built | `make test-top-encode`, `make test-top-streams` |
| Frame bit limit of rate control (QP lift and forced modes) | built in rate control, with `Hd` from the entropy coder; forced intra macroblocks without the transform's zero levels and mb_qp_delta 0 (known issues) | `make test-rc`, `make test-ec`, `make test-top-rc-group` |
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
| Search, intra and transform enables on a static scene | 20% of cycles each | integer search 18.7%, fractional search 0.0%, intra search 0.8%, transform 19.6% | `make test-top-measure` |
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
| Worst setup slack per unit at 96 MHz | 0 ns or more | every unit meets it in its last run, the smallest margins are 0.006 ns (intra search after the column refresh rule), 0.01 ns (the transform with intra 4x4, the CABAC bound and the luma DC change), 0.03 ns (integer search and mode decision after the column refresh changes, and the CABAC coder on its own), 0.05 ns for the entropy coder with both CABAC modules (its latest path runs in the ring writer), 0.20 ns for rate control, the other units not repeated on the merged tree | `make synth`, `make synth-wcache`, `make synth-ime`, `make synth-fme`, `make synth-intra`, `make synth-md`, `make synth-tq`, `make synth-ec`, `make synth-ec-cabac`, `make synth-rc` |
| Line and branch coverage of `rtl/` | 90% | 98.8% of lines (6,051 of 6,127), 98.0% of branches (2,642 of 2,696), all 58 cover points of the ten checkers of the test plan hit, over 207 databases of every test of `make test` | `make coverage` |
| One-second CBR windows from picture 10 on, design, 320x240 pan at 170 kbit/s and 10 pictures per second | ±5% | +4.69% worst, bit for bit with the model, no CPB overflow or underflow | `make test-top-rate` |
| One-second CBR windows from picture 10 on, design, CABAC, 128x96 pan at 100 kbit/s and 10 pictures per second | ±5% | +3.34% worst, bit for bit with the model, no CPB overflow or underflow | `make test-top-rc-group` |
| One-second CBR windows after the first ten pictures, model, 320x240 pan at 500 kbit/s | ±5% | -3.12% worst (CAVLC), -3.12% (CABAC), no macroblock forced, no CPB overflow or underflow | `make test-model-rate` |
| Formal proofs | every proof passes | 7 of 7 pass, 5 unbounded (k-induction or PDR) and 2 bounded (depths in the test plan) | `make formal` |
| Wall time of `make check` from a clean clone, 8 cores | 10 minutes | not measured since coverage joined `make check` and the builds were shared; before, 23 min 32 s for `.ci/run` without coverage, so the aim was missed. `make -j4 coverage`, which runs every test of `make test`, took 22 min 25 s on the shared machine under load with a filled compiler cache, most of it in the sequence group of the top level (14 min) | `.ci/run`, `make coverage` |

## Known issues

Each line gives an open point and its reason.

1. The frame bit limit of rate control (`doc/encoder.rst` section 9.5) is
   built in rate control, with `Hd` from the entropy coder. `make test-rc`
   compares the QP 51 lift and the forced flag with the model's arithmetic,
   and the cases `rc_vbr_peak_128x96`, `rc_vbr_peak_320x240` and
   `rc_cbr_detail_after_static_320x240` (section 3.7 of the test plan), in
   which the model lifts the macroblock QP, are bit-exact with the model.
   Mode decision codes a forced macroblock of a P picture outside the
   refresh column as P_Skip, and a forced macroblock of an IDR picture or
   of the refresh column as intra 16x16 without levels. The five
   forced-mode cases of the group `rc` (`rc_forced_cbr_quiet_128x96`,
   `rc_forced_vbr_quiet_128x96`, `rc_forced_cbr_quiet_176x144`,
   `rc_forced_vbr_quiet_176x144` and `rc_forced_cbr_cut_128x96`), which
   force macroblocks in IDR and P pictures under CAVLC and CABAC, are
   bit-exact with the model. `make test-top-rc-long` is not part of `make check` because its design
   step takes 14 to 34 minutes on a shared machine.
2. Under CABAC, CBR and VBR run at the top level in the pans
   `rc_cabac_cbr_pan_128x96`, `rc_cabac_vbr_pan_128x96` and
   `rc_cabac_cbr_pan_320x240`, in which the model forces no macroblock, and
   in the forced-mode cases `rc_forced_vbr_quiet_128x96` and
   `rc_forced_cbr_quiet_176x144` (section 3.7 of the test plan). The bit
   count of the entropy coder equals `bits(k)` of the encoder specification
   (section 9.2) under both entropy modes (`make test-ec`).
3. Under CABAC the I_PCM check uses the bound of `doc/encoder.rst` section
   7.5, six bits for every context-coded bin. At QP 26 it makes 529 of the
   920 IDR macroblocks of rotate_640x360 I_PCM (`cabac_rotate_640x360` of
   `make test-top-streams`), so CABAC IDR pictures are larger than CAVLC
   ones at mid QP. The bound is what the specification prescribes, and a
   tighter one needs the context states, which the transform does not have.
4. A decoder that starts at a P picture recovers from the end of the first
   complete refresh sweep (refresh columns 0 to W - 1) that begins at or
   after its start picture, so up to 2W - 1 P pictures after the start, not
   within one refresh period (`doc/encoder.rst` section 9.6). The recovery
   cases of section 3.7 of `doc/test_plan.rst` start in mid-sweep and at
   sweep starts, at 8 and 11 columns, under CAVLC and CABAC, and pass on the
   model and the design. The fallback of a forced macroblock left of the
   refresh column (forced intra when its skip vector passes the limit) is
   built in mode decision but checked by `make test-md` alone, because rate
   control forces no macroblock yet (issue 1). The rate budget of the model
   in this tree still reserves 8 bits, not 96, for such a macroblock.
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
8. The reserve `a(k)` of `doc/encoder.rst` section 9.5 covers the last
   macroblock of a picture and, with column refresh, the columns up to the
   refresh column, and a forced intra macroblock is specified with
   mb_qp_delta 0. The model stops with an error when a forced macroblock
   counts more than its reserve (section 9.2 counts). `make test-model` and
   `make test-model-ffmpeg-cabac`, with 144 forced macroblocks under CABAC,
   pass this check. The model still codes a forced intra macroblock at its
   rate control QP, so under CABAC one with an mb_qp_delta outside -2..3 in
   an IDR picture (outside -1..2 in a P picture) can count more than 96 bits
   and stop the model. No model test reaches this.
9. CBR holds the one-second band by the picture targets, the frame and
   macroblock QP and filler, and forces macroblocks only against CPB
   underflow (`doc/encoder.rst` sections 9.4 and 9.5). At a scene cut the
   band is exceeded for up to one second: +40.25% for a detailed scene after
   a static one at 320x240 and 300 kbit/s (`make test-model-rate`, a case
   that checks the CPB only).
10. An aborted frame is counted by rate control when the abort comes after
    the frame's access unit size has reached it, and the model is not run on
    such a case. No top-level case aborts a CBR or VBR frame.
11. The setup margins at 96 MHz are small: 0.006 ns for the intra search,
    0.01 ns for the transform (whose latest path runs through the CABAC
    length report), 0.03 ns for the integer search, mode decision and the
    CABAC coder on its own, 0.05 ns for the entropy coder (`make synth-ime`,
    `make synth-md`, `make synth-intra`, `make synth-ec`,
    `make synth-ec-cabac`). `make synth` as a whole has not been
    repeated on the merged tree; each unit was synthesized on its own after
    its last change (`tools/README.rst`).
12. The synthesis warning check of `make synth` waives constant register
    bits in several units, listed with their reasons in
    `tools/synth_waivers.tsv`. Most are pipeline bits that the arithmetic or
    the port fixes, 109 of them in the transform.
14. A forced intra macroblock is not searched by the fractional search, which
    writes zero vectors with the largest cost into its entry. Mode decision
    chooses intra 16x16 for it by its forced-intra input. The refresh column
    runs at the top level in VBR (`make test-top-rate`) and at fixed QP
    (`rc_refresh_128x96` and the recovery cases of the group `rc` of
    `make test-top-streams`).
15. Source fidelity is checked on the design's reconstruction only in
    pictures where no edge is filtered, because the strong filter can move a
    sample by more than the quantization bounds. The model's pictures before
    deblocking are checked in every frame instead.
16. The two AXI read routing proofs of `make formal` are bounded (depths 18
    and 10), because the solver time grows steeply with depth, and
    `ctrl_abort` is proved by PDR.
17. Deliberate test bugs M30, M35, M37, M47, M71, M78, M81, M83, M89, M95
    and M102 of `dv/mutants/table.tsv` survive their unit tests and are
    proved equivalent to the design by the make targets listed with their
    methods and assumptions in `dv/mutants/proofs.tsv` (`make prove-m37` and
    the like). M81 is equivalent only under the abort gap of pipeline control
    that the proof `ctrl_abort` of `make formal` shows, and its proof takes
    the decision stage's use of the costs from a model of that stage. M95 is
    proved on the entropy coder's element path, which the proof checks is the
    only reader of the changed element. None of these rows stays in
    `dv/mutants/known.tsv`.
18. Deliberate test bug M24 of `dv/mutants/table.tsv` survived `make
    test-intra`, because the intra search waits for the longer 4x4 search,
    and the test now also drives the mode scoring on its own, which kills
    it. M50 survives `make test-ec-cabac`, which reads a bit past the end of
    a vector as 0, and is killed by the four-state run
    `make test-4state-ec-cabac` that `dv/mutants/further.tsv` names for it,
    so `make mutants` needs the simulator of `tools/` for that row.
19. The sequence, intra 4x4, CABAC and rate groups of the top level run at
    seed 1 only.
20. Place and route, equivalence checks of netlists and netlist simulation
    are not set up.
21. The entropy coder's coefficient store uses two-port macros at 38% of
    their depth, because the RAM wrapper does not tile below 256 words.
