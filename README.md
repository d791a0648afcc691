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
| `pnr/README.rst` | layout settings, power grid, macro placement and sign-off figures |
| `dv/model/README.rst` | the bit-exact reference model |

## Running the checks

The test command is

```
make check
```

which runs `lint` (Verilator `-Wall` and slang on the default, smallest,
largest and 64-bit builds, where any warning fails and the slang classes that
are left out are listed in the Makefile with their reasons), `test` (the unit
and top-level tests listed in
`UNIT_TESTS` of the Makefile, on fixed seeds, with random initial state and
assertions on), `elab` (the synthesis tool's elaboration with no latch, loop,
undriven or multiply driven net), `coverage` (line, branch and cover point
coverage of the runs of `make test`), `mutants` (deliberate one-line faults
listed in `dv/mutants/table.tsv`, each of which its test must catch or a
proof must show equivalent to the design, every row of which runs, with the
count of each outcome printed at the end) and
`formal`. `.ci/run`
installs the Debian packages it needs (a C++ compiler, ccache, Python with
NumPy, ffmpeg) and calls `make check` with one job per core, `--keep-going`
and `--output-sync=target`, so every part runs and the log names each one
that failed. Verilator, slang, Yosys and
SymbiYosys come with the machine. The commands of the synthesis tool, the
router, the simulator and the equivalence checker are kept in `tools/`, and
one row of `make mutants` (M50) runs in the four-state simulator of
`tools/`, so the check fails where that simulator is missing.

The top-level tests of `make test` are `test-top` (registers, queues,
interrupt, resets and races), `test-top-encode` (short encodes against the
model at the default and the 64-bit bus build, with two short CABAC
sequences), `test-top-streams` (the sequence, corner, robustness, intra 4x4,
dense CAVLC, CABAC, I_PCM and short rate control cases of `doc/test_plan.rst`,
the corner and robustness cases at a second seed, and the abort cases, which
place a read error next to a pipeline handshake, at two seeds and on the
64-bit bus build), `test-top-cases-model` (the same cases on the model alone), `test-top-rate`
(CBR and column refresh against the model, with the CPB and one-second window
checks), `test-top-rc-accept` (the acceptance case of the requirements, CBR
over 60 pictures of a 320x240 pan, on a build of the harness without
coverage that keeps every check) and `test-top-measure` (the figures of the
requirements, and the cycles per macroblock of every picture of its natural
and noise sequences). Their sequences are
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

Further targets are not part of `make check`, because of their run time:

```
make test-top-rc-long
make test-top-rc-sweep
make synth
make power
make pnr
```

`make test-top-rc-long` runs the other CBR and VBR cases of 60 pictures at
320x240 of section 3.7 of the test plan (VBR, CABAC and two scene cuts), on
the model and then on the design's build without coverage (14 to 22 minutes
of wall time per case on a shared machine). `make test-top-rc-sweep` codes
300 seeded rate configurations on the model. `make synth` synthesizes every
unit and the whole design, and `make power` estimates the power of the
synthesized design from the switching activity of top-level runs. `make pnr`
lays out the units side by side with the router from one configuration
(`pnr/config.mk`) and the constraints of `syn/pav.sdc`, unit by unit because
the design is far past 40,000 cells, checks each routed netlist against its
RTL, runs the reset of one unit netlist and of the whole synthesized design
from X, and runs a CAVLC and a CABAC encode on the whole synthesized netlist
against the model (`tools/README.rst`, `pnr/README.rst`).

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
The CABAC cases (the groups `cabac` and `ipcm` of `make test-top-streams`,
two cases of `make test-top-encode`, two measurements and the CABAC rate
control cases of the group `rc`) pass on the design.

