// -----------------------------------------------------------------------------
// pav_wcache_port.sv
// Window read port with edge clamping and slot mapping
// -----------------------------------------------------------------------------

module pav_wcache_port
  import pav_pkg::*;
  import pav_wcache_pkg::*;
#(
    parameter bit DEC = 1'b0,
    parameter int SEARCH_RANGE_X = 64,
    localparam int SLOTS = (SEARCH_RANGE_X == 64) ? 20 : 16,
    localparam int RING_GROUPS = SLOTS / 2,
    localparam int LOCAL_SLOTS = SLOTS / BANKS,
    localparam int COL_SHIFT = DEC ? 2 : 4,
    localparam int COL_SAMPLES = 1 << COL_SHIFT,
    localparam int WORD_W = COL_SAMPLES * 8,
    localparam int OUT_BYTES = DEC ? DEC_READ_BYTES : WIN_READ_BYTES,
    localparam int MAX_COLS = DEC ? 5 : 3,
    localparam int BUF_BYTES = MAX_COLS * COL_SAMPLES,
    localparam int BANK_ADDR_W = DEC ? $clog2(
        LOCAL_SLOTS * DEC_ROWS
    ) : $clog2(
        LOCAL_SLOTS * LUMA_ROWS
    )
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           clear,
    input  geom_t                                          geom,
    input  ring_tail_t                                     tail,
    input  logic        [  PIC_DIM_W-1:0]                  tail_line,
    input  logic        [  PIC_DIM_W-1:0]                  tail_next_line,
    input  logic        [GROUP_INDEX_W:0]                  tail_groups_left,
    input  logic        [      SLOTS-1:0]                  luma_filled,
    input  logic        [      SLOTS-1:0]                  chroma_filled,
    input  logic        [      SLOTS-1:0]                  release_mask,
    // Reader
    input  logic                                           req_valid,
    output logic                                           req_ready,
    input  logic                                           req_chroma,
    input  logic signed [WIN_COORD_W-1:0]                  req_x,
    input  logic signed [WIN_COORD_W-1:0]                  req_y,
    output logic                                           resp_valid,
    output logic        [OUT_BYTES*8-1:0]                  resp_data,
    // Banks
    output logic                                           bank_request,
    output logic                                           bank_chroma,
    output logic        [      BANKS-1:0]                  bank_need,
    output logic        [      BANKS-1:0][BANK_ADDR_W-1:0] bank_addr,
    input  logic                                           bank_grant,
    input  logic        [      BANKS-1:0][     WORD_W-1:0] bank_rdata,
    // Ring protection and checks
    output logic        [      SLOTS-1:0]                  hold,
    output logic                                           issue,
    output logic        [      SLOTS-1:0]                  issue_slots,
    output logic                                           busy
);

  localparam int BASE_W = 9;
  localparam int HI_W = 7;
  localparam int WIDE_W = 16;
  localparam int COUNT_W = 3;
  localparam int DIST_W = GROUP_INDEX_W + 2;

  // Unsigned and signed constants of the widths they meet
  localparam logic [SLOT_GROUP_W:0] GROUP_WRAP = (SLOT_GROUP_W + 1)'($unsigned(RING_GROUPS));
  localparam logic [SLOT_INDEX_W:0] SLOT_WRAP = (SLOT_INDEX_W + 1)'($unsigned(SLOTS));
  localparam logic [DIST_W-1:0] DISTANCE_LIMIT = DIST_W'($unsigned(RING_GROUPS));
  localparam logic [COUNT_W-1:0] COL_LAST = COUNT_W'($unsigned(MAX_COLS - 1));
  localparam logic signed [BASE_W:0] POSITION_ZERO = (BASE_W + 1)'(0);
  localparam logic signed [BASE_W:0] POSITION_ONE = (BASE_W + 1)'(1);
  localparam int SLOT_BITS = $clog2(SLOTS);

  typedef struct packed {
    logic                     chroma;
    logic signed [BAND_W-1:0] y_band;      // clamped line plus the band offset
    logic [MB_X_W-1:0]        col_first;
    logic [GROUP_INDEX_W-1:0] group_last;
    logic [COUNT_W-1:0]       col_last;    // columns minus one
    logic signed [BASE_W-1:0] base;        // first sample minus the first column
    logic [HI_W-1:0]          hi;          // last picture sample in the buffer
  } clamped_t;

  typedef struct packed {
    logic                    next;        // column group of the row after the tail's
    logic [SLOT_INDEX_W-1:0] slot_first;
    logic [ROW_INDEX_W-1:0]  row_index;
    logic                    placed;      // resident and inside the band
  } location_t;

  typedef struct packed {
    logic                              ok;
    logic [BANKS-1:0]                  need;
    logic [BANKS-1:0][BANK_ADDR_W-1:0] addr;
    logic [BANK_W-1:0]                 bank_first;
    logic [SLOTS-1:0]                  slots;
    logic                              two_pass;
  } map_t;

  // ---------------------------------------------------------------------------
  // Clamp to the coded picture
  // ---------------------------------------------------------------------------

  localparam int COORD_W = WIN_COORD_W + 2;
  typedef logic signed [COORD_W-1:0] coord_t;

  localparam coord_t READ_SPAN = coord_t'(OUT_BYTES - 1);
  localparam coord_t BASE_LOW = coord_t'(-OUT_BYTES);
  localparam coord_t BASE_HIGH = coord_t'(BUF_BYTES - 2);
  localparam coord_t ONE = coord_t'(1);
  localparam coord_t ZERO = coord_t'(0);

  localparam int SPAN_W = COL_SHIFT + 3;
  localparam logic [SPAN_W-1:0] SPAN = SPAN_W'($unsigned(OUT_BYTES - 1));
  localparam logic [COUNT_W-1:0] COLS_ALIGNED = COUNT_W'($unsigned(OUT_BYTES / COL_SAMPLES - 1));
  localparam logic [HI_W-1:0] HI_MAX = HI_W'($unsigned(BUF_BYTES - 1));

  function automatic coord_t to_coord(input logic [PIC_DIM_W-1:0] value);
    return $signed({{(COORD_W - PIC_DIM_W) {1'b0}}, value});
  endfunction

  // Limits of the frame, registered so that no request path starts at the
  // frame geometry
  typedef struct packed {
    coord_t            x_limit;
    coord_t            y_limit_luma;
    coord_t            y_limit_chroma;
    logic [MB_X_W-1:0] col_limit;
  } limits_t;

  limits_t limits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limits <= '0;
    end else if (DEC) begin
      limits.x_limit        <= to_coord(geom.coded_width >> 2) - ONE;
      limits.y_limit_luma   <= to_coord(geom.coded_height >> 2) - ONE;
      limits.y_limit_chroma <= to_coord(geom.coded_height >> 2) - ONE;
      limits.col_limit      <= MB_X_W'(geom.width_mbs - 1'b1);
    end else begin
      limits.x_limit        <= to_coord(geom.coded_width) - ONE;
      limits.y_limit_luma   <= to_coord(geom.coded_height) - ONE;
      limits.y_limit_chroma <= to_coord(geom.coded_height >> 1) - ONE;
      limits.col_limit      <= MB_X_W'(geom.width_mbs - 1'b1);
    end
  end

  // Requests are registered before the clamp, so no path starts at a reader.
  // A second register takes a request while the first waits, so the ready
  // output is a register and the bank grant never reaches the reader.
  logic                          taken_valid;
  logic                          taken_chroma;
  logic signed [WIN_COORD_W-1:0] taken_x;
  logic signed [WIN_COORD_W-1:0] taken_y;
  logic                          skid_valid;
  logic                          skid_chroma;
  logic signed [WIN_COORD_W-1:0] skid_x;
  logic signed [WIN_COORD_W-1:0] skid_y;
  logic                          accept;
  logic                          taken_free;

  clamped_t                      request_clamped;
  coord_t                        x_first;
  coord_t                        y_first;
  coord_t                        y_limit;
  coord_t                        y_clamped;
  coord_t                        parity;
  logic                          left;
  logic                          right;
  logic        [     MB_X_W-1:0] col_inside;
  logic        [     MB_X_W-1:0] room;
  logic        [     MB_X_W-1:0] col_reach;
  logic        [     SPAN_W-1:0] span_end;
  logic        [    COUNT_W-1:0] wanted;

  // Columns are found from the first sample alone. Past the right edge every
  // sample is the last one, and before the left edge the span ends early.
  always_comb begin
    x_first = coord_t'(taken_x);
    y_first = coord_t'(taken_y);
    parity = x_first & ONE;
    left = x_first < ZERO;
    right = x_first > limits.x_limit;
    col_inside = MB_X_W'($unsigned(x_first >>> COL_SHIFT));
    span_end = SPAN_W'($unsigned(x_first)) + SPAN;

    request_clamped.chroma = !DEC && taken_chroma;
    if (left) begin
      request_clamped.col_first = '0;
      wanted = (x_first < -READ_SPAN) ? '0 : COUNT_W'(span_end >> COL_SHIFT);
      request_clamped.base = (x_first < BASE_LOW) ? BASE_W'(BASE_LOW + parity) : BASE_W'(x_first);
    end else if (right) begin
      request_clamped.col_first = limits.col_limit;
      wanted = '0;
      request_clamped.base = BASE_W'(BASE_HIGH + parity);
    end else begin
      request_clamped.col_first = col_inside;
      wanted = COLS_ALIGNED + COUNT_W'(x_first[COL_SHIFT-1:0] != '0);
      request_clamped.base = BASE_W'($signed({1'b0, x_first[COL_SHIFT-1:0]}));
    end

    // Columns left in the picture set the count and the last sample
    room = limits.col_limit - request_clamped.col_first;
    col_reach = request_clamped.col_first + MB_X_W'(wanted);
    request_clamped.col_last = (room < MB_X_W'(wanted)) ? COUNT_W'(room) : wanted;
    request_clamped.group_last = GROUP_INDEX_W'(((room < MB_X_W'(wanted)) ? limits.col_limit :
                                                  col_reach) >> 1);
    request_clamped.hi = (room >= MB_X_W'($unsigned(MAX_COLS - 1))) ? HI_MAX :
        HI_W'(WIDE_W'({room[COUNT_W-1:0], {COL_SHIFT{1'b1}}}));

    y_limit = (DEC || !taken_chroma) ? limits.y_limit_luma : limits.y_limit_chroma;
    y_clamped = (y_first < ZERO) ? ZERO : (y_first > y_limit) ? y_limit : y_first;
    if (DEC) begin
      request_clamped.y_band = BAND_W'(y_clamped + coord_t'(BAND_ABOVE / 4));
    end else if (taken_chroma) begin
      request_clamped.y_band = BAND_W'(y_clamped + coord_t'(BAND_ABOVE / 2));
    end else begin
      request_clamped.y_band = BAND_W'(y_clamped + coord_t'(BAND_ABOVE));
    end
  end

  // ---------------------------------------------------------------------------
  // Slot mapping, in two steps to keep each cycle short
  // ---------------------------------------------------------------------------

  // The oldest group of a column at or after the tail holds the column. Its
  // band must contain the line, otherwise the read waits for the next row.
  // verilator lint_off UNUSEDSIGNAL
  // The sample offsets of the request are not needed to place it
  function automatic location_t locate(input clamped_t request);
    // verilator lint_on UNUSEDSIGNAL
    location_t                     result;
    logic        [GROUP_INDEX_W:0] group_first;
    logic        [GROUP_INDEX_W:0] group_last;
    logic                          next_last;
    logic        [ SLOT_GROUP_W:0] distance;
    logic        [     DIST_W-1:0] distance_last;
    logic        [ SLOT_GROUP_W:0] slot_group_sum;
    logic signed [     BAND_W-1:0] row_same;
    logic signed [     BAND_W-1:0] row_next;
    logic signed [     BAND_W-1:0] row;
    logic        [ROW_INDEX_W-1:0] rows;

    group_first = request.col_first >> 1;
    group_last = {1'b0, request.group_last};
    result.next = group_first < (GROUP_INDEX_W + 1)'(tail.group);
    next_last = group_last < (GROUP_INDEX_W + 1)'(tail.group);

    // Only the low bits are needed, a distance past the ring is never placed
    distance = (SLOT_GROUP_W + 1)'(result.next ? DIST_W'(group_first) + DIST_W'(tail_groups_left) :
                                                 DIST_W'(group_first) - DIST_W'(tail.group));
    distance_last = next_last ? DIST_W'(group_last) + DIST_W'(tail_groups_left) :
        DIST_W'(group_last) - DIST_W'(tail.group);

    slot_group_sum = (SLOT_GROUP_W + 1)'(tail.slot_group) + distance;
    if (slot_group_sum >= GROUP_WRAP) begin
      slot_group_sum = slot_group_sum - GROUP_WRAP;
    end
    result.slot_first = SLOT_INDEX_W'({slot_group_sum, request.col_first[0]});

    // Both bands are tried at once, the group picks one
    if (DEC) begin
      rows     = ROW_INDEX_W'(DEC_ROWS);
      row_same = request.y_band - $signed(BAND_W'(tail_line >> 2));
      row_next = request.y_band - $signed(BAND_W'(tail_next_line >> 2));
    end else if (request.chroma) begin
      rows     = ROW_INDEX_W'(CHROMA_ROWS);
      row_same = request.y_band - $signed(BAND_W'(tail_line >> 1));
      row_next = request.y_band - $signed(BAND_W'(tail_next_line >> 1));
    end else begin
      rows     = ROW_INDEX_W'(LUMA_ROWS);
      row_same = request.y_band - $signed(BAND_W'(tail_line));
      row_next = request.y_band - $signed(BAND_W'(tail_next_line));
    end
    row = result.next ? row_next : row_same;
    result.row_index = ROW_INDEX_W'($unsigned(row));
    result.placed = (row >= 0) && (row < $signed(BAND_W'(rows))) && (result.next == next_last) &&
        (distance_last < DISTANCE_LIMIT);
    return result;
  endfunction

  // First bank row of a slot, the slot's place in its bank times its rows
  function automatic logic [WIDE_W-1:0] slot_base(input logic [SLOT_INDEX_W-BANK_W:0] place,
                                                  input logic chroma);
    if (DEC) return WIDE_W'(place) * WIDE_W'($unsigned(DEC_ROWS));
    if (chroma) return WIDE_W'(place) * WIDE_W'($unsigned(CHROMA_ROWS));
    return WIDE_W'(place) * WIDE_W'($unsigned(LUMA_ROWS));
  endfunction

  // Banks, addresses and filled flags of the columns read in this pass
  // verilator lint_off UNUSEDSIGNAL
  // Only the plane and the column count of the request are needed here
  function automatic map_t check(input clamped_t request, input location_t location,
                                 input logic pass, input logic [SLOTS-1:0] luma_slots,
                                 input logic [SLOTS-1:0] chroma_slots,
                                 input logic [SLOTS-1:0] released);
    // verilator lint_on UNUSEDSIGNAL
    map_t                    result;
    logic [  SLOT_INDEX_W:0] slot;
    logic [       SLOTS-1:0] usable;
    logic [2**SLOT_BITS-1:0] filled;
    logic                    filled_ok;
    logic [      BANK_W-1:0] bank;
    // Slot numbers past the ring read as not filled
    usable = (request.chroma ? chroma_slots : luma_slots) & ~released;
    filled = (2 ** SLOT_BITS)'(usable);

    result = '0;
    result.two_pass = DEC && (request.col_last == COL_LAST);
    result.bank_first = BANK_W'(location.slot_first);
    filled_ok = 1'b1;
    for (int k = 0; k < MAX_COLS; k++) begin
      slot = (SLOT_INDEX_W + 1)'(location.slot_first) + (SLOT_INDEX_W + 1)'($unsigned(k));
      if (slot >= SLOT_WRAP) slot = slot - SLOT_WRAP;
      bank = BANK_W'(slot);
      if ((COUNT_W'($unsigned(k)) <= request.col_last) && ((k == BANKS) == pass)) begin
        result.need[bank] = 1'b1;
        result.addr[bank] = BANK_ADDR_W
            '(slot_base(slot[SLOT_INDEX_W:BANK_W], request.chroma) + WIDE_W'(location.row_index));
        result.slots[SLOT_BITS'(slot)] = 1'b1;
        filled_ok = filled_ok && filled[SLOT_BITS'(slot)];
      end
    end

    result.ok = location.placed && filled_ok;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Request pipeline: clamp, locate, map and issue
  // ---------------------------------------------------------------------------

  // A waiting request is located again every cycle. A released slot cannot be
  // refilled within the two cycles its location may be stale.
  logic      clamped_load;
  logic      clamped_valid;
  clamped_t  clamped;
  logic      located_valid;
  clamped_t  located;
  location_t located_place;
  location_t clamped_place;
  location_t waiting_place;
  logic      located_new;
  logic      mapped_valid;
  clamped_t  mapped;
  location_t mapped_place;
  logic      mapped_pass;
  map_t      map_q;
  map_t      map_located;
  map_t      map_first;
  map_t      map_second;
  map_t      check_located;
  map_t      check_first;
  map_t      check_second;
  logic      map_fresh;
  logic      request_ok;
  logic      request_chroma;
  logic [BANKS-1:0] request_need;
  logic      final_issue;
  logic      located_load;
  logic      mapped_load;
  logic      next_pass;

  assign bank_request = mapped_valid && request_ok;
  assign bank_chroma  = request_chroma;
  assign bank_need    = request_need;
  assign bank_addr    = map_q.addr;
  assign issue        = bank_request && bank_grant;
  assign issue_slots  = map_q.slots;
  assign final_issue  = issue && (!map_q.two_pass || mapped_pass);
  assign mapped_load  = located_valid && (!mapped_valid || final_issue);
  assign located_load = clamped_valid && (!located_valid || mapped_load);
  assign clamped_load = taken_valid && (!clamped_valid || located_load);
  assign req_ready    = rst_n && !skid_valid;
  assign accept       = req_valid && req_ready;
  assign taken_free   = !taken_valid || clamped_load;
  assign hold         = bank_request ? map_q.slots : '0;
  assign next_pass    = mapped_pass || (issue && !final_issue);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      taken_valid    <= 1'b0;
      skid_valid     <= 1'b0;
      clamped_valid  <= 1'b0;
      located_valid  <= 1'b0;
      located_new    <= 1'b0;
      mapped_valid   <= 1'b0;
      mapped_pass    <= 1'b0;
      map_fresh      <= 1'b0;
      request_ok     <= 1'b0;
      request_chroma <= 1'b0;
      request_need   <= '0;
    end else begin
      map_fresh <= mapped_load;
      if (mapped_load) begin
        request_chroma <= located.chroma;
      end
      if (mapped_load) begin
        request_ok   <= check_located.ok;
        request_need <= check_located.need;
      end else if (next_pass) begin
        request_ok   <= check_second.ok;
        request_need <= check_second.need;
      end else begin
        request_ok   <= check_first.ok;
        request_need <= check_first.need;
      end
      if (taken_free) begin
        taken_valid <= skid_valid || accept;
        skid_valid  <= 1'b0;
      end else if (accept) begin
        skid_valid <= 1'b1;
      end
      if (clamped_load) begin
        clamped_valid <= 1'b1;
      end else if (located_load) begin
        clamped_valid <= 1'b0;
      end
      if (located_load) begin
        located_valid <= 1'b1;
      end else if (mapped_load) begin
        located_valid <= 1'b0;
      end
      located_new <= located_load;
      if (mapped_load) begin
        mapped_valid <= 1'b1;
        mapped_pass  <= 1'b0;
      end else if (final_issue) begin
        mapped_valid <= 1'b0;
        mapped_pass  <= 1'b0;
      end else begin
        mapped_pass <= next_pass;
      end
    end
  end

  // Both candidates are located every cycle and the choice is made after the
  // registers, so the bank grant does not reach the locate arithmetic
  assign located_place = located_new ? clamped_place : waiting_place;

  // The map of every candidate is registered each cycle and picked after the
  // registers. The grant only loads the pick, so it never selects the inputs
  // of a shared map operator.
  assign map_q = map_fresh ? map_located : (mapped_pass ? map_second : map_first);

  // The bank check of the pick and the plane of the request are registered
  // on their own as well, so the grant chain starts at registers of small
  // load and not behind the pick. The plane register is reset, so synthesis
  // does not merge it with the plane bit of the mapped request.
  assign check_located = check(located, located_place, 1'b0, luma_filled, chroma_filled,
                               release_mask);
  assign check_first   = check(mapped, mapped_place, 1'b0, luma_filled, chroma_filled,
                               release_mask);

  always_ff @(posedge clk) begin
    if (taken_free && skid_valid) begin
      taken_chroma <= skid_chroma;
      taken_x      <= skid_x;
      taken_y      <= skid_y;
    end else if (taken_free && accept) begin
      taken_chroma <= req_chroma;
      taken_x      <= req_x;
      taken_y      <= req_y;
    end
    if (!taken_free && accept) begin
      skid_chroma <= req_chroma;
      skid_x      <= req_x;
      skid_y      <= req_y;
    end
    if (clamped_load) begin
      clamped <= request_clamped;
    end
    if (located_load) begin
      located <= clamped;
    end
    clamped_place <= locate(clamped);
    waiting_place <= locate(located);
    if (mapped_load) begin
      mapped       <= located;
      mapped_place <= located_place;
    end else begin
      mapped_place <= locate(mapped);
    end
    map_located <= check_located;
    map_first   <= check_first;
  end

  // Only the decimated port reads in two passes
  if (DEC) begin : g_second
    assign check_second = check(mapped, mapped_place, 1'b1, luma_filled, chroma_filled,
                                 release_mask);

    always_ff @(posedge clk) begin
      map_second <= check_second;
    end
  end else begin : g_one_pass
    assign check_second = '0;
    assign map_second   = '0;
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  logic                           read_valid;
  logic                           response_valid;
  logic                           read_final;
  logic                           read_pass;
  logic     [         BANK_W-1:0] read_bank_first;
  clamped_t                       read_request;
  logic     [MAX_COLS*WORD_W-1:0] columns;
  logic                           assemble_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_valid     <= 1'b0;
      assemble_valid <= 1'b0;
      response_valid <= 1'b0;
    end else begin
      read_valid     <= issue;
      assemble_valid <= read_valid && read_final;
      response_valid <= assemble_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_final      <= final_issue;
      read_pass       <= mapped_pass;
      read_bank_first <= map_q.bank_first;
      read_request    <= mapped;
    end
    if (read_valid) begin
      for (int k = 0; k < MAX_COLS; k++) begin
        if ((k == BANKS) == read_pass) begin
          columns[k*WORD_W+:WORD_W] <= bank_rdata[read_bank_first+BANK_W'($unsigned(k))];
        end
      end
    end
  end

  // Every output sample picks its clamped position in the buffer. The
  // positions are found while the banks are read, so the last stage only
  // selects bytes.
  localparam int POSITION_W = $clog2(BUF_BYTES);

  typedef logic [OUT_BYTES-1:0][POSITION_W-1:0] positions_t;

  // verilator lint_off UNUSEDSIGNAL
  // The line and columns of the request were used when it was placed
  function automatic positions_t place_bytes(input clamped_t request);
    // verilator lint_on UNUSEDSIGNAL
    positions_t result;
    logic signed [BASE_W:0] position;
    logic signed [BASE_W:0] low;
    logic signed [BASE_W:0] high;
    for (int i = 0; i < OUT_BYTES; i++) begin
      position = (BASE_W + 1)'(request.base) + (BASE_W + 1)'(i);
      low      = (request.chroma && position[0]) ? POSITION_ONE : POSITION_ZERO;
      high     = $signed({{(BASE_W + 1 - HI_W) {1'b0}}, request.hi});
      if (request.chroma && !position[0]) high = high - POSITION_ONE;
      if (position < low) position = low;
      if (position > high) position = high;
      result[i] = POSITION_W'($unsigned(position));
    end
    return result;
  endfunction

  positions_t assemble_positions;

  always_ff @(posedge clk) begin
    if (read_valid) begin
      assemble_positions <= place_bytes(read_request);
    end
  end

  // Positions past the buffer read zero
  logic [2**POSITION_W-1:0][7:0] buffer_bytes;

  assign buffer_bytes = (2 ** POSITION_W * 8)'(columns);

  always_ff @(posedge clk) begin
    if (assemble_valid) begin
      for (int i = 0; i < OUT_BYTES; i++) begin
        resp_data[i*8+:8] <= buffer_bytes[assemble_positions[i]];
      end
    end
  end

  // Only part of the frame geometry and the tail is needed here. The bank
  // fields of the picks are read from their own registers.
  logic unused;
  assign unused = ^{geom, tail.row, y_clamped, span_end, map_q.ok, map_q.need, check_second};

  // Idle while in reset, also before its first clock edge
  assign resp_valid = response_valid && rst_n;

  assign busy = taken_valid || skid_valid || clamped_valid || located_valid || mapped_valid || read_valid ||
                assemble_valid || response_valid;

endmodule
