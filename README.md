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
that the unit tests must catch, listed in `dv/mutants/table.tsv`) and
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
CABAC and short rate control cases of `doc/test_plan.rst`, the corner and
robustness cases at a second seed),
`test-top-cases-model` (the same cases on the model alone), `test-top-rate`
(CBR and column refresh against the model, with the CPB and one-second window
checks), `test-top-rc-accept` (the acceptance case of the requirements, CBR
over 60 pictures of a 320x240 pan, on a build of the harness without
coverage that keeps every check) and `test-top-measure` (the figures of the
requirements). Their sequences are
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
| Transform, quantization, reconstruction | built with the CAVLC length and I_PCM re-coding, the CABAC bound, flag and PCM samples, and the intra 4x4 loop | `make test-tq` |
| Deblocking and reconstruction writer | built | `make test-dbk` |
| Entropy coder (CAVLC and CABAC), headers, ring writer | built, with the exact CABAC I_PCM check | `make test-ec` |
| CABAC arithmetic coder and context store | built, in the entropy coder | `make test-ec-cabac` |
| CABAC binarizer | built, in the entropy coder | `make test-ec-cabac-bin` |
| Rate control | fixed QP, CBR and VBR frame QP with the window raise, macroblock QP, filler, column refresh with its vector limit, the frame bit limit with the QP 51 lift and forced macroblocks, aborted pictures not counted, under CAVLC and CABAC | `make test-rc`, `make test-top-rate`, `make test-top-rc-group` |
| Whole encoder, I and P pictures, CAVLC and CABAC, intra 4x4 | built | `make test-top-encode`, `make test-top-streams` |
| Frame bit limit of rate control (QP lift and forced modes) | built: `Hd` from the entropy coder, the lift and forced flag in rate control, forced P_Skip and forced intra 16x16 without levels in mode decision and the transform | `make test-rc`, `make test-ec`, `make test-md`, `make test-tq`, `make test-top-rc-group` |
| Layout of the units | `make pnr` lays out ctrl, axi and dbk (and mc with `make pnr-mc`); the other units are not laid out (known issues) | `make pnr` |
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
| Transform and reconstruction, S3 | 340 cycles | 296 (intra 4x4, also with CAVLC I_PCM re-coding or CABAC PCM words), 215 (intra 16x16), 171 (inter), at QP 0 to 3 | `make test-tq` |
| Motion compensation, S3 | inside 340 cycles | 87 cycles from decision to done | `make test-mc` |
| Deblocking, S4 | 300 cycles | 255 cycles | `make test-dbk` |
| CABAC coder rate without output stalls | one bin per cycle | 20,000 bins in 20,000 cycles | `make test-ec-cabac` |
| CABAC binarizer rate | one bin per cycle | one bin or element per cycle plus 2.6 cycles per macroblock, without stalls | `make test-ec-cabac-bin` |
| Reference reads per macroblock at ±64x±32, unit | 2,304 bytes | 2,112 bytes for full-height columns, 1,792 measured at 1920x144 | `make test-wcache` |
| Window read latency of the integer search port, every reader at full rate | none | 7 cycles median, 11 at the 90th and 19 at the 99th percentile (default build) | `make test-wcache` |
| Worst setup slack per unit at 96 MHz | 0 ns or more | every unit meets it. The smallest margins are 0.006 ns (intra search, `make synth-intra` after the column refresh rule), 0.009 ns (mode decision, `make synth-md` on the merged tree), 0.01 to 0.02 ns (transform, `make synth-tq`), 0.03 ns (integer search, `make synth-ime`), 0.05 ns (entropy coder, `make synth-ec`) and 0.13 ns (rate control with the frame bit limit, `make synth-rc`). The whole design met the clock by 0.13 ns in `make synth` on the tree before this round of rate control, refresh and transform changes | `make synth`, `make synth-UNIT` |
| Layouts at 96 MHz, slow and fast corners | every net routed, no router DRC violation, setup and hold slack 0 or more | ctrl, axi, mc and dbk pass (smallest setup slack 0.674 ns in dbk at the slow corner, smallest hold slack 0.165 ns in axi at the fast corner); the other units were not laid out | `make pnr-ctrl`, `make pnr-axi`, `make pnr-mc`, `make pnr-dbk` |
| Line and branch coverage of `rtl/` | 90% | 98.8% of lines, 98.0% of branches, 80 cover points of 11 checkers hit, over every test of `make test` | `make coverage` |
| One-second CBR windows from picture 10 on, design, 320x240 pan at 170 kbit/s and 10 pictures per second | ±5% | +4.69% worst, bit for bit with the model, no CPB overflow or underflow | `make test-top-rate` |
| One-second CBR windows from picture 10 on, design, CABAC, 128x96 pan at 100 kbit/s and 10 pictures per second | ±5% | +3.34% worst, bit for bit with the model, no CPB overflow or underflow | `make test-top-rc-group` |
| One-second CBR windows after the first ten pictures, model, 320x240 pan at 500 kbit/s | ±5% | -3.12% worst (CAVLC), -3.12% (CABAC), no macroblock forced, no CPB overflow or underflow | `make test-model-rate` |
| Formal proofs | every proof passes | 7 of 7 pass, 5 unbounded (k-induction or PDR) and 2 bounded (depths in the test plan) | `make formal` |
| Wall time of `make check` from a clean clone, 8 cores | 10 minutes for lint, test and elab, half an hour with coverage, formal and mutants | not measured whole on the final tree. A run of `.ci/run` on a clean clone was stopped after 22 minutes, while the top-level models were still compiling (its `make test-rc` had failed on a stimulus that was fixed next). The run of the final tree in the same folder, with the models built so far and the compiler cache kept, passed in 21 min 38 s (lint, test with 27 targets, elab, coverage, 137 mutant rows, 7 proofs). A cold run is therefore estimated at 30 to 45 minutes, and the ten-minute aim for lint, test and elab is missed | `.ci/run` |

