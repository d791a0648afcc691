// -----------------------------------------------------------------------------
// pav_ctrl_seq.sv
// Frame sequencing, frame type decision and abort
// -----------------------------------------------------------------------------

module pav_ctrl_seq (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      enable,
    // Job queue head
    input  logic                                                      job_empty,
    input  pav_pkg::job_t                                             job_head,
    output logic                                                      job_pop,
    // Status queue tail
    input  logic                [$clog2(pav_pkg::STATUS_DEPTH+1)-1:0] status_count,
    output logic                                                      status_push,
    output pav_pkg::status_t                                          status_record,
    output logic                [$clog2(pav_pkg::STATUS_DEPTH+1)-1:0] status_reserved,
    // Bitstream writer
    input  logic                [                pav_pkg::ADDR_W-1:0] ring_frame_start_offset,
    input  logic                                                      ring_stalled,
    input  logic                                                      ring_frame_done,
    input  logic                [          pav_pkg::BYTE_COUNT_W-1:0] ring_frame_bytes,
    // Pipeline control
    input  logic                                                      frame_coded,
    input  logic                                                      ec_last_started,
    input  logic                                                      units_idle,
    output logic                                                      pipe_frame_start,
    output logic                                                      pipe_abort,
    output logic                                                      pipe_running,
    // Register view
    output logic                                                      busy,
    output logic                                                      error_capture,
    output pav_pkg::axi_error_t                                       error_info,
           pav_frame_if.ctrl                                          frame,
           pav_rc_if.ctrl                                             rc,
           pav_err_if.ctrl                                            err
);
  import pav_pkg::*;

  localparam int STATUS_COUNT_W = $clog2(STATUS_DEPTH + 1);
  localparam int SETTLE_W = 2;

  localparam logic [PIC_DIM_W-1:0] MB_ROUND = PIC_DIM_W'(4'd15);
  localparam logic [STATUS_COUNT_W-1:0] STATUS_SLOTS = STATUS_COUNT_W'(unsigned'(STATUS_DEPTH));

  // Cycles between the abort pulse and the first look at the idle flags, so
  // that requests a unit registered in the abort cycle are seen by the engine
  localparam logic [SETTLE_W-1:0] ABORT_SETTLE = 2'd3;

  typedef enum logic [3:0] {
    SEQ_IDLE,
    SEQ_DECIDE,
    SEQ_QP_REQ,
    SEQ_QP_WAIT,
    SEQ_START,
    SEQ_RUN,
    SEQ_ABORT,
    SEQ_DRAIN,
    SEQ_END
  } seq_state_e;

  seq_state_e                         state;
  frame_cfg_t                         cfg_q;
  logic                               frame_active_q;
  logic          [STATUS_COUNT_W-1:0] reserved_q;
  logic          [      SETTLE_W-1:0] settle_q;
  logic                               axi_error_q;
  logic                               ring_stalled_q;
  logic                               frame_done_seen_q;
  logic                               writes_idle_q;

  // Sequence history
  logic                               first_frame_q;
  logic                               prev_aborted_q;
  logic          [     PIC_DIM_W-1:0] prev_width_q;
  logic          [     PIC_DIM_W-1:0] prev_height_q;
  entropy_mode_e                      prev_entropy_q;
  logic          [  CQP_OFFSET_W-1:0] prev_cqp_offset_q;
  logic          [   FRAME_NUM_W-1:0] prev_frame_num_q;
  logic          [      IDR_ID_W-1:0] next_idr_pic_id_q;
  logic          [              15:0] frames_since_idr_q;

  // ---------------------------------------------------------------------------
  // Frame type decision
  // ---------------------------------------------------------------------------

  // The job stays at the head of the queue until its frame starts
  logic                               size_change;
  logic                               pps_change;
  logic                               period_due;
  logic                               idr;
  frame_type_e                        frame_type_q;
  logic          [   FRAME_NUM_W-1:0] frame_num_q;
  logic          [      IDR_ID_W-1:0] idr_pic_id_q;
  logic                               send_sets_q;

  assign size_change = (job_head.coding.width != prev_width_q) ||
                       (job_head.coding.height != prev_height_q);
  assign pps_change  = (job_head.coding.entropy_mode != prev_entropy_q) ||
                       (job_head.coding.chroma_qp_offset != prev_cqp_offset_q);
  assign period_due  = (job_head.coding.idr_period != '0) &&
                       (frames_since_idr_q >= job_head.coding.idr_period);
  assign idr         = first_frame_q || job_head.buffers.force_idr || prev_aborted_q ||
                       size_change || period_due;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic status_room;
  logic frame_end;

  assign status_room = (status_count + reserved_q) < STATUS_SLOTS;
  assign job_pop     = ((state == SEQ_QP_REQ) || (state == SEQ_QP_WAIT)) && rc.frame_qp_valid;
  assign frame_end   = frame_coded && frame_done_seen_q && err.writes_idle && writes_idle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state             <= SEQ_IDLE;
      cfg_q             <= '0;
      frame_type_q      <= FRAME_IDR;
      frame_num_q       <= '0;
      idr_pic_id_q      <= '0;
      send_sets_q       <= 1'b0;
      frame_active_q    <= 1'b0;
      reserved_q        <= '0;
      settle_q          <= '0;
      axi_error_q       <= 1'b0;
      ring_stalled_q    <= 1'b0;
      frame_done_seen_q <= 1'b0;
      writes_idle_q     <= 1'b0;
    end else begin
      writes_idle_q <= err.writes_idle;
      case (state)
        SEQ_IDLE: begin
          if (enable && !job_empty && status_room) begin
            reserved_q <= reserved_q + 1'b1;
            state      <= SEQ_DECIDE;
          end
        end
        SEQ_DECIDE: begin
          frame_type_q <= idr ? FRAME_IDR : FRAME_P;
          frame_num_q  <= idr ? '0 : prev_frame_num_q + 1'b1;
          idr_pic_id_q <= idr ? next_idr_pic_id_q : idr_pic_id_q;
          send_sets_q  <= idr || pps_change;
          state        <= SEQ_QP_REQ;
        end
        SEQ_QP_REQ, SEQ_QP_WAIT: begin
          if (rc.frame_qp_valid) begin
            cfg_q.coding              <= job_head.coding;
            cfg_q.buffers             <= job_head.buffers;
            cfg_q.frame_type          <= frame_type_q;
            cfg_q.frame_num           <= frame_num_q;
            cfg_q.idr_pic_id          <= idr_pic_id_q;
            cfg_q.frame_qp            <= rc.frame_qp;
            cfg_q.send_parameter_sets <= send_sets_q;
            cfg_q.width_mbs           <= (MB_X_W + 1)'((job_head.coding.width + MB_ROUND) >> 4);
            cfg_q.height_mbs          <= (MB_Y_W + 1)'((job_head.coding.height + MB_ROUND) >> 4);
            state                     <= SEQ_START;
          end else begin
            state <= SEQ_QP_WAIT;
          end
        end
        SEQ_START: begin
          frame_active_q    <= 1'b1;
          axi_error_q       <= 1'b0;
          ring_stalled_q    <= 1'b0;
          frame_done_seen_q <= 1'b0;
          state             <= SEQ_RUN;
        end
        SEQ_RUN: begin
          if (ring_frame_done && ec_last_started) begin
            frame_done_seen_q <= 1'b1;
          end
          if (err.error) begin
            axi_error_q <= 1'b1;
            state       <= SEQ_ABORT;
          end else if (frame_end) begin
            state <= SEQ_END;
          end
        end
        SEQ_ABORT: begin
          settle_q <= ABORT_SETTLE;
          state    <= SEQ_DRAIN;
        end
        SEQ_DRAIN: begin
          if (settle_q != '0) begin
            settle_q <= settle_q - 1'b1;
          end else if (err.reads_idle && err.writes_idle && units_idle) begin
            state <= SEQ_END;
          end
        end
        SEQ_END: begin
          frame_active_q <= 1'b0;
          reserved_q     <= reserved_q - 1'b1;
          state          <= SEQ_IDLE;
        end
        default: state <= SEQ_IDLE;
      endcase
      if (frame_active_q && ring_stalled) begin
        ring_stalled_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence history
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_frame_q      <= 1'b1;
      prev_aborted_q     <= 1'b0;
      prev_width_q       <= '0;
      prev_height_q      <= '0;
      prev_entropy_q     <= ENTROPY_CAVLC;
      prev_cqp_offset_q  <= '0;
      prev_frame_num_q   <= '0;
      next_idr_pic_id_q  <= '0;
      frames_since_idr_q <= '0;
    end else begin
      if (state == SEQ_DECIDE) begin
        first_frame_q     <= 1'b0;
        prev_width_q      <= job_head.coding.width;
        prev_height_q     <= job_head.coding.height;
        prev_entropy_q    <= job_head.coding.entropy_mode;
        prev_cqp_offset_q <= job_head.coding.chroma_qp_offset;
        prev_frame_num_q  <= idr ? '0 : prev_frame_num_q + 1'b1;
        if (idr) begin
          next_idr_pic_id_q  <= next_idr_pic_id_q + 1'b1;
          frames_since_idr_q <= 16'd1;
        end else if (frames_since_idr_q != '1) begin
          frames_since_idr_q <= frames_since_idr_q + 1'b1;
        end
      end
      if (state == SEQ_END) begin
        prev_aborted_q <= axi_error_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign frame.cfg                  = cfg_q;
  assign frame.frame_start          = (state == SEQ_START);
  assign frame.frame_active         = frame_active_q;
  assign frame.abort                = (state == SEQ_ABORT);

  assign rc.frame_qp_req            = (state == SEQ_QP_REQ);
  assign rc.frame_type              = frame_type_q;
  assign rc.coding                  = job_head.coding;

  assign err.clear                  = (state == SEQ_START);

  assign pipe_frame_start           = (state == SEQ_START);
  assign pipe_abort                 = (state == SEQ_ABORT);
  assign pipe_running               = (state == SEQ_RUN) && !err.error;

  assign status_push                = (state == SEQ_END);
  assign status_record.frame_type   = cfg_q.frame_type;
  assign status_record.frame_num    = cfg_q.frame_num;
  assign status_record.frame_qp     = cfg_q.frame_qp;
  assign status_record.axi_error    = axi_error_q;
  assign status_record.ring_stalled = ring_stalled_q;
  assign status_record.aborted      = axi_error_q;
  assign status_record.start_offset = ring_frame_start_offset;
  assign status_record.byte_count   = ring_frame_bytes;
  assign status_reserved            = reserved_q;

  assign busy                       = (state != SEQ_IDLE);
  assign error_capture              = (state == SEQ_RUN) && err.error;
  assign error_info                 = err.info;

endmodule
