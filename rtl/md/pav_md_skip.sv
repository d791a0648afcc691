// -----------------------------------------------------------------------------
// pav_md_skip.sv
// Speculative skip vector and estimated predictor for S1
// -----------------------------------------------------------------------------

module pav_md_skip
  import pav_pkg::*;
  import pav_md_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     abort_frame,
    // Request from S1
    input  logic                     req_valid,
    input  logic        [MB_X_W-1:0] req_x,
    input  logic                     req_first_row,
    input  mv_t                      left_estimate,
    output logic                     resp_valid,
    output mv_t                      skip_vector,
    output mv_t                      estimated_predictor,
    output motion_nbr_t              top_neighbour,
    output motion_nbr_t              corner_neighbour,
    // Top-row read
    output logic                     nbr_req,
    output logic        [MB_X_W-1:0] nbr_col,
    input  logic                     nbr_resp,
    input  mv_nbr_t                  top_left,
    input  mv_nbr_t                  top,
    input  mv_nbr_t                  top_right,
    output logic                     busy
);

  typedef enum logic [1:0] {
    S_IDLE,
    S_TOP,
    S_PREDICT,
    S_ANSWER
  } state_e;

  state_e state;
  mv_nbr_t left;
  mv_nbr_t above;
  mv_nbr_t corner;
  logic left_zero;
  mv_t predicted;
  logic zero_vector;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || abort_frame) begin
      state      <= S_IDLE;
      nbr_req    <= 1'b0;
      resp_valid <= 1'b0;
    end else begin
      nbr_req    <= 1'b0;
      resp_valid <= 1'b0;
      case (state)
        S_IDLE: begin
          if (req_valid) begin
            nbr_req <= !req_first_row;
            state   <= req_first_row ? S_PREDICT : S_TOP;
          end
        end
        S_TOP: begin
          if (nbr_resp) begin
            state <= S_PREDICT;
          end
        end
        S_PREDICT: begin
          state <= S_ANSWER;
        end
        S_ANSWER: begin
          resp_valid <= 1'b1;
          state      <= S_IDLE;
        end
        default: begin
          state <= S_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbours: A the left estimate, B top, C top right or D top left
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (state == S_IDLE && req_valid) begin
      nbr_col   <= req_x;
      left      <= nbr_of(req_x != '0, 1'b0, left_estimate);
      left_zero <= (left_estimate == '0);
      above     <= nbr_none();
      corner    <= nbr_none();
    end else if (state == S_TOP && nbr_resp) begin
      above  <= top;
      corner <= top_right.available ? top_right : top_left;
    end
  end

  // ---------------------------------------------------------------------------
  // Predictor and skip vector
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (state == S_PREDICT) begin
      predicted <= predict_mv(left, above, corner, SHAPE_SQUARE, 1'b0);
      zero_vector <= !left.available || !above.available || left_zero ||
          (above.ref0 && (above.mv == '0));
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_ANSWER) begin
      skip_vector         <= zero_vector ? '0 : predicted;
      estimated_predictor <= predicted;
    end
  end

  // Held from the top read until the next request, so valid with the answer
  assign top_neighbour    = above;
  assign corner_neighbour = corner;

  assign busy = (state != S_IDLE) || resp_valid || nbr_req;

endmodule
