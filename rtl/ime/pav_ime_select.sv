// -----------------------------------------------------------------------------
// pav_ime_select.sv
// Partition costs and best vectors over refinement candidates
// -----------------------------------------------------------------------------

module pav_ime_select
  import pav_pkg::*;
  import pav_ime_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic                         table_start,
    input  logic                         drain_start,
    input  logic       [            3:0] drain_first_row,
    input  logic       [            3:0] drain_rows,
    input  int_mv_t                      centre_x,
    input  int_mv_t                      centre_y,
    input  mv_t                          predictor,
    input  logic       [   LAMBDA_W-1:0] lambda,
    input  logic                         restricted,
    input  int_mv_t                      limit_x,
    output logic       [            3:0] read_row,
    input  quad_sads_t [WINDOW_SIDE-1:0] read_quads,
    output logic                         busy,
    output logic                         drain_done,
    output logic       [ IME_COST_W-1:0] best_cost      [PARTITIONS],
    output int_mv_t                      best_x         [PARTITIONS],
    output int_mv_t                      best_y         [PARTITIONS],
    output logic       [      SAD_W-1:0] best_sad       [PARTITIONS]
);

  localparam int INDEX_W = 4;
  localparam int LEVEL1_N = 5;
  localparam int LEVEL3_N = 2;

  typedef struct packed {
    logic [IME_COST_W-1:0] cost;
    logic [INDEX_W-1:0]    index;
  } entry_t;

  // The earlier candidate is on the left and keeps its place on equal cost
  function automatic entry_t pick(input entry_t left, input entry_t right);
    return (right.cost < left.cost) ? right : left;
  endfunction

  // ---------------------------------------------------------------------------
  // Row issue
  // ---------------------------------------------------------------------------

  logic [3:0] issue_count;
  logic       issuing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing     <= 1'b0;
      issue_count <= '0;
    end else if (drain_start) begin
      issuing     <= 1'b1;
      issue_count <= '0;
    end else if (issuing) begin
      issue_count <= issue_count + 1'b1;
      if (issue_count == drain_rows - 1'b1) issuing <= 1'b0;
    end
  end

  assign read_row = drain_first_row + issue_count;

  // ---------------------------------------------------------------------------
  // Vector cost tables, one bank per window
  // ---------------------------------------------------------------------------

  // The next window's table is built while the last rows of the previous
  // window drain, so each window has its own bank.
  localparam int TABLE_INDEX_W = 4;
  localparam bit [TABLE_INDEX_W-1:0] LAST_TABLE_INDEX = TABLE_INDEX_W'(unsigned'(WINDOW_SIDE - 1));

  logic        [    MV_COST_W-1:0] cost_x        [2][WINDOW_SIDE];
  logic        [    MV_COST_W-1:0] cost_y        [2][WINDOW_SIDE];
  logic                            table_bank;
  logic                            table_running;
  logic        [TABLE_INDEX_W-1:0] table_index;
  logic                            diff_valid;
  logic        [TABLE_INDEX_W-1:0] diff_index;
  logic signed [        MVD_W-1:0] diff_x;
  logic signed [        MVD_W-1:0] diff_y;
  logic                            length_valid;
  logic        [TABLE_INDEX_W-1:0] length_index;
  logic        [   BITS_LEN_W-1:0] length_x;
  logic        [   BITS_LEN_W-1:0] length_y;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_bank    <= 1'b0;
      table_running <= 1'b0;
      table_index   <= '0;
      diff_valid    <= 1'b0;
      length_valid  <= 1'b0;
    end else begin
      if (table_start) begin
        table_bank    <= !table_bank;
        table_running <= 1'b1;
        table_index   <= '0;
      end else if (table_running) begin
        table_index <= table_index + 1'b1;
        if (table_index == LAST_TABLE_INDEX) table_running <= 1'b0;
      end
      diff_valid   <= table_running;
      length_valid <= diff_valid;
    end
  end

  // Difference, code length and cost each take a cycle
  always_ff @(posedge clk) begin
    if (table_running) begin
      diff_x <= MVD_W'(4 * (int'(centre_x) + int'(table_index) - WINDOW_REACH) - int'(predictor.x));
      diff_y <= MVD_W'(4 * (int'(centre_y) + int'(table_index) - WINDOW_REACH) - int'(predictor.y));
      diff_index <= table_index;
    end
    if (diff_valid) begin
      length_x     <= se_length(diff_x);
      length_y     <= se_length(diff_y);
      length_index <= diff_index;
    end
    if (length_valid) begin
      cost_x[table_bank][length_index] <= MV_COST_W'(lambda) * MV_COST_W'(length_x);
      cost_y[table_bank][length_index] <= MV_COST_W'(lambda) * MV_COST_W'(length_y);
    end
  end

  // The next window may be chosen while this drain runs
  int_mv_t                   drain_x;
  int_mv_t                   drain_y;
  logic                      drain_bank;
  logic    [WINDOW_SIDE-1:0] drain_blocked;

  always_ff @(posedge clk) begin
    if (drain_start) begin
      drain_x    <= centre_x;
      drain_y    <= centre_y;
      drain_bank <= table_bank;
      for (int dx = 0; dx < WINDOW_SIDE; dx++) begin
        drain_blocked[dx] <= restricted && (int'(centre_x) + dx - WINDOW_REACH > int'(limit_x));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage A: candidate row
  // ---------------------------------------------------------------------------

  quad_sads_t [WINDOW_SIDE-1:0] a_quads;
  logic       [            3:0] a_row;
  logic                         a_valid;
  logic                         a_last;

  always_ff @(posedge clk) begin
    if (issuing) begin
      a_quads <= read_quads;
      a_row   <= read_row;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: partition SADs and vector costs
  // ---------------------------------------------------------------------------

  logic [    SAD_W-1:0] b_sads   [WINDOW_SIDE] [PARTITIONS];
  logic [MV_COST_W-1:0] b_mvcost [WINDOW_SIDE];
  logic [          3:0] b_row;
  logic                 b_valid;
  logic                 b_last;
  logic [MV_COST_W-1:0] a_cost_y;

  // Row cost by comparison, so that no index passes the table
  always_comb begin
    a_cost_y = '0;
    for (int row = 0; row < WINDOW_SIDE; row++) begin
      if (a_row == unsigned'(4'(row))) a_cost_y = cost_y[drain_bank][row];
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      for (int dx = 0; dx < WINDOW_SIDE; dx++) begin
        logic [SAD_W-1:0] top_left;
        logic [SAD_W-1:0] top_right;
        logic [SAD_W-1:0] bottom_left;
        logic [SAD_W-1:0] bottom_right;
        top_left     = SAD_W'(a_quads[dx][QUAD_TL]);
        top_right    = SAD_W'(a_quads[dx][QUAD_TR]);
        bottom_left  = SAD_W'(a_quads[dx][QUAD_BL]);
        bottom_right = SAD_W'(a_quads[dx][QUAD_BR]);
        b_sads[dx][PARTITION_16X16]    <= top_left + top_right + bottom_left + bottom_right;
        b_sads[dx][PARTITION_16X8_TOP] <= top_left + top_right;
        b_sads[dx][PARTITION_16X8_BOTTOM] <= bottom_left + bottom_right;
        b_sads[dx][PARTITION_8X16_LEFT] <= top_left + bottom_left;
        b_sads[dx][PARTITION_8X16_RIGHT] <= top_right + bottom_right;
        b_sads[dx][PARTITION_8X8_FIRST]   <= top_left;
        b_sads[dx][PARTITION_8X8_FIRST+1] <= top_right;
        b_sads[dx][PARTITION_8X8_FIRST+2] <= bottom_left;
        b_sads[dx][PARTITION_8X8_FIRST+3] <= bottom_right;
        b_mvcost[dx] <= cost_x[drain_bank][dx] + a_cost_y;
      end
      b_row <= a_row;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage C: costs and first tree level
  // ---------------------------------------------------------------------------

  entry_t                 c_level [ PARTITIONS] [LEVEL1_N];
  logic   [MV_COST_W-1:0] c_mvcost[WINDOW_SIDE];
  logic   [          3:0] c_row;
  logic                   c_valid;
  logic                   c_last;

  always_ff @(posedge clk) begin
    if (b_valid) begin
      for (int part = 0; part < PARTITIONS; part++) begin
        entry_t candidates[WINDOW_SIDE];
        for (int dx = 0; dx < WINDOW_SIDE; dx++) begin
          candidates[dx].cost  = (IME_COST_W'(b_sads[dx][part]) + IME_COST_W'(b_mvcost[dx])) |
              {IME_COST_W{drain_blocked[dx]}};
          candidates[dx].index = INDEX_W'(unsigned'(dx));
        end
        for (int pair = 0; pair < LEVEL1_N - 1; pair++) begin
          c_level[part][pair] <= pick(candidates[2*pair], candidates[2*pair+1]);
        end
        c_level[part][LEVEL1_N-1] <= candidates[WINDOW_SIDE-1];
      end
      c_mvcost <= b_mvcost;
      c_row    <= b_row;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage D: second and third tree levels
  // ---------------------------------------------------------------------------

  entry_t                 d_level [ PARTITIONS] [LEVEL3_N];
  logic   [MV_COST_W-1:0] d_mvcost[WINDOW_SIDE];
  logic   [          3:0] d_row;
  logic                   d_valid;
  logic                   d_last;

  always_ff @(posedge clk) begin
    if (c_valid) begin
      for (int part = 0; part < PARTITIONS; part++) begin
        entry_t first;
        entry_t second;
        first  = pick(c_level[part][0], c_level[part][1]);
        second = pick(c_level[part][2], c_level[part][3]);
        d_level[part][0] <= pick(first, second);
        d_level[part][1] <= c_level[part][4];
      end
      d_mvcost <= c_mvcost;
      d_row    <= c_row;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage E: row winner
  // ---------------------------------------------------------------------------

  entry_t                 e_winner[PARTITIONS];
  logic   [MV_COST_W-1:0] e_mvcost[PARTITIONS];
  logic   [          3:0] e_row;
  logic                   e_valid;
  logic                   e_last;

  always_ff @(posedge clk) begin
    if (d_valid) begin
      for (int part = 0; part < PARTITIONS; part++) begin
        entry_t winner;
        logic [MV_COST_W-1:0] mvcost;
        winner = pick(d_level[part][0], d_level[part][1]);
        mvcost = '0;
        for (int dx = 0; dx < WINDOW_SIDE; dx++) begin
          if (winner.index == unsigned'(INDEX_W'(dx))) mvcost = d_mvcost[dx];
        end
        e_winner[part] <= winner;
        e_mvcost[part] <= mvcost;
      end
      e_row <= d_row;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage F: against the running best
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (clear) begin
      for (int part = 0; part < PARTITIONS; part++) begin
        best_cost[part] <= COST_MAX;
        best_x[part]    <= '0;
        best_y[part]    <= '0;
        best_sad[part]  <= '0;
      end
    end else if (e_valid) begin
      for (int part = 0; part < PARTITIONS; part++) begin
        if (e_winner[part].cost < best_cost[part]) begin
          best_cost[part] <= e_winner[part].cost;
          best_x[part] <= int_mv_t'(int'(drain_x) + int'(e_winner[part].index) - WINDOW_REACH);
          best_y[part] <= int_mv_t'(int'(drain_y) + int'(e_row) - WINDOW_REACH);
          best_sad[part] <= SAD_W'(e_winner[part].cost - IME_COST_W'(e_mvcost[part]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Valid chain
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid    <= 1'b0;
      a_last     <= 1'b0;
      b_valid    <= 1'b0;
      b_last     <= 1'b0;
      c_valid    <= 1'b0;
      c_last     <= 1'b0;
      d_valid    <= 1'b0;
      d_last     <= 1'b0;
      e_valid    <= 1'b0;
      e_last     <= 1'b0;
      drain_done <= 1'b0;
    end else begin
      a_valid    <= issuing;
      a_last     <= issuing && (issue_count == drain_rows - 1'b1);
      b_valid    <= a_valid;
      b_last     <= a_last;
      c_valid    <= b_valid;
      c_last     <= b_last;
      d_valid    <= c_valid;
      d_last     <= c_last;
      e_valid    <= d_valid;
      e_last     <= d_last;
      drain_done <= e_valid && e_last;
    end
  end

  assign busy = issuing || a_valid || b_valid || c_valid || d_valid || e_valid || table_running ||
      diff_valid || length_valid;

endmodule