Under CABAC the I_PCM check is exact. Mode decision flags a macroblock whose
state-free bound passes the limit, which under CABAC is capped at 3,200 bits,
and the transform writes its unfiltered reconstruction into the syntax buffer
as PCM samples. The entropy coder first codes a flagged macroblock as a
trial, with its context writes in a second bank and every output held back,
and gives its verdict as soon as it is certain: I_PCM once the
renormalization shifts pass the limit, normal once the shifts plus the bound
of the bins still to code are within it. It then codes the macroblock again
from the unchanged state, normally or as I_PCM, so nothing of a discarded
coding reaches memory. S3 and deblocking wait for the verdict of a flagged
macroblock, and the last-column neighbour entry is written at the verdict
(encoder specification, section 7.5). The group `ipcm` rewinds inter, intra
16x16 and I_NxN macroblocks in I and P pictures at QP 0, with a lowered
limit, a 256-byte ring, cabac_zero_words and CBR, and checks from the stream
that the verdict changes the next macroblock's predictor, P_Skip vector and
predicted intra 4x4 mode.

Rate control takes the trailing one-second window into each CBR target.
When the window cap squeezes a target below its natural value, the frame QP
of IDR and P pictures is raised by one for every sixth of an octave, and the
target's floor is R/16 (encoder specification, section 9.4). An aborted
picture is not counted: the buffer level, the P frame QP and the window are
restored to their state before it. The group `rc` aborts a CBR and a VBR
picture by SLVERR and resets the encoder in a CBR picture, against the
model.

The stage budget of 360 cycles per macroblock (1080p30 leaves 392 at 96 MHz)
is measured per picture at the ports with reads answered in 60 cycles (`make
test-top-measure`). It holds for the IDR and P pictures of the natural
sequences under CAVLC, for their P pictures under CABAC and for an IDR
picture of noise under CAVLC. It does not hold for IDR pictures under CABAC,
whose bins per macroblock exceed 360 at one bin per cycle, for P pictures of
noise under CAVLC, or for pictures of noise under CABAC (known issues). The
CAVLC residual walk of the entropy coder takes two coefficients per cycle.

Because the model, the design and ffmpeg can agree on a reconstruction that a
rule of the specification has made wrong, reconstructions are also held to
the source. The bounds follow from the quantization arithmetic of the
standard (test plan, section 2) and apply wherever no edge is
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
| Transform, quantization, reconstruction | built with the CAVLC length and I_PCM re-coding, the CABAC bound, flag and PCM samples, and the intra 4x4 loop | `make test-tq` |
| Deblocking and reconstruction writer | built | `make test-dbk` |
| Entropy coder (CAVLC and CABAC), headers, ring writer | built, with the exact CABAC I_PCM check and a CAVLC walk of two coefficients per cycle | `make test-ec` |
| CABAC arithmetic coder and context store | built, in the entropy coder | `make test-ec-cabac` |
| CABAC binarizer | built, in the entropy coder | `make test-ec-cabac-bin` |
| Rate control | fixed QP, CBR and VBR frame QP with the window raise, macroblock QP, filler, column refresh with its vector limit, the frame bit limit with the QP 51 lift and forced macroblocks, aborted pictures not counted, under CAVLC and CABAC | `make test-rc`, `make test-top-rate`, `make test-top-rc-group` |
| Whole encoder, I and P pictures, CAVLC and CABAC, intra 4x4 | built | `make test-top-encode`, `make test-top-streams` |
| Frame bit limit of rate control (QP lift and forced modes) | built: `Hd` from the entropy coder, the lift and forced flag in rate control, forced P_Skip and forced intra 16x16 without levels in mode decision and the transform | `make test-rc`, `make test-ec`, `make test-md`, `make test-tq`, `make test-top-rc-group` |
| Layout of the units | `make pnr` lays out all twelve units side by side; every unit routes and meets setup and hold at both corners, and eleven routed netlists are proved equal to their RTL, the window cache's getting no answer (known issues) | `make pnr` |
| Reference model (I and P, CAVLC and CABAC) | built | `make test-model`, `make test-model-ffmpeg`, `make test-model-ffmpeg-cabac`, `make test-model-rate` |

## Measured results

