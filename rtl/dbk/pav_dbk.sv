// -----------------------------------------------------------------------------
// pav_dbk.sv
// Deblocking filter and reconstruction writer
// -----------------------------------------------------------------------------

// One macroblock at a time: load the hand-off entry and the line buffer, run
// the 192 line filters, then move the final samples to the output buffer and
// the bottom rows to the line buffer. Samples of the left macroblock's three
// right columns and of the top macroblock's three bottom rows become final
// here, so the output runs three columns and three rows behind the filter.
module pav_dbk
  import pav_pkg::*;
  import pav_dbk_pkg::*;
#(
    parameter int MAX_WIDTH = 1920,
    parameter int DATA_W    = 128
) (
    input logic                clk,
    input logic                rst_n,
          pav_frame_if.unit    frame,
          pav_stage_if.unit    stage,
          pav_recon_if.dbk     recon,
          pav_verdict_if.unit  verdict,
          pav_axi_wr_if.client wr
);

  localparam int MAX_COLUMNS = (MAX_WIDTH + MB_SIZE - 1) / MB_SIZE;
  localparam int LINE_DEPTH = MAX_COLUMNS * LINE_WORDS;
  localparam int LINE_ADDR_W = $clog2(LINE_DEPTH);
  localparam int IN_DEPTH = 2 * (1 << MB_ROW_INDEX_W);
  localparam int IN_ADDR_W = MB_ROW_INDEX_W + 1;
  localparam int STEP_W = 8;
  localparam int BYTE_MASK_W = ROW_BYTES;

  // Steps of each phase
  typedef logic [STEP_W-1:0] step_t;

  localparam step_t LOAD_ROWS = step_t'(MB_ROWS);
  localparam step_t LOAD_LAST = step_t'(MB_ROWS);  // last row lands a cycle after its read
  localparam step_t LINE_READS = step_t'(LINE_WORD_INFO + 1);
  localparam step_t FILTER_OPS = step_t'(OPS_TOTAL);
  localparam step_t FILTER_LAST = step_t'(OPS_TOTAL + 5);  // select and four filter stages
  localparam step_t OUT_ROWS = step_t'(28);
  localparam step_t LINE_LEFT_FIRST = step_t'(8);
  localparam step_t LINE_LEFT_END = step_t'(8 + LINE_WORD_INFO);
  localparam step_t PUSH_BODY_LEFT = step_t'(28);
  localparam step_t PUSH_BODY_LAST = step_t'(29);
  localparam step_t PUSH_TOP = step_t'(30);
  localparam int SETTLE_W = 2;

  // Output buffer rows and byte masks
  typedef logic [OUT_ROW_W-1:0] out_row_t;
  typedef logic [BYTE_MASK_W-1:0] byte_mask_t;

  localparam out_row_t ROW_CHROMA = out_row_t'(OUT_CHROMA_ROW0);
  localparam out_row_t ROW_TOP = out_row_t'(OUT_TOP_ROW0);
  localparam out_row_t ROW_TOP_CHROMA = out_row_t'(OUT_TOP_CHROMA);
  localparam out_row_t ROW_LUMA_BODY_END = out_row_t'(BODY_LUMA_ROWS);
  localparam out_row_t ROW_CHROMA_BODY_END = out_row_t'(OUT_CHROMA_ROW0 + BODY_CHROMA_ROWS);
  localparam out_row_t READ_TOP_CHROMA_ROW7 = out_row_t'(READ_TOP_CHROMA0 + 1);
  localparam byte_mask_t LUMA_OWN_BYTES = 16'h1fff;  // columns 0..12
  localparam byte_mask_t CHROMA_OWN_BYTES = 16'h3fff;  // Cb and Cr columns 0..6
  localparam byte_mask_t LUMA_LEFT_BYTES = 16'he000;  // columns 13..15
  localparam byte_mask_t CHROMA_LEFT_BYTES = 16'hc000;  // Cb and Cr column 7
  localparam logic [ITEM_COUNT_W-1:0] ITEM_ROOM = ITEM_COUNT_W'(ITEM_DEPTH - ITEMS_PER_MB);
  localparam logic [LINE_WORD_W-1:0] WORD_INFO = LINE_WORD_W'(LINE_WORD_INFO);
  localparam logic [LINE_WORD_W-1:0] WORD_CHROMA = LINE_WORD_W'(LINE_LUMA_ROWS);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOAD,
    ST_FILTER,
    ST_OUT_WAIT,
    ST_OUTPUT,
    ST_FLUSH,
    ST_DONE
  } state_e;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  logic   clk_gated;
  logic   gate_enable;
  state_e state;
  logic   writer_quiet;

  assign gate_enable = (state != ST_IDLE) || stage.start || recon.row_valid || recon.info_valid ||
                       verdict.valid || !writer_quiet;

  pav_clk_gate u_clk_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (gate_enable),
      .test_enable(1'b0),
      .clk_gated  (clk_gated)
  );

  // ---------------------------------------------------------------------------
  // Hand-off entries from the transform
  // ---------------------------------------------------------------------------
  dbk_info_t                 entry_info   [2];
  logic                      in_read;
  logic      [IN_ADDR_W-1:0] in_read_addr;
  logic      [    ROW_W-1:0] in_read_data;

  // An I_PCM verdict turns the flagged entry into I_PCM in place. The entry
  // is not deblocked before its verdict, because the transform's stage done
  // waits for it, and the next write of the same entry comes later still.
  always_ff @(posedge clk_gated) begin
    if (recon.info_valid) begin
      entry_info[recon.slot] <= recon.info;
    end
    if (verdict.valid && verdict.pcm) begin
      entry_info[verdict.index[0]].intra <= 1'b1;
      entry_info[verdict.index[0]].pcm   <= 1'b1;
    end
  end

  pav_ram_tp #(
      .WIDTH(ROW_W),
      .DEPTH(IN_DEPTH)
  ) u_entries (
      .clk    (clk_gated),
      .wr_sel (recon.row_valid),
      .wr_addr({recon.slot, recon.row}),
      .wr_data(recon.data),
      .wr_mask('1),
      .rd_sel (in_read),
      .rd_addr(in_read_addr),
      .rd_data(in_read_data)
  );

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic                   slot_q;
  mb_pos_t                mb_q;
  logic                   last_row_q;
  logic    [  STEP_W-1:0] step_q;
  logic    [SETTLE_W-1:0] settle_q;
  logic                   out_ready;
  logic    [  ADDR_W-1:0] luma_base_q;
  logic    [  ADDR_W-1:0] chroma_base_q;
  logic                   first_column;
  logic                   first_row;

  assign first_column = mb_q.x == '0;
  assign first_row    = mb_q.y == '0;

  always_ff @(posedge clk_gated) begin
    if (!rst_n || frame.abort) begin
      state    <= ST_IDLE;
      step_q   <= '0;
      settle_q <= '0;
    end else begin
      case (state)
        ST_IDLE: begin
          step_q <= '0;
          if (stage.start) state <= ST_LOAD;
        end
        ST_LOAD: begin
          step_q <= step_q + 1'b1;
          if (step_q == LOAD_LAST) begin
            step_q <= '0;
            state  <= ST_FILTER;
          end
        end
        ST_FILTER: begin
          step_q <= step_q + 1'b1;
          if (step_q == FILTER_LAST) begin
            step_q <= '0;
            state  <= ST_OUT_WAIT;
          end
        end
        ST_OUT_WAIT: begin
          if (out_ready) state <= ST_OUTPUT;
        end
        ST_OUTPUT: begin
          step_q <= step_q + 1'b1;
          if (step_q == PUSH_TOP) begin
            step_q   <= '0;
            settle_q <= '0;
            state    <= mb_q.last_in_frame ? ST_FLUSH : ST_DONE;
          end
        end
        ST_FLUSH: begin
          // Engine idle is looked at only once the last beats have settled
          // in its merge buffer
          if (!writer_quiet) begin
            settle_q <= '0;
          end else if (settle_q != '1) begin
            settle_q <= settle_q + 1'b1;
          end else if (wr.idle) begin
            state <= ST_DONE;
          end
        end
        ST_DONE: state <= ST_IDLE;
        default: state <= ST_IDLE;
      endcase
    end
  end

  // Macroblock and picture row bases
  always_ff @(posedge clk_gated) begin
    if ((state == ST_IDLE) && stage.start) begin
      slot_q     <= stage.slot;
      mb_q       <= stage.mb;
      last_row_q <= (MB_Y_W + 1)'(stage.mb.y) == frame.cfg.height_mbs - 1'b1;
      if (stage.mb.x == '0) begin
        if (stage.mb.y == '0) begin
          luma_base_q   <= frame.cfg.buffers.rec_luma;
          chroma_base_q <= frame.cfg.buffers.rec_chroma;
        end else begin
          luma_base_q   <= luma_base_q + (ADDR_W'(frame.cfg.buffers.pic_stride) << 4);
          chroma_base_q <= chroma_base_q + (ADDR_W'(frame.cfg.buffers.pic_stride) << 3);
        end
      end
    end
  end

  assign stage.busy = state != ST_IDLE;
  assign stage.done = state == ST_DONE;

  // ---------------------------------------------------------------------------
  // Line buffer: luma rows 12..15, chroma rows 6..7 and edge data per column
  // ---------------------------------------------------------------------------
  logic                   line_sel;
  logic                   line_write;
  logic [LINE_ADDR_W-1:0] line_addr;
  logic [      ROW_W-1:0] line_wdata;
  logic [      ROW_W-1:0] line_wmask;
  logic [      ROW_W-1:0] line_rdata;
  logic                   line_read_q;
  logic [LINE_WORD_W-1:0] line_word_q;

  pav_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(LINE_DEPTH)
  ) u_line (
      .clk  (clk_gated),
      .sel  (line_sel),
      .write(line_write),
      .addr (line_addr),
      .wdata(line_wdata),
      .wmask(line_wmask),
      .rdata(line_rdata)
  );

  // ---------------------------------------------------------------------------
  // Load
  // ---------------------------------------------------------------------------
  logic                            in_read_q;
  logic       [MB_ROW_INDEX_W-1:0] in_row_q;
  dbk_info_t                       cur_info;
  edge_info_t                      top_info_q;
  edge_info_t                      left_info_q;

  logic       [          QP_W-1:0] cur_qp;

  assign cur_info     = entry_info[slot_q];
  assign cur_qp       = cur_info.pcm ? '0 : cur_info.qp;
  assign in_read      = (state == ST_LOAD) && (step_q < LOAD_ROWS);
  assign in_read_addr = {slot_q, MB_ROW_INDEX_W'(step_q)};

  always_ff @(posedge clk_gated) begin
    if (!rst_n) begin
      in_read_q   <= 1'b0;
      line_read_q <= 1'b0;
    end else begin
      in_read_q   <= in_read;
      line_read_q <= line_sel && !line_write;
    end
  end

  always_ff @(posedge clk_gated) begin
    in_row_q    <= MB_ROW_INDEX_W'(step_q);
    line_word_q <= line_addr[LINE_WORD_W-1:0];
    if (line_read_q && (line_word_q == WORD_INFO)) begin
      top_info_q <= line_rdata[EDGE_INFO_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Filter line select
  // ---------------------------------------------------------------------------
  op_t                                      select_op;
  logic                                     select_valid;
  logic       [TAP_COUNT-1:0][SAMPLE_W-1:0] select_taps;
  filter_in_t                               select_line;
  filter_in_t                               filter_line_q;
  op_t                                      filter_op_q;
  logic                                     filter_valid_q;

  // Luma vertical, luma horizontal, chroma vertical, chroma horizontal. Cb
  // and Cr lines of one chroma edge alternate in groups of eight, which
  // changes nothing because the two planes are independent.
  always_comb begin
    select_op            = '0;
    select_op.kind       = step_q[6] ? OP_LUMA_H : OP_LUMA_V;
    select_op.edge_index = step_q[5:4];
    select_op.line       = step_q[3:0];
    if (step_q[7]) begin
      select_op.kind       = step_q[5] ? OP_CHROMA_H : OP_CHROMA_V;
      select_op.edge_index = {1'b0, step_q[4]};
      select_op.component  = step_q[3];
      select_op.line       = {1'b0, step_q[2:0]};
    end
  end

  assign select_valid = (state == ST_FILTER) && (step_q < FILTER_OPS);

  pav_dbk_edge u_edge (
      .clk             (clk_gated),
      .cur_info        (cur_info),
      .left_info       (left_info_q),
      .top_info        (top_info_q),
      .deblock_idc     (frame.cfg.coding.deblock_idc),
      .chroma_qp_offset(frame.cfg.coding.chroma_qp_offset),
      .alpha_offset    (frame.cfg.coding.alpha_offset_div2),
      .beta_offset     (frame.cfg.coding.beta_offset_div2),
      .first_column    (first_column),
      .first_row       (first_row),
      .select_op       (select_op),
      .select_taps     (select_taps),
      .select_line     (select_line)
  );

  always_ff @(posedge clk_gated) begin
    if (!rst_n || frame.abort) begin
      filter_valid_q <= 1'b0;
    end else begin
      filter_valid_q <= select_valid;
    end
  end

  always_ff @(posedge clk_gated) begin
    filter_line_q <= select_line;
    filter_op_q   <= select_op;
  end

  // ---------------------------------------------------------------------------
  // Filter and working samples
  // ---------------------------------------------------------------------------
  logic                               wb_valid;
  logic [     OP_W-1:0]               wb_tag;
  logic [TAP_COUNT-1:0][SAMPLE_W-1:0] wb_taps;
  logic [TAP_COUNT-1:0]               wb_write;

  pav_dbk_filter #(
      .TAG_W(OP_W)
  ) u_filter (
      .clk      (clk_gated),
      .rst_n    (rst_n),
      .flush    (frame.abort),
      .in_valid (filter_valid_q),
      .in_line  (filter_line_q),
      .in_tag   (filter_op_q),
      .out_valid(wb_valid),
      .out_tag  (wb_tag),
      .out_taps (wb_taps),
      .out_write(wb_write)
  );

  logic                   capture;
  logic [  OUT_ROW_W-1:0] read_row;
  logic [      ROW_W-1:0] read_data;
  logic [     LEFT_W-1:0] read_left;
  logic [LINE_WORD_W-1:0] line_row;
  logic [      ROW_W-1:0] line_data;
  logic [     LEFT_W-1:0] line_left;

  pav_dbk_samples u_samples (
      .clk        (clk_gated),
      .load_valid (in_read_q),
      .load_row   (in_row_q),
      .load_data  (in_read_data),
      .top_valid  (line_read_q && (line_word_q < WORD_INFO)),
      .top_row    (line_word_q),
      .top_data   (line_rdata),
      .capture    (capture),
      .select_op  (select_op),
      .select_taps(select_taps),
      .wb_valid   (wb_valid),
      .wb_op      (wb_tag),
      .wb_taps    (wb_taps),
      .wb_write   (wb_write),
      .out_row    (read_row),
      .out_data   (read_data),
      .out_left   (read_left),
      .line_row   (line_row),
      .line_data  (line_data),
      .line_left  (line_left)
  );

  // ---------------------------------------------------------------------------
  // Output step
  // ---------------------------------------------------------------------------
  logic                   out_step;
  logic [  OUT_ROW_W-1:0] out_index;
  logic                   out_luma;
  logic                   out_chroma;
  logic                   out_top;
  logic                   out_body;
  logic                   last_column;
  logic [BYTE_MASK_W-1:0] cur_bytes;
  logic [BYTE_MASK_W-1:0] left_bytes;
  logic [            1:0] buf_write;
  logic [ OUT_ADDR_W-1:0] buf_addr    [2];
  logic [      ROW_W-1:0] buf_data    [2];
  logic [      ROW_W-1:0] buf_mask    [2];
  logic                   cur_bank;
  logic                   cur_slot;
  logic [     MB_X_W-1:0] left_x;

  function automatic logic [ROW_W-1:0] byte_mask(input logic [BYTE_MASK_W-1:0] bytes);
    logic [ROW_W-1:0] mask;
    for (int byte_index = 0; byte_index < BYTE_MASK_W; byte_index++) begin
      mask[byte_index*SAMPLE_W+:SAMPLE_W] = {SAMPLE_W{bytes[byte_index]}};
    end
    return mask;
  endfunction

  assign last_column = mb_q.last_in_row;
  assign cur_bank = mb_q.x[0];
  assign cur_slot = mb_q.x[1];
  assign left_x = mb_q.x - 1'b1;
  assign capture = (state == ST_OUTPUT) && (step_q == PUSH_BODY_LEFT);
  assign out_step = (state == ST_OUTPUT) && (step_q < OUT_ROWS);
  assign out_index = OUT_ROW_W'(step_q);
  assign out_luma = out_index < ROW_CHROMA;
  assign out_chroma = !out_luma && (out_index < ROW_TOP);
  assign out_top = out_index >= ROW_TOP;
  assign out_body    = last_row_q ||
                       (out_luma && (out_index < ROW_LUMA_BODY_END)) ||
                       (out_chroma && (out_index < ROW_CHROMA_BODY_END));

  // Top rows 13..15 and chroma row 7 of the macroblock above
  assign read_row = out_top ? ((out_index == ROW_TOP_CHROMA) ?
                               READ_TOP_CHROMA_ROW7 : out_index + 1'b1) : out_index;

  // Samples final now: the macroblock up to its last three columns (all of
  // them at the right picture edge) and the left macroblock's last three
  always_comb begin
    if (last_column) cur_bytes = '1;
    else if (out_luma) cur_bytes = LUMA_OWN_BYTES;
    else cur_bytes = CHROMA_OWN_BYTES;
    left_bytes = out_luma ? LUMA_LEFT_BYTES : CHROMA_LEFT_BYTES;
  end

  always_comb begin
    buf_write = '0;
    buf_addr  = '{default: '0};
    buf_data  = '{default: '0};
    buf_mask  = '{default: '0};
    if (out_step) begin
      if (out_top) begin
        buf_write[cur_bank] = !first_row;
        buf_addr[cur_bank]  = {cur_slot, out_index};
        buf_data[cur_bank]  = read_data;
        buf_mask[cur_bank]  = '1;
      end else if (out_body) begin
        buf_write[cur_bank]  = 1'b1;
        buf_addr[cur_bank]   = {cur_slot, out_index};
        buf_data[cur_bank]   = read_data;
        buf_mask[cur_bank]   = byte_mask(cur_bytes);
        buf_write[!cur_bank] = !first_column;
        buf_addr[!cur_bank]  = {left_x[1], out_index};
        buf_data[!cur_bank]  = {read_left, (ROW_W - LEFT_W)'(0)};
        buf_mask[!cur_bank]  = byte_mask(left_bytes);
      end
    end
  end

  // Line buffer reads in the load step, and in the output step writes of
  // this column and of the left column's last three samples
  logic line_read_step;
  logic line_own_step;
  logic line_left_step;
  edge_info_t cur_bottom;

  always_comb begin
    cur_bottom.qp    = cur_qp;
    cur_bottom.intra = cur_info.intra || cur_info.pcm;
    for (int index = 0; index < 4; index++) begin
      cur_bottom.nonzero[index] = cur_info.nonzero[12+index];
      cur_bottom.vectors[index] = cur_info.vectors[12+index];
    end
  end

  assign line_read_step = (state == ST_LOAD) && (step_q < LINE_READS);
  assign line_own_step = (state == ST_OUTPUT) && (step_q < LINE_READS);
  assign line_left_step = (state == ST_OUTPUT) && !first_column &&
                          (step_q >= LINE_LEFT_FIRST) &&
                          (step_q < LINE_LEFT_END);
  assign line_row = line_left_step ? LINE_WORD_W'(step_q - LINE_LEFT_FIRST) : LINE_WORD_W'(step_q);
  assign line_sel = line_read_step || line_own_step || line_left_step;
  assign line_write = line_own_step || line_left_step;

  always_comb begin
    line_addr  = LINE_ADDR_W'({mb_q.x, line_row});
    line_wdata = line_data;
    line_wmask = '1;
    if (line_left_step) begin
      line_addr  = LINE_ADDR_W'({left_x, line_row});
      line_wdata = {line_left, (ROW_W - LEFT_W)'(0)};
      line_wmask = byte_mask((line_row < WORD_CHROMA) ? LUMA_LEFT_BYTES : CHROMA_LEFT_BYTES);
    end else if (line_own_step && (line_row == WORD_INFO)) begin
      line_wdata = ROW_W'(cur_bottom);
    end
  end

  // Left neighbour edge data follows the capture
  always_ff @(posedge clk_gated) begin
    if (capture) begin
      left_info_q.qp    <= cur_qp;
      left_info_q.intra <= cur_info.intra || cur_info.pcm;
      for (int index = 0; index < 4; index++) begin
        left_info_q.nonzero[index] <= cur_info.nonzero[4*index+3];
        left_info_q.vectors[index] <= cur_info.vectors[4*index+3];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output items
  // ---------------------------------------------------------------------------
  logic                         item_push;
  out_item_t                    item;
  logic      [ITEM_COUNT_W-1:0] item_count;
  logic      [             1:0] body_busy;
  logic      [             1:0] top_busy;
  logic      [      ADDR_W-1:0] own_offset;
  logic      [      ADDR_W-1:0] left_offset;
  logic      [      ADDR_W-1:0] stride3_q;
  logic      [      ADDR_W-1:0] top_luma_base_q;
  logic      [      ADDR_W-1:0] top_chroma_base_q;
  logic      [      ADDR_W-1:0] own_luma_q;
  logic      [      ADDR_W-1:0] own_chroma_q;
  logic      [      ADDR_W-1:0] left_luma_q;
  logic      [      ADDR_W-1:0] left_chroma_q;
  logic      [      ADDR_W-1:0] top_luma_q;
  logic      [      ADDR_W-1:0] top_chroma_q;

  assign own_offset  = ADDR_W'(mb_q.x[MB_X_W-1:1]) << 5;
  assign left_offset = (ADDR_W'(mb_q.x[MB_X_W-1:1]) - 1'b1) << 5;

  // Burst addresses of the three items, recomputed every cycle from registers
  // that change only at macroblock start, so they settle long before the
  // output step: this pair and the left pair in this row, and this pair's top
  // rows of the row above (luma rows 13..15, chroma row 7)
  always_ff @(posedge clk_gated) begin
    stride3_q         <= ADDR_W'(frame.cfg.buffers.pic_stride) +
                         (ADDR_W'(frame.cfg.buffers.pic_stride) << 1);
    top_luma_base_q <= luma_base_q - stride3_q;
    top_chroma_base_q <= chroma_base_q - ADDR_W'(frame.cfg.buffers.pic_stride);
    own_luma_q <= luma_base_q + own_offset;
    own_chroma_q <= chroma_base_q + own_offset;
    left_luma_q <= luma_base_q + left_offset;
    left_chroma_q <= chroma_base_q + left_offset;
    top_luma_q <= top_luma_base_q + own_offset;
    top_chroma_q <= top_chroma_base_q + own_offset;
  end

  always_comb begin
    item             = '0;
    item.last_row    = last_row_q;
    item.slot        = cur_slot;
    item.single      = !mb_q.x[0];
    item.luma_addr   = own_luma_q;
    item.chroma_addr = own_chroma_q;
    item_push        = 1'b0;
    if (state == ST_OUTPUT) begin
      if (step_q == PUSH_BODY_LEFT) begin
        // Pair to the left, complete with its last three columns
        item_push        = !mb_q.x[0] && (mb_q.x != '0);
        item.slot        = !cur_slot;
        item.single      = 1'b0;
        item.luma_addr   = left_luma_q;
        item.chroma_addr = left_chroma_q;
      end else if (step_q == PUSH_BODY_LAST) begin
        item_push = last_column;
      end else if (step_q == PUSH_TOP) begin
        item_push        = !first_row && (mb_q.x[0] || last_column);
        item.top         = 1'b1;
        item.luma_addr   = top_luma_q;
        item.chroma_addr = top_chroma_q;
      end
    end
  end

  // Slots written by this macroblock must have been read out
  assign out_ready = !body_busy[cur_slot] && (first_column || !body_busy[left_x[1]]) &&
                     (first_row || !top_busy[cur_slot]) && (item_count <= ITEM_ROOM);

  pav_dbk_writer #(
      .DATA_W(DATA_W)
  ) u_writer (
      .clk       (clk_gated),
      .rst_n     (rst_n),
      .abort     (frame.abort),
      .stride    (frame.cfg.buffers.pic_stride),
      .buf_write (buf_write),
      .buf_addr  (buf_addr),
      .buf_data  (buf_data),
      .buf_mask  (buf_mask),
      .item_push (item_push),
      .item      (item),
      .item_count(item_count),
      .body_busy (body_busy),
      .top_busy  (top_busy),
      .quiet     (writer_quiet),
      .aw_valid  (wr.aw_valid),
      .aw_ready  (wr.aw_ready),
      .aw_addr   (wr.aw_addr),
      .aw_len    (wr.aw_len),
      .w_valid   (wr.w_valid),
      .w_ready   (wr.w_ready),
      .w_data    (wr.w_data),
      .w_strb    (wr.w_strb),
      .w_last    (wr.w_last)
  );

  // Responses are counted by the engine, errors are its to report
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{wr.b_valid, wr.b_resp, frame.frame_active, frame.frame_start, mb_q.index, mb_q.first_in_row, cur_info.pos};
  // verilator lint_on UNUSEDSIGNAL

endmodule
