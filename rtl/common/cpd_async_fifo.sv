module cpd_async_fifo #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH_LOG2 = 3,
  parameter int unsigned WFLUSH_HOLD = 10,
  parameter int unsigned RFLUSH_HOLD = 2
) (
  input  logic             wclk,
  input  logic             wrst_n,
  input  logic             wvalid_i,
  input  logic [WIDTH-1:0] wdata_i,
  output logic             wready_o,
  output logic             wflush_o,
  input  logic             rclk,
  input  logic             rrst_n,
  output logic             rvalid_o,
  output logic [WIDTH-1:0] rdata_o,
  input  logic             rready_i,
  output logic             rflush_o
);

  localparam int unsigned DEPTH = 1 << DEPTH_LOG2;
  localparam int unsigned PTR_W = DEPTH_LOG2 + 1;

  // The read side ends its flush RFLUSH_HOLD + 3 of its cycles after the write reset releases, and the
  // write side must not push before then. The holds are checked for clocks up to this ratio apart.
  localparam int unsigned CLOCK_RATIO = 2;

  logic [WIDTH-1:0] mem [DEPTH];
  logic [PTR_W-1:0] wptr;
  logic [PTR_W-1:0] rptr;
  logic [PTR_W-1:0] wptr_sync;
  logic [PTR_W-1:0] rptr_sync;
  logic [PTR_W-1:0] wptr_in_r;
  logic [PTR_W-1:0] rptr_in_w;
  logic             push;
  logic             pop;

  // other side's reset as a level
  cpd_rst_level #(
    .HOLD(WFLUSH_HOLD)
  ) u_wflush (
    .clk       (wclk),
    .rst_n     (wrst_n),
    .peer_rst_n(rrst_n),
    .peer_rst_o(wflush_o)
  );

  cpd_rst_level #(
    .HOLD(RFLUSH_HOLD)
  ) u_rflush (
    .clk       (rclk),
    .rst_n     (rrst_n),
    .peer_rst_n(wrst_n),
    .peer_rst_o(rflush_o)
  );

  // write side
  assign wready_o = !wflush_o && ((wptr - rptr_in_w) != PTR_W'(DEPTH));
  assign push = wvalid_i && wready_o;

  always_ff @(posedge wclk or negedge wrst_n) begin
    if (!wrst_n) begin
      wptr <= '0;
    end else if (push) begin
      wptr <= wptr + 1'b1;
    end
  end

  always_ff @(posedge wclk) begin
    if (push) begin
      mem[wptr[DEPTH_LOG2-1:0]] <= wdata_i;
    end
  end

  // read side, first word falls through
  assign rvalid_o = !rflush_o && (wptr_in_r != rptr);
  assign rdata_o = mem[rptr[DEPTH_LOG2-1:0]];
  assign pop = rvalid_o && rready_i;

  // A flush empties the FIFO by moving the read pointer up to the write pointer, so the write side keeps
  // its pointer and needs no clock while the read side is reset.
  always_ff @(posedge rclk or negedge rrst_n) begin
    if (!rrst_n) begin
      rptr <= '0;
    end else if (rflush_o) begin
      rptr <= wptr_in_r;
    end else if (pop) begin
      rptr <= rptr + 1'b1;
    end
  end

  // pointer crossings
  cpd_gray_sync #(
    .WIDTH(PTR_W)
  ) u_wptr_sync (
    .src_clk   (wclk),
    .src_rst_n (wrst_n),
    .src_bin_i (wptr),
    .src_jump_i(1'b0),
    .dst_clk   (rclk),
    .dst_rst_n (rrst_n),
    .dst_bin_o (wptr_sync)
  );

  cpd_gray_sync #(
    .WIDTH(PTR_W)
  ) u_rptr_sync (
    .src_clk   (rclk),
    .src_rst_n (rrst_n),
    .src_bin_i (rptr),
    .src_jump_i(rflush_o),
    .dst_clk   (wclk),
    .dst_rst_n (wrst_n),
    .dst_bin_o (rptr_sync)
  );

  // One stage more than the flush level, so a pointer sampled while the other side clears it is masked by
  // the flush before it is used.
  always_ff @(posedge rclk or negedge rrst_n) begin
    if (!rrst_n) begin
      wptr_in_r <= '0;
    end else begin
      wptr_in_r <= wptr_sync;
    end
  end

  always_ff @(posedge wclk or negedge wrst_n) begin
    if (!wrst_n) begin
      rptr_in_w <= '0;
    end else begin
      rptr_in_w <= rptr_sync;
    end
  end

`ifndef SYNTHESIS
  if (WFLUSH_HOLD < CLOCK_RATIO * (RFLUSH_HOLD + 3)) begin : g_hold_check
    $error("cpd_async_fifo: WFLUSH_HOLD too short for clocks %0d:1 apart", CLOCK_RATIO);
  end

  a_no_overflow: assert property (
    @(posedge wclk) disable iff (!wrst_n || wflush_o) (wptr - rptr_in_w) <= PTR_W'(DEPTH)
  );
  a_no_underflow: assert property (
    @(posedge rclk) disable iff (!rrst_n || rflush_o) (wptr_in_r - rptr) <= PTR_W'(DEPTH)
  );
  a_rdata_known: assert property (
    @(posedge rclk) disable iff (!rrst_n) rvalid_o |-> !$isunknown(rdata_o)
  );
  a_valid_held: assert property (
    @(posedge rclk) disable iff (!rrst_n) rvalid_o && !rready_i |=> rvalid_o || rflush_o
  );
  a_data_held: assert property (
    @(posedge rclk) disable iff (!rrst_n) rvalid_o && !rready_i |=> !rvalid_o || $stable(rdata_o)
  );
`endif

endmodule