Each figure below names the make target that measured it. The cycle figures
of the units are worst cases per macroblock from the unit testbenches, at the
port latencies given there. The first top-level cycle figure is the average
over the P pictures of the moving 640x360 sequence, as the requirements state
that target. The per-picture rows time every picture at the ports, from
CTRL.ENABLE or the interrupt of the picture before to its own interrupt, with
reads answered in exactly 60 cycles, write responses after 4 and every
register at its reset value (QP_I 26, QP_P 28) but the entropy mode, and
cover the natural sequences rotate_640x360 (an IDR and two P pictures) and
pan_320x176 (an IDR picture) and the noise sequences noise_176x144 and
noise_64x48 (an IDR and two P pictures each) of `doc/test_plan.rst`. The
other top-level figures are averages over the P pictures of the sequences
given there. The synthesis figures
are for the IHP SG13G2 slow corner (1.08 V, 125 C) at 96 MHz and are listed
per unit in `tools/README.rst`.

The rows whose make target is part of `make check` give the figures of one
run of `.ci/run` on a clean clone of `92b75b9`. The synthesis, layout and
netlist rows come from `make synth` and `make pnr` on `30b14ac`, and the
power and model rows from runs on `7fcc08c`. The RTL of these three trees
is the same.

| Measure | Target | Result | Make target |
|---|---|---|---|
| Cycles per macroblock, P frames of 640x360 at 60-cycle latency | 360 | 338.9 cycles under CAVLC, 338.4 under CABAC (the sequence has no macroblock flagged for the I_PCM check) | `make test-top-measure` |
| Reference reads per macroblock at ±64x±32, AR channel, 640x360 | 2,304 bytes | 1,986.8 bytes | `make test-top-measure` |
| Entropy stage under CABAC, P frames of 640x360 at 60-cycle latency | 360 cycles per macroblock | 45.2 cycles from start to done | `make test-top-measure` |
| Cycles per macroblock of each picture, rotate_640x360, CAVLC | 360 | IDR 294.3, P 337.8 and 339.4 | `make test-top-measure` |
| Cycles per macroblock of each picture, rotate_640x360, CABAC | 360 | IDR 488.5 (470.0 bins per macroblock, missed), P 337.8 and 339.7 | `make test-top-measure` |
| Cycles per macroblock, IDR picture of pan_320x176 | 360 | 298.6 under CAVLC, 539.7 under CABAC (517.1 bins per macroblock, missed) | `make test-top-measure` |
| Cycles per macroblock of each picture, noise_176x144, CAVLC | 360 | IDR 305.2, P 495.1 and 488.0 (missed) | `make test-top-measure` |
| Cycles per macroblock of each picture, noise_64x48, CABAC | 360 | IDR 5,489.7, P 4,864.2 and 4,942.8 (2,500 to 2,818 bins per macroblock, every macroblock flagged for the I_PCM check, missed) | `make test-top-measure` |
| Search, intra and transform enables on a static scene | 20% of cycles each | integer search 18.7%, fractional search 0.0%, intra search 0.8%, transform 19.6% | `make test-top-measure` |
| Integer search, S1 | 320 cycles | 188 cycles at 1 to 2 cycle window latency, 318 at the window cache profile under bank contention | `make test-ime` |
| Fractional search, S2 | 340 cycles | 290 cycles at 6-cycle window latency, 331 with port stalls | `make test-fme` |
| Intra search with intra 4x4, S2 | 340 cycles | 306 cycles at 1-cycle ports and 310 at 1 to 2 cycles with 10% stalls (worst of seeds 1 and 7), 585 at the worst of 30%, 60% and 92% stalls | `make test-intra` |
| Transform and reconstruction, S3 | 340 cycles | 296 (intra 4x4, also with CAVLC I_PCM re-coding or CABAC PCM words), 215 (intra 16x16), 171 (inter), at QP 0 to 3 | `make test-tq` |
| Motion compensation, S3 | inside 340 cycles | 87 cycles from decision to done | `make test-mc` |
| Deblocking, S4 | 300 cycles | 255 cycles | `make test-dbk` |
| CABAC coder rate without output stalls | one bin per cycle | 20,000 bins in 20,000 cycles | `make test-ec-cabac` |
| CABAC binarizer rate | one bin per cycle | one bin or element per cycle plus 2.7 cycles per macroblock on the default build and 2.6 on the 352-wide build, without stalls | `make test-ec-cabac-bin` |
| CABAC I_PCM macroblocks, pcmpatch_128x96 at QP 26 (three pictures) | none | 0, 0 and 0 with the exact check, of 9, 10 and 10 macroblocks flagged by the bound of six bits per context-coded bin, with the options of the default build | `pav_model_cli --report`, built by `make test-model-ffmpeg` |
| CABAC rewinds to I_PCM at QP 0, design | none | 12, 11 and 11 per picture (`cabac_ipcm_rewind_qp0`), 21 per picture with IPCM_LIMIT 1900, bit for bit with the model | `make test-top-ipcm-group` |
| Cycles per macroblock under CABAC at QP 0 with many flagged macroblocks, 128x96 | 360 | 3,902 (561,900 cycles for three pictures of `cabac_ipcm_rewind_qp0`, missed) | `make test-top-ipcm-group` |
| Reference reads per macroblock at ±64x±32, unit | 2,304 bytes | 1,792 bytes measured at 1920x144 and at 640x144 (2,112 by the window geometry of 16x88 luma and 16x44 chroma per column, not measured) | `make test-wcache` |
| Window read latency of the integer search port, every reader at full rate | none | 7 cycles median, 11 at the 90th and 19 at the 99th percentile (default build) | `make test-wcache` |
| Worst setup slack per unit and whole design at 96 MHz, before layout | 0 ns or more, every warning waived with its reason | every unit and the whole design meet it, and the warning checks of the units and the whole design pass. The smallest margins are 0.006 ns (intra search), 0.02 ns (mode decision and deblocking), 0.03 ns (integer search); the whole design meets it by 0.26 ns. Per unit in `tools/README.rst` | `make synth` |
| Layouts at 96 MHz, slow and fast corners | every net routed, no router DRC violation, setup and hold slack 0 or more | all twelve layouts meet these limits, from one run of `make pnr` after `make synth` on a clean checkout (smallest setup slack 0.169 ns in the transform at the slow corner, smallest hold slack 0.074 ns in the window cache at the fast corner) | `make pnr` |
| Routed netlist equal to its RTL | every unit | eleven of twelve proved equal from reset in the same run, the slowest in 611 s (transform); the window cache gave no answer in 1,800 s (missed) | `make pnr` |
| Top-level encode on the synthesized whole-design netlist | bit for bit with the model | `model_match` (CAVLC, 80x56, four pictures) and `cabac_encode_ipcm_128x96` (CABAC, two pictures) pass | `make netlist-top` |
| Whole synthesized design started from X | every control output known after reset | 11 of 11 | `make netlist-reset` |
| Power at 96 MHz, typical corner, synthesized netlist without wires or clock tree, activity of top-level runs | none (judged after correctness) | 353.1 mW on the moving 640x360 P pictures (fractional search 141.6, integer search 66.9, intra search 35.9, window cache 31.3), 96.0 mW on the static scene, on the RTL of `7fcc08c` | `make power` |
| Lint warnings, Verilator `-Wall` and slang `-Weverything` with the waived classes of the Makefile, four builds | none | none | `make lint` |
| Line and branch coverage of `rtl/` | 90% | 98.8% of lines, 98.0% of branches, 94 cover points of 11 checkers hit, over every test of `make test` | `make coverage` |
| Acceptance case: one-second CBR windows after the first ten pictures, design, 60 pictures of a 320x240 pan at 500 kbit/s and 30 pictures per second | ±5%, no CPB overflow or underflow | -2.22% worst, 21 windows, none outside, bit for bit with the model, decoded by ffmpeg to the reconstruction, no CPB overflow or underflow | `make test-top-rc-accept` |
| One-second CBR windows from picture 10 on, design, 320x240 pan at 170 kbit/s and 10 pictures per second | ±5% | -3.12% worst, bit for bit with the model, no CPB overflow or underflow | `make test-top-rate` |
| One-second CBR windows from picture 10 on, design, CABAC, 128x96 pan at 100 kbit/s and 10 pictures per second | ±5% | -2.53% worst, bit for bit with the model, no CPB overflow or underflow | `make test-top-rc-group` |
| One-second CBR windows after the first ten pictures, model, 320x240 pan at 500 kbit/s | ±5% | +2.07% worst (CAVLC), -3.12% (CABAC), no macroblock forced, no CPB overflow or underflow | `make test-model-rate` |
| Formal proofs | every proof passes | 7 of 7 pass: 4 unbounded by k-induction, 1 unbounded by PDR and 2 bounded (depths in the test plan) | `make formal` |
| Mutant rows killed by their tests or proved equivalent | every row, at most two waived | 140 rows: 125 killed by their tests, 1 by its further test (M50), 14 proved equivalent, none waived, none known | `make mutants` |
| Wall time of `make check` from a clean clone, 8 cores | 10 minutes for lint, test and elab, half an hour with coverage, formal and mutants | 43 min 32 s for `.ci/run` on a clean clone of `92b75b9` with an empty compiler cache and an empty HOME, its package step included with the packages already present (lint on 4 builds, test with 28 targets, elab on 4 builds, coverage, 140 mutant rows with 14 proofs, 7 formal proofs), and 21 min 23 s for lint, test and elab alone (`make -j8 --keep-going --output-sync=target lint test elab` on a clean clone of `7fcc08c`). Both aims are missed (known issue 24) | `.ci/run` |