## Known issues

Each line gives an open point and its reason.

1. `make test-top-rc-long` (the CBR and VBR cases of 60 pictures at 320x240
   of section 3.7 of the test plan) is not part of `make check`, because its
   design step takes 14 to 34 minutes. Its four CAVLC cases passed bit for
   bit with rate control's frame bit limit in place, but before the
   forced-macroblock coding of the transform and the column refresh limit
   were merged, and its CABAC case was run on its own before those merges.
   It has not been run on the final tree. The forced-mode cases of the group
   `rc` of `make test-top-streams`, which force and lift macroblocks in IDR
   and P pictures under CAVLC and CABAC, run in `make check`.
2. Under CABAC the I_PCM check uses the bound of `doc/encoder.rst` section
   7.5, six bits for every context-coded bin. At QP 26 it makes 529 of the
   920 IDR macroblocks of rotate_640x360 I_PCM (`cabac_rotate_640x360` of
   `make test-top-streams`), so CABAC IDR pictures are larger than CAVLC
   ones at mid QP. The bound is what the specification prescribes, and a
   tighter one needs the context states, which the transform does not have.
3. A decoder that starts at a P picture recovers from the end of the first
   complete refresh sweep (refresh columns 0 to W - 1) that begins at or
   after its start picture, so up to 2W - 1 P pictures after the start, not
   within one refresh period (`doc/encoder.rst` section 9.6). Left of the
   refresh column the search is limited and no macroblock is early-skipped,
   which costs bits on static scenes with refresh on.
4. The source-fidelity check of the model failed on a case outside the
   suite on an intermediate tree, before the forced-macroblock coding was
   merged: `rc_pan_128x96`, 24 pictures in VBR at 100 kbit/s and 30 pictures
   per second, gave 39 errors under CABAC and 20 under CAVLC from picture 10
   on (worst RMS 7.6 against a bound of 3.75 at QP 15). The same sequence
   and rate on the final model, under CAVLC and CABAC with CPB sizes from
   50,000 to 1,000,000 bits and the reset values of the other registers,
   passed the check in a run outside the suite. The settings of the failing
   run are not known exactly, its cause was not found, and the case is not
   in the suite.
5. The window banks grant the integer search port first, and motion
   compensation and the fractional search take turns after it. With every
   reader at full rate (`make test-wcache`), motion compensation and
   fractional search reads wait up to 148 and 144 cycles at the 99th
   percentile in the three builds. The fractional search and motion
   compensation unit tests do not run at that profile. The profile that
   `make test-ime` uses was measured with testbench readers, not with the
   real units, and the integer search takes 318 of its 320 cycles under it.
6. The model's CABAC streams decode with ffmpeg to the model's
   reconstruction (`make test-model-ffmpeg-cabac`) for I slices and
   cabac_init_idc 0, which the specification fixes. The m and n values for
   cabac_init_idc 1 and 2 are checked by `make test-model` and by a
   comparison with a second listing of the standard's tables, not by a
   decoder.
