// -----------------------------------------------------------------------------
// pav_wcache_fill_plane.sv
// Window fill requests and ring writes for one plane
// -----------------------------------------------------------------------------

module pav_wcache_fill_plane
  import pav_pkg::*;
  import pav_wcache_pkg::*;
#(
    parameter  bit CHROMA         = 1'b0,
    parameter  int SEARCH_RANGE_X = 64,
    parameter  int DATA_W         = 128,
    localparam int SLOTS          = (SEARCH_RANGE_X == 64) ? 20 : 16,
    localparam int RING_GROUPS    = SLOTS / 2,
    localparam int LOCAL_SLOTS    = SLOTS / BANKS,
    localparam int ROWS           = CHROMA ? CHROMA_ROWS : LUMA_ROWS,
    localparam int DEPTH          = LOCAL_SLOTS * ROWS,
    localparam int ADDR_W_RAM     = $clog2(DEPTH),
    localparam int DEC_DEPTH      = LOCAL_SLOTS * DEC_ROWS,
    localparam int DEC_ADDR_W     = $clog2(DEC_DEPTH)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    clear,
    input  logic                                    run,
    input  geom_t                                   geom,
    input  logic                [GROUP_COUNT_W-1:0] alloc_count,
           pav_axi_rd_if.client                     rd,
    // Ring write
    output logic                                    write_valid,
    output logic                [       BANK_W-1:0] write_bank,
    output logic                [        BANKS-1:0] write_banks,
    output logic                [   ADDR_W_RAM-1:0] write_addr,
    output logic                [       SLOT_W-1:0] write_data,
    output logic                [       SLOT_W-1:0] write_mask,
    // Decimated window write, luma only
    output logic                                    dec_valid,
    output logic                [       BANK_W-1:0] dec_bank,
    output logic                [   DEC_ADDR_W-1:0] dec_addr,
    output logic                [   DEC_SLOT_W-1:0] dec_data,
    // Group complete
    output logic                                    group_filled,
    output logic                [ SLOT_GROUP_W-1:0] group_filled_slot,
    // Status
    output logic                                    request_pending,
    output logic                                    busy,
    output logic                [GROUP_COUNT_W-1:0] issue_count,
    output logic                [    PIC_DIM_W-1:0] request_line,
    output logic                [    PIC_DIM_W-1:0] request_column
);

  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int BEATS_PER_SLOT = SLOT_BYTES / BEAT_BYTES;
  localparam int BEAT_INDEX_W = (2 * BEATS_PER_SLOT > 1) ? $clog2(2 * BEATS_PER_SLOT) : 1;
  localparam int CAP = CHROMA ? WIN_CHROMA_CAP : WIN_LUMA_CAP;
  localparam int OUTSTANDING_W = $clog2(CAP + 1);
  localparam int DEC_PER_BEAT = BEAT_BYTES / 4;
  localparam int DEC_PER_GROUP = 2 * DEC_SLOT_SAMPLES;
  localparam int WIDE_W = 16;
  localparam int DEC_SHIFT = $clog2(DEC_PER_BEAT);
  localparam logic [OUTSTANDING_W-1:0] OUTSTANDING_MAX = OUTSTANDING_W'($unsigned(CAP));
  localparam logic [SLOT_GROUP_W-1:0] LAST_SLOT_GROUP = SLOT_GROUP_W'($unsigned(RING_GROUPS - 1));
  localparam logic [WIDE_W-1:0] SLOT_ROWS = WIDE_W'($unsigned(ROWS));
  localparam logic [WIDE_W-1:0] SLOT_DEC_ROWS = WIDE_W'($unsigned(DEC_ROWS));
  localparam logic [AXI_LEN_W-1:0] SINGLE_LEN = AXI_LEN_W'($unsigned(BEATS_PER_SLOT - 1));
  localparam logic [AXI_LEN_W-1:0] GROUP_LEN = AXI_LEN_W'($unsigned(2 * BEATS_PER_SLOT - 1));
  localparam int LOW_W = STRIDE_W;
  localparam int HIGH_W = ADDR_W - LOW_W;

  // Burst record, returned data is matched in request order
  typedef struct packed {
    logic [SLOT_GROUP_W-1:0] slot_group;
    logic [ROW_INDEX_W-1:0]  row;
    logic                    single;
    logic                    last;
  } burst_t;

  // ---------------------------------------------------------------------------
  // Band shape per macroblock row
  // ---------------------------------------------------------------------------

  // Rows above the picture are not stored
  function automatic logic [ROW_INDEX_W-1:0] first_row(input logic [MB_Y_W-1:0] row_of_mbs);
    logic [ROW_INDEX_W-1:0] above;
    above = '0;
    if (row_of_mbs < MB_Y_W'($unsigned(3))) begin
      above = ROW_INDEX_W'($unsigned(BAND_ABOVE)) - {1'b0, row_of_mbs[1:0], 4'b0000};
    end
    return CHROMA ? above >> 1 : above;
  endfunction

  function automatic logic [ROW_INDEX_W-1:0] last_row(input logic [MB_Y_W-1:0] row_of_mbs,
                                                      input logic [MB_Y_W:0] height_mbs);
    logic [MB_Y_W:0] rows_left;
    rows_left = height_mbs - {1'b0, row_of_mbs};
    if (rows_left >= (MB_Y_W + 1)'($unsigned(4))) return ROW_INDEX_W'($unsigned(ROWS - 1));
    if (CHROMA) return ROW_INDEX_W'({rows_left[1:0], 3'b000} + 17);
    return ROW_INDEX_W'({rows_left[1:0], 4'b0000} + 35);
  endfunction

  // ---------------------------------------------------------------------------
  // Request sequencer
  // ---------------------------------------------------------------------------

  logic                     active;
  logic                     started;
  logic [       MB_Y_W-1:0] mb_row;
  logic [GROUP_INDEX_W-1:0] group;
  logic [ SLOT_GROUP_W-1:0] slot_group;
  logic [       ADDR_W-1:0] band_addr;
  logic [    PIC_DIM_W-1:0] column_offset;
  logic [       ADDR_W-1:0] line_addr;
  logic [    PIC_DIM_W-1:0] line;
  logic [    PIC_DIM_W-1:0] band_line;
  logic [  ROW_INDEX_W-1:0] row;
  logic [  ROW_INDEX_W-1:0] row_last;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic                     single;
  logic                     last_group_of_row;
  logic                     handshake;
  logic                     beat_last;
  logic [       ADDR_W-1:0] stride;
  logic [       ADDR_W-1:0] band_step;
  logic [       ADDR_W-1:0] group_addr;
  logic [    PIC_DIM_W-1:0] band_line_step;
  logic [       MB_Y_W-1:0] next_mb_row;
  logic [       ADDR_W-1:0] group_next_addr;
  logic [       ADDR_W-1:0] band_next_addr;
  logic [          LOW_W:0] band_low_sum;
  logic [       HIGH_W-1:0] band_high_sum;
  logic [       ADDR_W-1:0] first_addr;
  logic [          LOW_W:0] line_low_sum;
  logic [       HIGH_W-1:0] line_high_up;

  assign stride            = ADDR_W'(geom.pic_stride);
  assign last_group_of_row = (group == GROUP_INDEX_W'(geom.groups - 1'b1));
  assign single            = last_group_of_row && geom.width_mbs[0];
  assign next_mb_row       = mb_row + 1'b1;

  // Band start moves by 0, 12 or 16 luma lines (0, 6 or 8 chroma lines).
  // The step for the next row is registered, so the row change sees one adder.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      band_step      <= '0;
      band_line_step <= '0;
    end else if (next_mb_row == MB_Y_W'($unsigned(3))) begin
      band_step      <= CHROMA ? (stride << 2) + (stride << 1) : (stride << 3) + (stride << 2);
      band_line_step <= PIC_DIM_W'(CHROMA ? 6 : 12);
    end else if (next_mb_row > MB_Y_W'($unsigned(3))) begin
      band_step      <= CHROMA ? (stride << 3) : (stride << 4);
      band_line_step <= PIC_DIM_W'(CHROMA ? 8 : 16);
    end else begin
      band_step      <= '0;
      band_line_step <= '0;
    end
  end

  // Next group and band addresses, registered. A group takes at least eight
  // requests, so both are settled long before the sequencer loads them. The
  // band sum is split into halves over two cycles for the same reason.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_next_addr <= '0;
      band_low_sum    <= '0;
      band_high_sum   <= '0;
      band_next_addr  <= '0;
    end else begin
      group_next_addr <= group_addr + $unsigned(GROUP_BYTES);
      band_low_sum <= {1'b0, band_addr[LOW_W-1:0]} + {1'b0, band_step[LOW_W-1:0]};
      band_high_sum <= band_addr[ADDR_W-1:LOW_W] + band_step[ADDR_W-1:LOW_W];
      band_next_addr <= {band_high_sum + HIGH_W'(band_low_sum[LOW_W]), band_low_sum[LOW_W-1:0]};
    end
  end

  // The stride is added to the low half only, and the carry picks the high
  // half or its registered increment, to keep the line step short
  assign first_addr = CHROMA ? geom.ref_chroma : geom.ref_luma;
  assign line_low_sum = {1'b0, line_addr[LOW_W-1:0]} + {1'b0, geom.pic_stride};

  assign request_pending = active && (issue_count != alloc_count) &&
                           (outstanding != OUTSTANDING_MAX);

  // No request while in reset, also before its first clock edge
  assign rd.ar_valid = request_pending && rst_n;
  assign rd.ar_addr = line_addr;
  assign rd.ar_len = single ? SINGLE_LEN : GROUP_LEN;
  assign handshake = rd.ar_valid && rd.ar_ready;
  assign beat_last = rd.r_valid && rd.r_last;
  assign request_line = line;
  assign request_column = column_offset;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active        <= 1'b0;
      started       <= 1'b0;
      mb_row        <= '0;
      group         <= '0;
      slot_group    <= '0;
      issue_count   <= '0;
      band_addr     <= '0;
      group_addr    <= '0;
      band_line     <= '0;
      column_offset <= '0;
      line_addr     <= '0;
      line_high_up  <= '0;
      line          <= '0;
      row           <= '0;
      row_last      <= '0;
    end else if (run && !started) begin
      // First group of the frame
      active        <= 1'b1;
      started       <= 1'b1;
      band_addr     <= first_addr;
      group_addr    <= first_addr;
      band_line     <= '0;
      line_addr     <= first_addr;
      line_high_up  <= first_addr[ADDR_W-1:LOW_W] + 1'b1;
      line          <= '0;
      column_offset <= '0;
      row           <= first_row('0);
      row_last      <= last_row('0, geom.height_mbs);
    end else if (handshake) begin
      if (row != row_last) begin
        row  <= row + 1'b1;
        line <= line + 1'b1;
        if (line_low_sum[LOW_W]) begin
          line_addr    <= {line_high_up, line_low_sum[LOW_W-1:0]};
          line_high_up <= line_high_up + 1'b1;
        end else begin
          line_addr[LOW_W-1:0] <= line_low_sum[LOW_W-1:0];
        end
      end else begin
        issue_count <= issue_count + 1'b1;
        slot_group  <= (slot_group == LAST_SLOT_GROUP) ? '0 : slot_group + 1'b1;
        if (last_group_of_row) begin
          mb_row        <= next_mb_row;
          group         <= '0;
          column_offset <= '0;
          band_addr     <= band_next_addr;
          group_addr    <= band_next_addr;
          band_line     <= band_line + band_line_step;
          line_addr     <= band_next_addr;
          line_high_up  <= band_next_addr[ADDR_W-1:LOW_W] + 1'b1;
          line          <= band_line + band_line_step;
          row           <= first_row(next_mb_row);
          row_last      <= last_row(next_mb_row, geom.height_mbs);
          if ((MB_Y_W + 1)'(next_mb_row) == geom.height_mbs) begin
            active <= 1'b0;
          end
        end else begin
          group         <= group + 1'b1;
          column_offset <= column_offset + PIC_DIM_W'($unsigned(GROUP_BYTES));
          group_addr    <= group_next_addr;
          line_addr     <= group_next_addr;
          line_high_up  <= group_next_addr[ADDR_W-1:LOW_W] + 1'b1;
          line          <= band_line;
          row           <= first_row(mb_row);
        end
      end
    end
  end

  // Bursts in flight
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(handshake) - OUTSTANDING_W'(beat_last);
    end
  end

  // ---------------------------------------------------------------------------
  // Burst records
  // ---------------------------------------------------------------------------

  burst_t burst_push;
  burst_t burst_head;
  logic burst_empty;
  logic burst_full;
  logic [$clog2(CAP+1)-1:0] burst_count;

  assign burst_push = '{
          slot_group: slot_group,
          row: row,
          single: single,
          last: (row == row_last)
      };

  pav_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(CAP)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (handshake),
      .push_data(burst_push),
      .pop      (beat_last),
      .pop_data (burst_head),
      .empty    (burst_empty),
      .full     (burst_full),
      .count    (burst_count)
  );

  // ---------------------------------------------------------------------------
  // Returned beats
  // ---------------------------------------------------------------------------

  logic   [BEAT_INDEX_W-1:0] beat;
  logic                      beat_valid;
  logic   [      DATA_W-1:0] beat_data;
  logic   [BEAT_INDEX_W-1:0] beat_index;
  logic                      beat_group_done;
  burst_t                    beat_burst;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      beat       <= '0;
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= rd.r_valid;
      if (rd.r_valid) begin
        beat <= rd.r_last ? '0 : beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd.r_valid) begin
      beat_data       <= rd.r_data[DATA_W-1:0];
      beat_index      <= beat;
      beat_burst      <= burst_head;
      beat_group_done <= burst_head.last && rd.r_last;
    end
  end

  // ---------------------------------------------------------------------------
  // Ring write
  // ---------------------------------------------------------------------------

  logic [SLOT_INDEX_W-1:0] write_slot;
  logic                    beat_column;
  logic [BEAT_INDEX_W-1:0] beat_in_slot;

  if (BEATS_PER_SLOT == 1) begin : g_wide
    assign beat_column  = beat_index[0];
    assign beat_in_slot = '0;
    assign write_data   = beat_data;
    assign write_mask   = '1;
  end else begin : g_narrow
    assign beat_column = beat_index[BEAT_INDEX_W-1];
    assign beat_in_slot = BEAT_INDEX_W'(beat_index[0]);
    assign write_data = {beat_data, beat_data};
    assign write_mask   = beat_index[0] ? {{DATA_W{1'b1}}, {DATA_W{1'b0}}} :
                                          {{DATA_W{1'b0}}, {DATA_W{1'b1}}};
  end

  // The bank of the next beat is also kept one-hot in a register, because the
  // bank arbitration of the read ports starts from it
  logic              next_column;
  logic [BANK_W-1:0] next_bank;

  assign next_column = (BEATS_PER_SLOT == 1) ? beat[0] : beat[BEAT_INDEX_W-1];
  assign next_bank   = BANK_W'({burst_head.slot_group, next_column});

  always_ff @(posedge clk) begin
    if (!rst_n || clear || !rd.r_valid) begin
      write_banks <= '0;
    end else begin
      write_banks <= BANKS'(1'b1) << next_bank;
    end
  end

  assign write_slot = {beat_burst.slot_group, beat_column};
  assign write_valid = beat_valid;
  assign write_bank = write_slot[BANK_W-1:0];
  assign write_addr = ADDR_W_RAM'(WIDE_W'(write_slot[SLOT_INDEX_W-1:BANK_W]) * SLOT_ROWS +
                                  WIDE_W'(beat_burst.row));

  assign group_filled = beat_valid && beat_group_done;
  assign group_filled_slot = beat_burst.slot_group;

  assign busy = (outstanding != '0) || beat_valid || (run && !started);

  // ---------------------------------------------------------------------------
  // Decimation
  // ---------------------------------------------------------------------------

  if (!CHROMA) begin : g_dec
    logic [         DEC_PER_BEAT-1:0][DEC_SUM_W-1:0] row_sum;
    logic [        DEC_PER_GROUP-1:0][DEC_SUM_W-1:0] block_sum;
    logic [        DEC_PER_GROUP-1:0][DEC_SUM_W-1:0] block_total;
    logic [$clog2(DEC_PER_GROUP)-1:0]                first_position;
    logic                                            quad_first;
    logic                                            quad_last;
    logic                                            column_done;

    assign first_position = {beat_index, {DEC_SHIFT{1'b0}}};
    assign quad_first = (beat_burst.row[1:0] == 2'd0);
    assign quad_last = (beat_burst.row[1:0] == 2'd3);
    assign column_done = (beat_in_slot == BEAT_INDEX_W'($unsigned(BEATS_PER_SLOT - 1)));

    // Four samples across per decimated position
    always_comb begin
      for (int position = 0; position < DEC_PER_BEAT; position++) begin
        row_sum[position] = DEC_SUM_W'(beat_data[position*32+:8]) +
                            DEC_SUM_W'(beat_data[position*32+8+:8]) +
                            DEC_SUM_W'(beat_data[position*32+16+:8]) +
                            DEC_SUM_W'(beat_data[position*32+24+:8]);
      end
    end

    // Block sums with this beat added
    always_comb begin
      block_total = block_sum;
      for (int position = 0; position < DEC_PER_BEAT; position++) begin
        block_total[int'(first_position)+position] =
            (quad_first ? '0 : block_sum[int'(first_position)+position]) + row_sum[position];
      end
    end

    always_ff @(posedge clk) begin
      if (beat_valid) begin
        block_sum <= block_total;
      end
    end

    logic [DEC_SUM_W-1:0] rounded[DEC_SLOT_SAMPLES];

    always_comb begin
      for (int sample = 0; sample < DEC_SLOT_SAMPLES; sample ++) begin
        rounded[sample] = block_total[int'(beat_column)*DEC_SLOT_SAMPLES+sample] + DEC_SUM_W'($unsigned(
            8));
        dec_data[sample*8+:8] = rounded[sample][DEC_SUM_W-1:4];
      end
    end

    assign dec_valid = beat_valid && quad_last && column_done;
    assign dec_bank = write_slot[BANK_W-1:0];
    assign dec_addr = DEC_ADDR_W'(WIDE_W'(write_slot[SLOT_INDEX_W-1:BANK_W]) * SLOT_DEC_ROWS +
                                  WIDE_W'(beat_burst.row[ROW_INDEX_W-1:2]));
  end else begin : g_no_dec
    assign dec_valid = 1'b0;
    assign dec_bank  = '0;
    assign dec_addr  = '0;
    assign dec_data  = '0;
  end

  // Response codes are handled by the engine
  logic unused;
  assign unused = ^{rd.r_resp, burst_empty, burst_full, burst_count, beat_in_slot,
                    beat_burst.single, beat_burst.last, geom};

endmodule