## Known issues

Each line gives an open point and its reason.

1. `make test-top-rc-long` (VBR, CABAC and the two scene cuts, 60 pictures
   at 320x240) is not part of `make check`, because of its run time: the
   target takes 23 min on the build without coverage. Its five cases pass
   against the model, with no CPB error, on `7fcc08c`. The CAVLC CBR
   acceptance case runs in `make check` (`make test-top-rc-accept`).
2. The exact CABAC I_PCM check codes a flagged macroblock as a trial up to
   its verdict before its real coding, and S3 waits for every verdict, even
   where the verdict changes nothing downstream. At QP 0 with many flagged
   macroblocks a picture takes about 3,900 cycles per macroblock against the
   target of 360 (`cabac_ipcm_rewind_qp0`, `make test-top-ipcm-group`). On
   the noise pictures of `make test-top-measure` every macroblock is flagged
   and none becomes I_PCM, and the entropy stage takes 2,228 to 2,570
   cycles per macroblock on top of the 2,500 to 2,818 bins of the coding.
   The natural sequences of that target flag no macroblock at the reset
   QPs, so the cost at mid QP on natural content is not measured.
   Shortening the trial was not tried.
3. The exact check changes the coding only where the bound of six bits per
   context-coded bin flags a macroblock whose exact length fits. With the
   options of the default build the bound flags no macroblock of the CABAC
   IDR picture of rotate_640x360 at QP 26 (142 without the intra 4x4
   search, none of which becomes I_PCM), so the natural sequences do not
   show the change. On `pcmpatch_128x96` at QP 26 the bound flags 9, 10 and
   10 macroblocks, and the exact check codes every one of them normally
   (`pav_model_cli --report`, built by `make test-model-ffmpeg`).
