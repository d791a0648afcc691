// -----------------------------------------------------------------------------
// pav_intra4_chk.sv
// Checks and cover points of the intra 4x4 search
// -----------------------------------------------------------------------------

module pav_intra4_chk
  import pav_intra_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     flush,
    input logic                     start,
    input logic                     running,
    input logic                     finished,
    input logic                     edge_step,
    input logic                     write_step,
    input logic                     quant_step,
    input logic                     store_read,
    input logic                     recon_valid,
    input logic                     best_found,
    input logic [      MODE4_W-1:0] best_mode,
    input logic [      MODE4_W-1:0] predicted,
    input logic                     usable_top,
    input logic                     usable_left,
    input logic                     usable_all,
    input logic [BLOCK_INDEX_W-1:0] block,
    input logic                     block_left,
    input logic                     block_top,
    input logic                     block_top_right,
    input logic                     block_top_left,
    input logic                     avail_top,
    input logic                     avail_top_right,
    input logic                     usable_diagonal,
    input logic                     unrefreshed
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------

  a_start_idle :
  assert property (start |-> !running);
  a_recon_in_step :
  assert property (recon_valid == write_step);
  a_read_in_order :
  assert property (store_read |-> running);
  a_finish_after_last :
  assert property ($rose(finished) |-> $past(write_step) && ($past(block) == 4'd15));

  // ---------------------------------------------------------------------------
  // The chosen mode is usable and predMode is a mode
  // ---------------------------------------------------------------------------

  a_chosen :
  assert property (quant_step |-> best_found && best_mode < unsigned'(MODE4_W'(MODES4)));
  a_chosen_top :
  assert property (quant_step && (best_mode == 4'd0 || best_mode == 4'd3 || best_mode == 4'd7)
                   |-> usable_top);
  a_chosen_left :
  assert property (quant_step && (best_mode == 4'd1 || best_mode == 4'd8) |-> usable_left);
  a_chosen_all :
  assert property (quant_step && (best_mode >= 4'd4 && best_mode <= 4'd6) |-> usable_all);
  a_predicted :
  assert property (quant_step |-> predicted < unsigned'(MODE4_W'(MODES4)));

  // Block 5 of a refresh-column macroblock never reads the unrefreshed
  // macroblock above and to the right
  a_chosen_diagonal :
  assert property (quant_step && (best_mode == 4'd3 || best_mode == 4'd7) |-> usable_diagonal);
  a_refresh_block5 :
  assert property (quant_step && unrefreshed && block == 4'd5 |->
                   best_mode != 4'd3 && best_mode != 4'd7);

  // ---------------------------------------------------------------------------
  // Cover points: modes, predMode cases, availability cases
  // ---------------------------------------------------------------------------

  for (genvar mode = 0; mode < MODES4; mode++) begin : g_modes
    c_mode :
    cover property (quant_step && best_mode == unsigned'(MODE4_W'(mode)));
  end

  c_flag :
  cover property (quant_step && best_mode == predicted);
  c_rem_below :
  cover property (quant_step && best_mode < predicted);
  c_rem_above :
  cover property (quant_step && best_mode > predicted);

  c_no_neighbour :
  cover property (edge_step && !block_left && !block_top);
  c_no_left :
  cover property (edge_step && !block_left && block_top);
  c_no_top :
  cover property (edge_step && block_left && !block_top);
  c_all_four :
  cover property (edge_step && block_left && block_top && block_top_left && block_top_right);
  c_top_right_inside :
  cover property (edge_step && block_top && !block_top_right && block != 4'd5);
  c_top_right_edge :
  cover property (edge_step && block == 4'd5 && avail_top && !avail_top_right);
  c_top_right_next :
  cover property (edge_step && block == 4'd5 && block_top_right);
  c_top_right_unrefreshed :
  cover property (edge_step && block == 4'd5 && block_top_right && unrefreshed);

endmodule

bind pav_intra4 pav_intra4_chk u_pav_intra4_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .start          (start),
    .running        (running),
    .finished       (finished),
    .edge_step      (running && (step == STEP_EDGE)),
    .write_step     (running && (step == STEP_WRITE)),
    .quant_step     (quant_step),
    .store_read     (store_read),
    .recon_valid    (recon_valid),
    .best_found     (best_found),
    .best_mode      (best_mode),
    .predicted      (predicted),
    .usable_top     (usable_top),
    .usable_left    (usable_left),
    .usable_all     (usable_all),
    .block          (block),
    .block_left     (block_left),
    .block_top      (block_top),
    .block_top_right(block_top_right),
    .block_top_left (block_top_left),
    .avail_top      (avail_top),
    .avail_top_right(avail_top_right),
    .usable_diagonal(usable_diagonal),
    .unrefreshed    (unrefreshed)
);
