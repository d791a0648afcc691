// -----------------------------------------------------------------------------
// pav_rc_history.sv
// One-second history of picture sizes
// -----------------------------------------------------------------------------

module pav_rc_history
  import pav_pkg::*;
  import pav_rc_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     save,
    input  logic                     restore,
    input  logic [        FPS_W-1:0] limit,
    input  logic                     push,
    input  logic [       BITS_W-1:0] entry,
    output logic                     full,
    output logic [HISTORY_SUM_W-1:0] sum,
    output logic                     busy
);

  typedef enum logic [1:0] {
    H_IDLE  = 2'd0,
    H_READ  = 2'd1,
    H_WRITE = 2'd2
  } history_state_e;

  history_state_e                      state;
  logic           [         FPS_W-1:0] count;
  logic           [HISTORY_ADDR_W-1:0] write_addr;
  logic                                evict;
  logic           [        BITS_W-1:0] value;
  logic           [        BITS_W-1:0] oldest;

  logic           [         FPS_W-1:0] saved_count;
  logic           [HISTORY_ADDR_W-1:0] saved_addr;
  logic           [ HISTORY_SUM_W-1:0] saved_sum;

  assign full = (count == limit);

  // Window at frame start, taken back when the picture is aborted. The slot
  // its entry was written to lies outside the restored window.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      saved_count <= '0;
      saved_addr  <= '0;
      saved_sum   <= '0;
    end else if (save) begin
      saved_count <= count;
      saved_addr  <= write_addr;
      saved_sum   <= sum;
    end
  end

  // A full history of F - 1 entries drops its oldest as the new one enters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= H_IDLE;
      count      <= '0;
      write_addr <= '0;
      sum        <= '0;
      evict      <= 1'b0;
    end else if (clear) begin
      state <= H_IDLE;
      count <= '0;
      sum   <= '0;
    end else if (restore) begin
      state      <= H_IDLE;
      count      <= saved_count;
      write_addr <= saved_addr;
      sum        <= saved_sum;
    end else begin
      case (state)
        H_IDLE: begin
          if (push && limit != '0) begin
            evict <= full;
            state <= full ? H_READ : H_WRITE;
          end
        end
        H_READ: begin
          state <= H_WRITE;
        end
        H_WRITE: begin
          write_addr <= write_addr + 1'b1;
          if (evict) begin
            sum <= sum + HISTORY_SUM_W'(value) - HISTORY_SUM_W'(oldest);
          end else begin
            sum   <= sum + HISTORY_SUM_W'(value);
            count <= count + 1'b1;
          end
          state <= H_IDLE;
        end
        default: state <= H_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == H_IDLE && push) begin
      value <= entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  logic                      ram_sel;
  logic                      ram_write;
  logic [HISTORY_ADDR_W-1:0] ram_addr;

  assign ram_sel   = (state == H_READ) || (state == H_WRITE);
  assign ram_write = (state == H_WRITE);
  assign ram_addr  = (state == H_READ) ? write_addr - HISTORY_ADDR_W'(count) : write_addr;

  pav_ram_sp #(
      .WIDTH(BITS_W),
      .DEPTH(HISTORY_DEPTH)
  ) u_storage (
      .clk  (clk),
      .sel  (ram_sel),
      .write(ram_write),
      .addr (ram_addr),
      .wdata(value),
      .wmask('1),
      .rdata(oldest)
  );

  assign busy = (state != H_IDLE);

endmodule