4. The early normal verdict of the I_PCM check is not visible at the ports
   and is checked only by the entropy coder's testbench (`make test-ec`,
   `make test-ec-cabac`). It relies on the bound of mode decision counting
   exactly the bins that the coder codes, and an assertion catches a
   difference only when a trial runs to its last bin.
5. The exact I_PCM check costs area and power. The second context bank of
   the trial adds about 3,200 flip-flops to the entropy coder (`make
   synth-ec`, 76,933 cells against 59,944 without it, and 79,548 with the
   CAVLC walk of two coefficients per cycle), the syntax buffer doubles
   to 64 words per entry to hold the PCM samples, and the transform writes
   the PCM words of every CABAC macroblock that is not forced, because the
   flag is known only after the rows have gone out.
6. A decoder that starts at a P picture recovers from the end of the first
   complete refresh sweep (refresh columns 0 to W - 1) that begins at or
   after its start picture, so up to 2W - 1 P pictures after the start, not
   within one refresh period (encoder specification, section 9.6). Left of the
   refresh column the search is limited and no macroblock is early-skipped,
   which costs bits on static scenes with refresh on.
7. At a scene cut the one-second windows that hold the cut picture stay out
   of the ±5% band, because no later target can change them. The window
   raise of the frame QP then brings the window back as fast as the QP
   limits allow: +55.82% worst with 20 of 21 windows out for a detailed
   scene after a static one, and +26.15% with 8 of 21 out at a cut between
   detailed scenes, both at 300 kbit/s on the design and the model (`make
   test-top-rc-long`). A
   hard limit from the band is not used, because the frame bit limit's
   reserve exceeds 5% of the rate at low rates and would force ordinary
   pictures (design review finding R18).
