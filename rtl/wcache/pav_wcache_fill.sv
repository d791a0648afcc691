// -----------------------------------------------------------------------------
// pav_wcache_fill.sv
// Reference window ring allocation, fill and release
// -----------------------------------------------------------------------------

module pav_wcache_fill
  import pav_pkg::*;
  import pav_wcache_pkg::*;
#(
    parameter  int SEARCH_RANGE_X = 64,
    parameter  int DATA_W         = 128,
    localparam int SLOTS          = (SEARCH_RANGE_X == 64) ? 20 : 16,
    localparam int RING_GROUPS    = SLOTS / 2,
    localparam int LOCAL_SLOTS    = SLOTS / BANKS,
    localparam int LUMA_ADDR_W    = $clog2(LOCAL_SLOTS * LUMA_ROWS),
    localparam int CHROMA_ADDR_W  = $clog2(LOCAL_SLOTS * CHROMA_ROWS),
    localparam int DEC_ADDR_W     = $clog2(LOCAL_SLOTS * DEC_ROWS)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    clear,
    input  logic                                    run,
    input  geom_t                                   geom,
    input  logic                [     MB_INDEX_W:0] s3_done,
           pav_axi_rd_if.client                     rd_luma,
           pav_axi_rd_if.client                     rd_chroma,
    // Slots that a read port is about to read
    input  logic                [        SLOTS-1:0] read_hold,
    // Ring writes
    output logic                                    luma_write,
    output logic                [       BANK_W-1:0] luma_bank,
    output logic                [        BANKS-1:0] luma_banks,
    output logic                [  LUMA_ADDR_W-1:0] luma_addr,
    output logic                [       SLOT_W-1:0] luma_data,
    output logic                [       SLOT_W-1:0] luma_mask,
    output logic                                    chroma_write,
    output logic                [       BANK_W-1:0] chroma_bank,
    output logic                [        BANKS-1:0] chroma_banks,
    output logic                [CHROMA_ADDR_W-1:0] chroma_addr,
    output logic                [       SLOT_W-1:0] chroma_data,
    output logic                [       SLOT_W-1:0] chroma_mask,
    output logic                                    dec_write,
    output logic                [       BANK_W-1:0] dec_bank,
    output logic                [   DEC_ADDR_W-1:0] dec_addr,
    output logic                [   DEC_SLOT_W-1:0] dec_data,
    // Ring state for the read ports
    output ring_tail_t                              tail,
    output logic                [    PIC_DIM_W-1:0] tail_line,
    output logic                [    PIC_DIM_W-1:0] tail_next_line,
    output logic                [  GROUP_INDEX_W:0] tail_groups_left,
    output logic                [        SLOTS-1:0] luma_filled,
    output logic                [        SLOTS-1:0] chroma_filled,
    output logic                [        SLOTS-1:0] release_mask,
    // Status
    output logic                                    wake,
    output logic                [GROUP_COUNT_W-1:0] alloc_count,
    output logic                [GROUP_COUNT_W-1:0] tail_count,
    output logic                                    release_now,
    output logic                [GROUP_COUNT_W-1:0] luma_issue_count,
    output logic                [GROUP_COUNT_W-1:0] chroma_issue_count,
    output logic                [    PIC_DIM_W-1:0] luma_request_line,
    output logic                [    PIC_DIM_W-1:0] luma_request_column,
    output logic                [    PIC_DIM_W-1:0] chroma_request_line,
    output logic                [    PIC_DIM_W-1:0] chroma_request_column
);

  // Macroblock columns on each side that MC can reach
  localparam int REACH = SEARCH_RANGE_X / MB_SIZE + 1;
  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam logic [GROUP_COUNT_W-1:0] RING_LIMIT = GROUP_COUNT_W'($unsigned(RING_GROUPS));
  localparam logic [SLOT_GROUP_W-1:0] LAST_SLOT_GROUP = SLOT_GROUP_W'($unsigned(RING_GROUPS - 1));

  // ---------------------------------------------------------------------------
  // Allocation in fetch order
  // ---------------------------------------------------------------------------

  logic [       MB_Y_W-1:0] head_row;
  logic [GROUP_INDEX_W-1:0] head_group;
  logic                     alloc_done;
  logic [GROUP_COUNT_W-1:0] resident;
  logic [GROUP_COUNT_W-1:0] limit;
  logic                     alloc;

  // A narrow picture holds at most one row of groups, so a column is never in
  // the ring twice.
  assign limit = (GROUP_COUNT_W'(geom.groups) < RING_LIMIT) ? GROUP_COUNT_W'(geom.groups) :
                                                              RING_LIMIT;
  assign resident = alloc_count - tail_count;
  assign alloc = run && !alloc_done && (resident < limit);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head_row    <= '0;
      head_group  <= '0;
      alloc_done  <= 1'b0;
      alloc_count <= '0;
    end else if (alloc) begin
      alloc_count <= alloc_count + 1'b1;
      if (head_group == GROUP_INDEX_W'(geom.groups - 1'b1)) begin
        head_group <= '0;
        head_row   <= head_row + 1'b1;
        if ((MB_Y_W + 1)'(head_row) + 1'b1 == geom.height_mbs) begin
          alloc_done <= 1'b1;
        end
      end else begin
        head_group <= head_group + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Release after S3
  // ---------------------------------------------------------------------------

  logic [MB_INDEX_W-1:0] tail_row_index;
  logic [      MB_X_W:0] last_user_column;
  logic [      MB_X_W:0] reach_column;
  logic [  MB_INDEX_W:0] last_user;
  logic [     SLOTS-1:0] tail_mask;
  logic [ SLOT_BITS-1:0] tail_slot;
  logic [2**SLOT_BITS-1:0] luma_slots_filled;
  logic [2**SLOT_BITS-1:0] chroma_slots_filled;
  logic                  tail_ready;
  logic                  release_due;
  logic                  release_pending;
  logic [  MB_INDEX_W:0] last_user_q;
  logic                  last_user_valid;

  assign tail_slot = SLOT_BITS'({1'b0, tail.slot_group, 1'b0});
  assign tail_mask = SLOTS'(2'b11) << tail_slot;
  assign reach_column = {1'b0, tail.group, 1'b1} + (MB_X_W + 1)'($unsigned(REACH));
  assign last_user_column = (reach_column < geom.width_mbs) ? reach_column : geom.width_mbs - 1'b1;
  assign last_user = (MB_INDEX_W + 1)'(tail_row_index) + (MB_INDEX_W + 1)'(last_user_column);

  // Slot numbers past the ring read as not filled
  assign luma_slots_filled = (2 ** SLOT_BITS)'(luma_filled);
  assign chroma_slots_filled = (2 ** SLOT_BITS)'(chroma_filled);
  assign tail_ready = (resident != '0) && luma_slots_filled[tail_slot] &&
      chroma_slots_filled[tail_slot];
  assign release_due = run && last_user_valid && tail_ready && (s3_done > last_user_q);

  // Last reader of the tail group, registered for timing and renewed after
  // every release
  always_ff @(posedge clk) begin
    if (!rst_n || clear || release_now) begin
      last_user_valid <= 1'b0;
    end else begin
      last_user_valid <= 1'b1;
    end
    last_user_q <= last_user;
  end

  // Ports stop mapping to the slots for one cycle, then the release waits for
  // the reads already mapped, so a slot is never refilled under a read.
  assign release_mask = release_pending ? tail_mask : '0;
  assign release_now  = release_pending && ((read_hold & tail_mask) == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      release_pending <= 1'b0;
      tail            <= '0;
      tail_count      <= '0;
      tail_row_index  <= '0;
      tail_line       <= '0;
      tail_next_line  <= PIC_DIM_W'($unsigned(MB_SIZE));
    end else if (release_now) begin
      release_pending <= 1'b0;
      tail_count <= tail_count + 1'b1;
      tail.slot_group <= (tail.slot_group == LAST_SLOT_GROUP) ? '0 : tail.slot_group + 1'b1;
      if (tail.group == GROUP_INDEX_W'(geom.groups - 1'b1)) begin
        tail.group     <= '0;
        tail.row       <= tail.row + 1'b1;
        tail_row_index <= tail_row_index + MB_INDEX_W'(geom.width_mbs);
        tail_line      <= tail_next_line;
        tail_next_line <= tail_next_line + PIC_DIM_W'($unsigned(MB_SIZE));
      end else begin
        tail.group <= tail.group + 1'b1;
      end
    end else if (release_due) begin
      release_pending <= 1'b1;
    end
  end

  // Groups from the tail to the end of its row, for the read ports
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_groups_left <= '0;
    end else if (!run || clear) begin
      tail_groups_left <= geom.groups;
    end else if (release_now) begin
      tail_groups_left <= (tail.group == GROUP_INDEX_W'(geom.groups - 1'b1)) ?
          geom.groups : tail_groups_left - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Filled flags
  // ---------------------------------------------------------------------------

  logic                    luma_group_filled;
  logic [SLOT_GROUP_W-1:0] luma_group_slot;
  logic                    chroma_group_filled;
  logic [SLOT_GROUP_W-1:0] chroma_group_slot;
  logic [       SLOTS-1:0] luma_set;
  logic [       SLOTS-1:0] chroma_set;
  logic [       SLOTS-1:0] cleared;

  assign luma_set = luma_group_filled ? SLOTS'(2'b11) << {luma_group_slot, 1'b0} : '0;
  assign chroma_set = chroma_group_filled ? SLOTS'(2'b11) << {chroma_group_slot, 1'b0} : '0;
  assign cleared = release_now ? tail_mask : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      luma_filled   <= '0;
      chroma_filled <= '0;
    end else begin
      luma_filled   <= (luma_filled & ~cleared) | luma_set;
      chroma_filled <= (chroma_filled & ~cleared) | chroma_set;
    end
  end

  // ---------------------------------------------------------------------------
  // Planes
  // ---------------------------------------------------------------------------

  logic luma_pending;
  logic luma_busy;
  logic chroma_pending;
  logic chroma_busy;

  pav_wcache_fill_plane #(
      .CHROMA        (1'b0),
      .SEARCH_RANGE_X(SEARCH_RANGE_X),
      .DATA_W        (DATA_W)
  ) u_luma (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .run              (run),
      .geom             (geom),
      .alloc_count      (alloc_count),
      .rd               (rd_luma),
      .write_valid      (luma_write),
      .write_bank       (luma_bank),
      .write_banks      (luma_banks),
      .write_addr       (luma_addr),
      .write_data       (luma_data),
      .write_mask       (luma_mask),
      .dec_valid        (dec_write),
      .dec_bank         (dec_bank),
      .dec_addr         (dec_addr),
      .dec_data         (dec_data),
      .group_filled     (luma_group_filled),
      .group_filled_slot(luma_group_slot),
      .request_pending  (luma_pending),
      .busy             (luma_busy),
      .issue_count      (luma_issue_count),
      .request_line     (luma_request_line),
      .request_column   (luma_request_column)
  );

  // Chroma has no decimated window
  logic                  chroma_dec_valid;
  logic [    BANK_W-1:0] chroma_dec_bank;
  logic [DEC_ADDR_W-1:0] chroma_dec_addr;
  logic [DEC_SLOT_W-1:0] chroma_dec_data;

  pav_wcache_fill_plane #(
      .CHROMA        (1'b1),
      .SEARCH_RANGE_X(SEARCH_RANGE_X),
      .DATA_W        (DATA_W)
  ) u_chroma (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .run              (run),
      .geom             (geom),
      .alloc_count      (alloc_count),
      .rd               (rd_chroma),
      .write_valid      (chroma_write),
      .write_bank       (chroma_bank),
      .write_banks      (chroma_banks),
      .write_addr       (chroma_addr),
      .write_data       (chroma_data),
      .write_mask       (chroma_mask),
      .dec_valid        (chroma_dec_valid),
      .dec_bank         (chroma_dec_bank),
      .dec_addr         (chroma_dec_addr),
      .dec_data         (chroma_dec_data),
      .group_filled     (chroma_group_filled),
      .group_filled_slot(chroma_group_slot),
      .request_pending  (chroma_pending),
      .busy             (chroma_busy),
      .issue_count      (chroma_issue_count),
      .request_line     (chroma_request_line),
      .request_column   (chroma_request_column)
  );

  assign wake = alloc || luma_pending || chroma_pending || luma_busy || chroma_busy ||
                release_due || release_pending;

  logic unused;
  assign unused = ^{chroma_dec_valid, chroma_dec_bank, chroma_dec_addr, chroma_dec_data};

endmodule
