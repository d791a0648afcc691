// -----------------------------------------------------------------------------
// pav_wcache_src_plane.sv
// Source fetch requests and row assembly for one plane
// -----------------------------------------------------------------------------

module pav_wcache_src_plane
  import pav_pkg::*;
  import pav_wcache_pkg::*;
#(
    parameter bit CHROMA = 1'b0,
    parameter int DATA_W = 128
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     clear,
    input  logic                                     run,
    input  geom_t                                    geom,
    input  logic                [      MB_INDEX_W:0] s3_done,
           pav_axi_rd_if.client                      rd,
    // Rows for the source buffer
    output logic                                     row_valid,
    input  logic                                     row_taken,
    output logic                [    SRC_SLOT_W-1:0] row_slot,
    output logic                [MB_ROW_INDEX_W-1:0] row_index,
    output logic                [         ROW_W-1:0] row_data,
    // Status
    output logic                [      MB_INDEX_W:0] done_count,
    output logic                                     request_pending,
    output logic                                     busy,
    output logic                [     PIC_DIM_W-1:0] request_line,
    output logic                [     PIC_DIM_W-1:0] request_column,
    output logic                                     reserve_ok
);

  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int MAX_BEATS = GROUP_BYTES / BEAT_BYTES;
  localparam int BEAT_INDEX_W = $clog2(MAX_BEATS);
  localparam int CAP = CHROMA ? SRC_CHROMA_CAP : SRC_LUMA_CAP;
  localparam int OUTSTANDING_W = $clog2(CAP + 1);
  localparam int LAND_DEPTH = CAP * MAX_BEATS;
  localparam int LAND_COUNT_W = $clog2(LAND_DEPTH + 1);
  localparam int ROWS = CHROMA ? 8 : 16;
  localparam int ROW_OFFSET = CHROMA ? 16 : 0;
  localparam int OFFSET_W = 5;  // byte inside a 32-byte pair row

  localparam logic [OFFSET_W-1:0] LAST_OFFSET = OFFSET_W'($unsigned(GROUP_BYTES - 1));
  localparam logic [LAND_COUNT_W-1:0] LAND_LIMIT = LAND_COUNT_W'($unsigned(LAND_DEPTH));
  localparam logic [OUTSTANDING_W-1:0] OUTSTANDING_MAX = OUTSTANDING_W'($unsigned(CAP));
  localparam logic [3:0] LAST_ROW = 4'($unsigned(ROWS - 1));
  localparam logic [MB_INDEX_W:0] MB_STEP_ONE = (MB_INDEX_W + 1)'(1'b1);
  localparam logic [MB_INDEX_W:0] MB_STEP_TWO = (MB_INDEX_W + 1)'(2'd2);
  localparam int LOW_W = STRIDE_W;
  localparam int HIGH_W = ADDR_W - LOW_W;

  typedef struct packed {
    logic [SRC_SLOT_W-1:0]   slot;
    logic [3:0]              row;
    logic                    single;
    logic [OFFSET_W-1:0]     last_byte;
    logic [BEAT_INDEX_W-1:0] last_beat;
  } burst_t;

  // ---------------------------------------------------------------------------
  // Request sequencer
  // ---------------------------------------------------------------------------

  logic                     active;
  logic                     started;
  logic [         MB_Y_W:0] mb_row;
  logic [         MB_X_W:0] mb_col;
  logic [     MB_INDEX_W:0] mb_first;
  logic [              3:0] row;
  logic [    PIC_DIM_W-1:0] line;
  logic [    PIC_DIM_W-1:0] row_line;
  logic [       ADDR_W-1:0] row_base;
  logic [       ADDR_W-1:0] pair_base;
  logic [       ADDR_W-1:0] line_addr;
  logic [    PIC_DIM_W-1:0] column;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic [ LAND_COUNT_W-1:0] reserved;
  logic [ LAND_COUNT_W-1:0] land_count;
  logic [       ADDR_W-1:0] stride;
  logic [    PIC_DIM_W-1:0] last_line;
  logic [    PIC_DIM_W-1:0] remaining;
  logic [     OFFSET_W-1:0] last_byte;
  logic [     OFFSET_W-1:0] last_byte_now;
  logic [   BEAT_INDEX_W:0] beats;
  logic                     single;
  logic                     single_now;
  logic                     last_pair;
  logic                     last_pair_now;
  logic                     settled;
  logic [     MB_INDEX_W:0] mb_last;
  logic [     MB_INDEX_W:0] slot_distance;
  logic                     slot_free;
  logic                     handshake;
  logic                     beat_last;
  logic [       ADDR_W-1:0] pair_next_addr;
  logic [       ADDR_W-1:0] row_next_addr;
  logic [       ADDR_W-1:0] row_step;
  logic [          LOW_W:0] row_low_sum;
  logic [       HIGH_W-1:0] row_high_sum;
  logic [       ADDR_W-1:0] first_addr;
  logic [          LOW_W:0] line_low_sum;
  logic [       HIGH_W-1:0] line_high_up;

  assign stride = ADDR_W'(geom.src_stride);
  assign last_line = CHROMA ? (geom.height >> 1) - 1'b1 : geom.height - 1'b1;
  assign single_now = (mb_col + 1'b1 == geom.width_mbs);
  assign last_pair_now = single_now || (mb_col + (MB_X_W + 1)'($unsigned(2)) == geom.width_mbs);

  // Columns past the picture repeat the last one, so only beats up to it are read
  assign remaining = geom.width - 1'b1 - column;
  assign last_byte_now = (remaining > PIC_DIM_W'(LAST_OFFSET)) ? LAST_OFFSET : OFFSET_W'(remaining);

  // Slot n is free once S3 has finished n - SRC_SLOTS
  assign mb_last = single_now ? mb_first : mb_first + 1'b1;
  assign slot_distance = mb_last - s3_done;

  // The pair flags are registered, so no request is made in the cycle after
  // a new pair or frame starts, while they are settling. A late free slot only
  // delays a request.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      settled   <= 1'b0;
      single    <= 1'b0;
      last_pair <= 1'b0;
      last_byte <= '0;
      slot_free <= 1'b0;
    end else begin
      settled   <= !(run && !started) && !(handshake && (row == LAST_ROW));
      single    <= single_now;
      last_pair <= last_pair_now;
      last_byte <= last_byte_now;
      slot_free <= slot_distance < (MB_INDEX_W + 1)'($unsigned(SRC_SLOTS));
    end
  end

  assign beats = (BEAT_INDEX_W + 1)'(last_byte >> BEAT_SHIFT) + 1'b1;
  assign reserve_ok = (LAND_LIMIT - land_count - reserved) >=
                      {{(LAND_COUNT_W - BEAT_INDEX_W - 1) {1'b0}}, beats};
  assign request_pending = active && settled && slot_free && (outstanding != OUTSTANDING_MAX) &&
      reserve_ok;

  // No request while in reset, also before its first clock edge
  assign rd.ar_valid = request_pending && rst_n;
  assign rd.ar_addr = line_addr;
  assign rd.ar_len = AXI_LEN_W'(beats - 1'b1);
  assign handshake = rd.ar_valid && rd.ar_ready;
  assign beat_last = rd.r_valid && rd.r_last;

  assign request_line = line;
  assign request_column = column;

  // Next pair and row addresses, registered. A pair takes at least eight
  // requests, so both are settled long before the sequencer loads them. The
  // row sum is split into halves over two cycles for the same reason.
  assign row_step = stride << (CHROMA ? 3 : 4);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_next_addr <= '0;
      row_low_sum    <= '0;
      row_high_sum   <= '0;
      row_next_addr  <= '0;
    end else begin
      pair_next_addr <= pair_base + $unsigned(GROUP_BYTES);
      row_low_sum <= {1'b0, row_base[LOW_W-1:0]} + {1'b0, row_step[LOW_W-1:0]};
      row_high_sum <= row_base[ADDR_W-1:LOW_W] + row_step[ADDR_W-1:LOW_W];
      row_next_addr <= {row_high_sum + HIGH_W'(row_low_sum[LOW_W]), row_low_sum[LOW_W-1:0]};
    end
  end

  // The stride is added to the low half only, and the carry picks the high
  // half or its registered increment, to keep the line step short
  assign first_addr   = CHROMA ? geom.src_chroma : geom.src_luma;
  assign line_low_sum = {1'b0, line_addr[LOW_W-1:0]} + {1'b0, geom.src_stride};

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active       <= 1'b0;
      started      <= 1'b0;
      mb_row       <= '0;
      mb_col       <= '0;
      mb_first     <= '0;
      row          <= '0;
      line         <= '0;
      row_line     <= '0;
      row_base     <= '0;
      pair_base    <= '0;
      line_addr    <= '0;
      line_high_up <= '0;
      column       <= '0;
    end else if (run && !started) begin
      active       <= 1'b1;
      started      <= 1'b1;
      row_base     <= first_addr;
      pair_base    <= first_addr;
      line_addr    <= first_addr;
      line_high_up <= first_addr[ADDR_W-1:LOW_W] + 1'b1;
    end else if (handshake) begin
      if (row != LAST_ROW) begin
        row <= row + 1'b1;
        // Lines past the picture repeat the last one
        if (line != last_line) begin
          line <= line + 1'b1;
          if (line_low_sum[LOW_W]) begin
            line_addr    <= {line_high_up, line_low_sum[LOW_W-1:0]};
            line_high_up <= line_high_up + 1'b1;
          end else begin
            line_addr[LOW_W-1:0] <= line_low_sum[LOW_W-1:0];
          end
        end
      end else begin
        row      <= '0;
        mb_first <= mb_first + (single ? MB_STEP_ONE : MB_STEP_TWO);
        if (last_pair) begin
          mb_col       <= '0;
          mb_row       <= mb_row + 1'b1;
          column       <= '0;
          row_base     <= row_next_addr;
          pair_base    <= row_next_addr;
          line_addr    <= row_next_addr;
          line_high_up <= row_next_addr[ADDR_W-1:LOW_W] + 1'b1;
          row_line     <= row_line + PIC_DIM_W'($unsigned(ROWS));
          line         <= row_line + PIC_DIM_W'($unsigned(ROWS));
          if (mb_row + 1'b1 == geom.height_mbs) begin
            active <= 1'b0;
          end
        end else begin
          mb_col       <= mb_col + (MB_X_W + 1)'($unsigned(2));
          column       <= column + PIC_DIM_W'($unsigned(GROUP_BYTES));
          pair_base    <= pair_next_addr;
          line_addr    <= pair_next_addr;
          line_high_up <= pair_next_addr[ADDR_W-1:LOW_W] + 1'b1;
          line         <= row_line;
        end
      end
    end
  end

  // Bursts in flight and reserved landing space
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      outstanding <= '0;
      reserved    <= '0;
    end else begin
      outstanding <= outstanding + {{(OUTSTANDING_W - 1) {1'b0}}, handshake} -
                     {{(OUTSTANDING_W - 1) {1'b0}}, beat_last};
      reserved    <= reserved + (handshake ? {{(LAND_COUNT_W - BEAT_INDEX_W - 1) {1'b0}}, beats} : '0) -
                     LAND_COUNT_W'(rd.r_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Burst records and landing buffer
  // ---------------------------------------------------------------------------

  burst_t burst_push;
  burst_t burst_head;
  logic burst_pop;
  logic [LAND_COUNT_W-1:0] burst_count;
  logic burst_empty;
  logic burst_full;

  assign burst_push = '{
          slot: mb_first[SRC_SLOT_W-1:0],
          row: row,
          single: single,
          last_byte: last_byte,
          last_beat: BEAT_INDEX_W'(beats - 1'b1)
      };

  // Records stay until their beats leave the landing buffer
  pav_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(LAND_DEPTH)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (handshake),
      .push_data(burst_push),
      .pop      (burst_pop),
      .pop_data (burst_head),
      .empty    (burst_empty),
      .full     (burst_full),
      .count    (burst_count)
  );

  logic              land_pop;
  logic [DATA_W-1:0] land_data;
  logic              land_empty;
  logic              land_full;

  pav_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(LAND_DEPTH)
  ) u_landing (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (rd.r_valid),
      .push_data(rd.r_data[DATA_W-1:0]),
      .pop      (land_pop),
      .pop_data (land_data),
      .empty    (land_empty),
      .full     (land_full),
      .count    (land_count)
  );

  // ---------------------------------------------------------------------------
  // Row assembly
  // ---------------------------------------------------------------------------

  logic   [ GROUP_BYTES-1:0][7:0] assembly;
  logic   [ GROUP_BYTES-1:0][7:0] merged;
  logic   [BEAT_INDEX_W-1:0]      beat;
  logic                           burst_end;
  logic                           packed_valid;
  logic                           packed_free;
  burst_t                         packed_burst;
  logic   [ GROUP_BYTES-1:0][7:0] packed_bytes;
  logic                           out_valid;
  logic                           out_second;
  logic                           out_free;
  logic                           out_load;
  burst_t                         out_burst;
  logic   [ GROUP_BYTES-1:0][7:0] clamped;
  logic   [ GROUP_BYTES-1:0][7:0] out_bytes;

  assign burst_end   = (beat == burst_head.last_beat);
  assign out_free    = !out_valid || (row_taken && (out_second || out_burst.single));
  assign out_load    = packed_valid && out_free;
  assign packed_free = !packed_valid || out_load;
  assign land_pop    = !land_empty && (!burst_end || packed_free);
  assign burst_pop   = land_pop && burst_end;

  always_comb begin
    merged = assembly;
    merged[int'(beat)*BEAT_BYTES+:BEAT_BYTES] = {>>{land_data}};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      beat         <= '0;
      packed_valid <= 1'b0;
      out_valid    <= 1'b0;
      out_second   <= 1'b0;
    end else begin
      if (land_pop) begin
        beat <= burst_end ? '0 : beat + 1'b1;
      end
      if (burst_pop) begin
        packed_valid <= 1'b1;
      end else if (out_load) begin
        packed_valid <= 1'b0;
      end
      if (out_load) begin
        out_valid  <= 1'b1;
        out_second <= 1'b0;
      end else if (row_taken) begin
        if (out_second || out_burst.single) begin
          out_valid <= 1'b0;
        end else begin
          out_second <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (land_pop) begin
      assembly[int'(beat)*BEAT_BYTES+:BEAT_BYTES] <= {>>{land_data}};
    end
    if (burst_pop) begin
      packed_bytes <= merged;
      packed_burst <= burst_head;
    end
  end

  // ---------------------------------------------------------------------------
  // Column clamp
  // ---------------------------------------------------------------------------

  // The clamp has its own register stage, after the row is packed. Every
  // position reads the packed row, never another clamped position.
  always_comb begin
    for (int position = 0; position < GROUP_BYTES; position++) begin
      clamped[position] = packed_bytes[position];
      if (OFFSET_W'($unsigned(position)) > packed_burst.last_byte) begin
        if (CHROMA) begin
          clamped[position] = packed_bytes[{packed_burst.last_byte[OFFSET_W-1:1], 1'(position)}];
        end else begin
          clamped[position] = packed_bytes[packed_burst.last_byte];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_bytes <= clamped;
      out_burst <= packed_burst;
    end
  end

  assign row_valid = out_valid;
  assign row_slot  = out_burst.slot + SRC_SLOT_W'(out_second);
  assign row_index = MB_ROW_INDEX_W'(out_burst.row) + MB_ROW_INDEX_W'($unsigned(ROW_OFFSET));
  assign row_data  = out_second ? out_bytes[GROUP_BYTES-1:SLOT_BYTES] : out_bytes[SLOT_BYTES-1:0];

  // ---------------------------------------------------------------------------
  // Completed macroblocks
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      done_count <= '0;
    end else if (row_taken && (out_second || out_burst.single) && (out_burst.row == LAST_ROW)) begin
      done_count <= done_count + (out_burst.single ? MB_STEP_ONE : MB_STEP_TWO);
    end
  end

  assign busy = (outstanding != '0) || !land_empty || packed_valid || out_valid || (run && !started);

  logic unused;
  assign unused = ^{rd.r_resp, burst_empty, burst_full, burst_count, land_full, out_burst.last_byte,
                    out_burst.last_beat, geom};

endmodule