8. The first one-second window holds the first IDR picture, so the raise
   squeezes the picture that completes it: in the 320x240 pan at 500 kbit/s
   picture 29 is coded at QP 49 against 24 for its neighbours (`make
   test-model-rate`). The window lies in the first ten pictures, which the
   band check leaves out, but the quality drop is visible.
9. The testbench of `make test-rc` compares with its own C++ reading of
   sections 9.4 and 9.5 of the encoder specification, not with the model's
   code. Equality of the design and the model rests on the top-level rate
   cases.
10. The window banks grant the integer search port first, and motion
    compensation and the fractional search take turns after it. With every
    reader at full rate (`make test-wcache`), motion compensation and
    fractional search reads wait up to 148 and 144 cycles at the 99th
    percentile in the three builds. The fractional search and motion
    compensation unit tests do not run at that profile. The profile that
    `make test-ime` uses was measured with testbench readers, not with the
    real units, and the integer search takes 318 of its 320 cycles under it.
11. The model's CABAC streams decode with ffmpeg to the model's
    reconstruction (`make test-model-ffmpeg-cabac`) for I slices and
    cabac_init_idc 0, which the specification fixes. The m and n values for
    cabac_init_idc 1 and 2 are checked by `make test-model` and by a
    comparison with a second listing of the standard's tables, not by a
    decoder.
12. Equivalence of the window cache's layout: its routed netlist gives no
    answer within the checker's budget of 1,800 s, so `make pnr` fails. Its
    floorplan netlist is proved equal in 8 minutes, and the proof stops
    deciding once the port buffers of global placement are in. A layout
    without port buffers and one without timing-driven placement met timing,
    and their proofs got no answer either. A run with a budget of 7,200 s on an
    earlier layout gave no answer after 5,681 s (`tools/README.rst`,
    section 7.2).
    The other eleven units route, meet setup and hold at both corners and are
    proved equal to their RTL in the same run of `make pnr`.
13. The equivalence proofs of the layouts start both designs from two cycles
    of reset, with the registers free and the RTL's power-up state and its
    registers without reset picked by the checker, so the claim is weaker
    than one from every power-up. The proofs were not split into
    submodules. The checker runs under its own wall budget only, with no
    outer time limit in the make target. The reset of the netlists from X
    counts only outputs of one bit as control outputs, and wider outputs
    with unknown bits are listed without failing. The synthesis parameters of
    each unit's layout were not compared with those that the top level
    passes to it. The top module holds only the unit instances and their
    wiring, so it has no layout of its own.
