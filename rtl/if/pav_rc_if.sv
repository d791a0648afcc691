// -----------------------------------------------------------------------------
// pav_rc_if.sv
// Rate control towards job control, S1 and the entropy coder
// -----------------------------------------------------------------------------

interface pav_rc_if;
  import pav_pkg::*;

  logic                           frame_qp_req;  // job control, before frame start
  frame_type_e                    frame_type;
  coding_cfg_t                    coding;  // configuration of the requesting job
  logic                           frame_qp_valid;
  logic        [        QP_W-1:0] frame_qp;
  logic                           frame_bits_valid;  // entropy coder, at frame end
  logic        [      BITS_W-1:0] frame_bits;
  logic        [    MB_INDEX_W:0] frame_skipped;  // P_Skip macroblocks of the frame
  logic                           hdr_bits_valid;  // entropy coder, once the slice header is out
  logic        [      BITS_W-1:0] hdr_bits;
  logic                           mb_bits_valid;  // entropy coder, per macroblock
  logic        [      BITS_W-1:0] mb_bits;
  logic                           mb_qp_req;  // S1, at macroblock start
  mb_pos_t                        mb_qp_pos;
  logic                           mb_qp_valid;
  logic        [        QP_W-1:0] mb_qp;
  logic                           mb_force_intra;  // refresh column
  logic                           mb_forced;  // frame bit limit near
  logic                           refresh_on;  // column refresh in this P picture
  logic        [      MB_X_W-1:0] refresh_column;
  logic                           filler_valid;  // filler bytes to append after the frame
  logic        [BYTE_COUNT_W-1:0] filler_bytes;

  modport rc(
      input frame_qp_req,
      input frame_type,
      input coding,
      output frame_qp_valid,
      output frame_qp,
      input frame_bits_valid,
      input frame_bits,
      input frame_skipped,
      input hdr_bits_valid,
      input hdr_bits,
      input mb_bits_valid,
      input mb_bits,
      input mb_qp_req,
      input mb_qp_pos,
      output mb_qp_valid,
      output mb_qp,
      output mb_force_intra,
      output mb_forced,
      output refresh_on,
      output refresh_column,
      output filler_valid,
      output filler_bytes
  );
  modport ctrl(
      output frame_qp_req,
      output frame_type,
      output coding,
      input frame_qp_valid,
      input frame_qp
  );
  modport ec(
      output frame_bits_valid,
      output frame_bits,
      output frame_skipped,
      output hdr_bits_valid,
      output hdr_bits,
      output mb_bits_valid,
      output mb_bits,
      input filler_valid,
      input filler_bytes
  );
  modport s1(
      output mb_qp_req,
      output mb_qp_pos,
      input mb_qp_valid,
      input mb_qp,
      input mb_forced,
      input mb_force_intra,
      input refresh_on,
      input refresh_column
  );
endinterface
