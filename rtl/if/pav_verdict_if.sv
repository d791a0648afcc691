// -----------------------------------------------------------------------------
// pav_verdict_if.sv
// CABAC I_PCM verdicts from the entropy coder
// -----------------------------------------------------------------------------

// A macroblock that S3 flags under CABAC is coded with a checkpoint of the
// entropy state. The coder gives one verdict per flagged macroblock, in
// macroblock order, as soon as it is certain. Everything that depends on the
// final type, QP_Y or vectors of the macroblock waits for it.
interface pav_verdict_if;
  import pav_pkg::*;

  logic                  pending;  // a flagged macroblock is committed and has no verdict yet
  logic                  valid;    // one cycle per flagged macroblock
  logic [MB_INDEX_W-1:0] index;    // raster index of the macroblock of the verdict
  logic                  pcm;      // the macroblock is coded as I_PCM

  modport ec(output pending, output valid, output index, output pcm);
  modport unit(input pending, input valid, input index, input pcm);
endinterface