14. The power figures leave out wires, the clock tree and glitches. The
    routed figures of the ten units that routed before the last layout
    changes (`make power-routed`, not run again since) take default activity
    on the units' inputs, which overstates the static scene for the window
    cache, deblocking and the AXI engine. The control unit has
    no clock gate and takes 25.1 mW routed on the moving and on the static
    scene.
15. The setup margins of synthesis at 96 MHz are small (0.006 ns for the
    intra search, 0.02 ns for mode decision and deblocking, 0.26 ns for the
    whole design), and the only path pipelined for it is the transform's
    length estimate. In the layouts the smallest setup slack is 0.169 ns
    (transform, slow corner), and the deblocking filter lost 0.61 ns of
    slack to the timing repair setting that keeps the synthesized logic.
16. No assertion checks that every AXI read of a frame has returned when the
    frame ends. The sequencer waits for write responses only and captures
    errors only while a frame runs, so an error on a read still outstanding
    at the end of a frame would be dropped, or would abort the next frame if
    it arrived in that frame's first cycle. Every read of a frame is used by
    its macroblocks before the last one is coded, so none should be
    outstanding, but this was found by reading and is not shown by a test.
17. Read and write responses are routed to their clients by the low bits of
    RID and BID only, so a subordinate that returned an identifier never
    issued would have its response taken by another client rather than
    flagged. The ring writer takes a pointer reset only when idle, which
    holds because RING_BASE and RING_SIZE can be written only while the
    encoder is idle, but no assertion ties the two.
18. Source fidelity is checked on the design's reconstruction only in
    pictures where no edge is filtered, because the strong filter can move a
    sample by more than the quantization bounds. The model's pictures before
    deblocking are checked in every frame instead.
19. The two AXI read routing proofs of `make formal` are bounded (depths 18
    and 10), because the solver time grows steeply with depth, and
    `ctrl_abort` is proved by PDR. The properties of the proofs are also
    concurrent assertions in the bound checkers. On fault copies in the
    four-state simulator the new ones fired, except the FIFO index range and
    the sequencer invariants, which were never seen to fail. In the control
    test the first stage of the next frame starts 14 cycles after an abort at
    the earliest, so the assertion of the 11 quiet cycles after an abort was
    only seen evaluated.
20. Deliberate test bugs M04, M15, M30, M35, M37, M47, M71, M78, M81, M83,
    M89, M95, M102 and M248 of `dv/mutants/table.tsv` survive their unit
    tests and are proved equivalent to the design by the make targets
    listed with their methods and assumptions in `dv/mutants/proofs.tsv`
    (`make prove-m04` and the like). Six proofs rest on facts that they
    assume and do not prove themselves. M81 holds only under the abort gap
    of pipeline control that the proof `ctrl_abort` of `make formal` shows,
    and takes the decision stage's use of the costs from a model of that
    stage. M47 assumes the bin order of the CABAC binarizer, whose slice
    start comes outside a trial ahead of every coded bin, M30 that no
    macroblock starts between a reset and the first frame start and that
    I_PCM source rows return in the order of their requests, and M78 that
    the line buffer of the mode buffer runs on the unit clock. The scripts
    of M04 and M95 check on the RTL text that the changed value reaches only
    readers that ignore it (read clients that sample the read data only
    under its valid, and the walk job of the entropy coder), and the miters
    of M81 and M95 hold hand-written copies of the decision sequence and of
    the element path that nothing checks against the RTL. M50 survives
    `make test-ec-cabac`, which reads a bit past the end of a vector as 0,
    and is killed by the four-state run `make test-4state-ec-cabac` that
    `dv/mutants/further.tsv` names for it. No row is waived or listed as a
    known survivor.
21. Rows M14 and M17 of the mutant table were left on other lines when
    merges moved their drawn lines, M19 left with its file, and M21
    did not build. M270, M271 and M272 put the original faults of M14, M17
    and M19 back on the lines that now do those jobs, and all three are
    killed. The outcome of M19 before its file was removed was not recorded.
    The draw of the transform's length estimate gave rows that are M38 to
    M42 today and left a gap in its ids, with no record of why. No seed
    tried reproduces that draw with `draw.sh` (seed tq-length gives its
    control rows M38 to M40 but other data rows), nor the eight CABAC coder
    rows drawn with seed 7301, nor M31, whose seed was not recorded.
    `dv/mutants/README.rst` lists these rows, the renumbering at merges and
    the 35 rows that were written by hand rather than drawn.