7. CBR holds the one-second band by the picture targets, the frame and
   macroblock QP and filler, and forces macroblocks only against CPB
   underflow (`doc/encoder.rst` sections 9.4 and 9.5). At a scene cut the
   band is exceeded for up to one second: +40.25% for a detailed scene after
   a static one at 320x240 and 300 kbit/s (`make test-model-rate`, a case
   that checks the CPB only).
8. An aborted frame is counted by rate control when the abort comes after
   the frame's access unit size has reached it, and the model is not run on
   such a case. No top-level case aborts a CBR or VBR frame.
9. The setup margins at 96 MHz are small (0.006 ns for the intra search,
   0.009 ns for mode decision, 0.01 to 0.02 ns for the transform). `make
   synth` as a whole ran on the tree before this round of rate control,
   refresh and transform changes, and the units changed since were
   synthesized on their own (`tools/README.rst`).
10. `make synth` fails its warning check on the whole design: 2,361
    constant register bits are not waived, 356 of which are constant only in
    the whole design (172 in the write merge of the AXI engine, the rest in
    the decimated port of the window cache and the sums of the fractional
    search) and have not been reviewed. The unit runs pass their checks with
    the waivers of `tools/synth_waivers.tsv`, most of them pipeline bits that
    the arithmetic or the port fixes.
11. Synthesis warns (SV-222) that the function `check` of
    `rtl/wcache/pav_wcache_port.sv` reads `chroma_filled`, `luma_filled` and
    `release_mask` directly instead of as arguments, so netlist and
    simulation can differ there. It has not been changed.
12. Layout (`make pnr`) covers ctrl, axi, mc and dbk, which pass routing,
    DRC and timing at both corners. The window cache, integer and fractional
    search, intra search, mode decision, transform, entropy coder and rate
    control were not laid out. The routed netlists of ctrl and axi are
    proved equal to their RTL from reset, with registers without reset
    assumed to power up alike in both. Those of dbk and mc got no answer
    within 1,800 s (for dbk at the bit masks of its write-back SRAMs), so
    `make pnr` fails. The ctrl netlist, started from X in the simulator,
    leaves reset with its 27 one-bit control outputs known, while the 223
    bits of `rc.coding` from the job queue storage, which has no reset, stay
    X. No top-level test has run on a synthesized netlist, and the whole
    design has not been started from X.
13. Source fidelity is checked on the design's reconstruction only in
    pictures where no edge is filtered, because the strong filter can move a
    sample by more than the quantization bounds. The model's pictures before
    deblocking are checked in every frame instead.
14. The two AXI read routing proofs of `make formal` are bounded (depths 18
    and 10), because the solver time grows steeply with depth, and
    `ctrl_abort` is proved by PDR. The properties of the proofs are also
    concurrent assertions in the bound checkers. On fault copies in the
    four-state simulator the new ones fired, except the FIFO index range and
    the sequencer invariants, which were never seen to fail. The control test
    never starts a stage sooner than 40 cycles after an abort, so the
    assertion of the 11 quiet cycles after an abort was only seen evaluated.
15. Deliberate test bugs M30, M35, M37, M47, M71, M78, M81, M83, M89, M95
    and M102 of `dv/mutants/table.tsv` survive their unit tests and are
    proved equivalent to the design by the make targets listed with their
    methods and assumptions in `dv/mutants/proofs.tsv` (`make prove-m37` and
    the like). M81 is equivalent only under the abort gap of pipeline control
    that the proof `ctrl_abort` of `make formal` shows, and its proof takes
    the decision stage's use of the costs from a model of that stage. M95 is
    proved on the entropy coder's element path, which the proof checks is the
    only reader of the changed element. M50 survives `make test-ec-cabac`,
    which reads a bit past the end of a vector as 0, and is killed by the
    four-state run `make test-4state-ec-cabac` that `dv/mutants/further.tsv`
    names for it.
16. Deliberate test bug M248 survives `make test-ec`: it reads a field with
    `$unsigned` where the design has `$signed`, but the field is assigned to
    a signed signal of the same width, so it looks equivalent by reading. No
    proof has been run, and it stays in `dv/mutants/known.tsv`. Both waivers
    of the mutant table are used (M04, M15).
17. The sequence, intra 4x4, CABAC and rate groups of the top level run at
    seed 1 only.
18. The testbench of `make test-rc` computes the size per macroblock in a
    32-bit integer, which overflows for a picture of one macroblock at bit
    rates near 2^32, so its one-macroblock pictures use a fixed
    configuration. `make test-4state-top` was not run after the testbench
    builds gained the coverage options.
19. The entropy coder's coefficient store uses two-port macros at 38% of
    their depth, because the RAM wrapper does not tile below 256 words.