22. The sequence, intra 4x4, CABAC, I_PCM and rate groups of the top level
    run at seed 1 in `make check`. The I_PCM group also passes at seeds 2
    and 3 outside it (`make test-top-seeds SEEDS="2 3" SELECT="--group
    ipcm"`).
23. The testbench of `make test-rc` computes the size per macroblock in a
    32-bit integer, which overflows for a picture of one macroblock at bit
    rates near 2^32, so its one-macroblock pictures use a fixed
    configuration. `make test-4state-top` was not run after the testbench
    builds gained the coverage options.
24. `make check` from a clean clone takes 43 min 32 s on 8 cores
    (`.ci/run`), against the half-hour aim for CI with coverage, formal and
    mutants, and lint, test and elab alone take 21 min 23 s, against the
    ten-minute aim. Both aims are missed. The time of each target was not
    measured.
25. The entropy coder's coefficient store uses two-port macros at 38% of
    their depth, because the RAM wrapper does not tile below 256 words.
26. IDR pictures under CABAC miss the cycle budget of 360 per macroblock at
    the reset QPs: 488.5 for rotate_640x360 with 470.0 bins per macroblock
    and 539.7 for pan_320x176 with 517.1 (`make test-top-measure`). The
    coder takes one bin per cycle, so a picture whose macroblocks average
    more than 360 bins cannot meet the budget. In both pictures the entropy
    stage takes 16.0 cycles per macroblock more than the bins.
27. Pictures of noise under CABAC miss the budget by far: 5,489.7 cycles per
    macroblock for the IDR picture and 4,864.2 and 4,942.8 for the P pictures
    of noise_64x48 (`make test-top-measure`), with 2,500 to 2,818 bins per
    macroblock and the trial of known issue 2 on every macroblock.
28. P pictures of noise under CAVLC miss the budget: 495.1 and 488.0 cycles
    per macroblock for noise_176x144 on the default build (`make
    test-top-measure`). The other builds are not measured on them. Every
    macroblock is searched, the integer search takes about 380 cycles per
    macroblock, and the integer and fractional search share the window cache
    and the two-entry hand-over between them, so S2 waits about 157 cycles
    per macroblock on S1. The window cache and the integer search were not
    changed for this budget.
29. The cycle figures are per picture. On the P pictures of
    rotate_640x360 the integer search averages about 208 cycles per
    macroblock from start to done, and on the noise P pictures, where every
    macroblock is searched, about 380, so single macroblocks can exceed 360
    in S1 where the picture meets the budget. Per-macroblock stage times are
    not measured.
30. `measure_cycles_per_macroblock` and `measure_cabac_entropy_cycles` keep
    their earlier timing (write responses after 0 to 20 cycles, time taken
    from the polled status record), while the per-picture cases of `make
    test-top-measure` use write responses after 4 cycles and the interrupt.
    The per-picture cases do not run on the smallest build.
31. Several bound checkers (motion compensation, mode decision, transform,
    entropy coder, window cache, intra 4x4) disable their properties in the
    cycle of an abort, so a done or valid in that cycle is not checked
    there. The intra search still gives the done of an early-skip macroblock
    in the abort cycle, while the fractional search suppresses it. Both are
    allowed by the interface specification (section 3.2), and control
    ignores either.
32. The simulation models of the two-port SRAM macros return X in the written
    bits when port B reads the address that port A writes in the same cycle,
    because the macros have no conflict handling. A collision is therefore
    found only where the unknown data reaches a checked output, and no
    assertion flags the collision itself. No test of `make test` showed one
    in a macro-mapped instance.
