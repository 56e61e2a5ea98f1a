module cpd_async_fifo #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH_LOG2 = 3
) (
  input  logic             wclk,
  input  logic             wrst_n,
  input  logic             wvalid_i,
  input  logic [WIDTH-1:0] wdata_i,
  output logic             wready_o,
  input  logic             rclk,
  input  logic             rrst_n,
  output logic             rvalid_o,
  output logic [WIDTH-1:0] rdata_o,
  input  logic             rready_i
);

  localparam int unsigned DEPTH = 1 << DEPTH_LOG2;
  localparam int unsigned PTR_W = DEPTH_LOG2 + 1;

  logic [WIDTH-1:0] mem [DEPTH];
  logic [PTR_W-1:0] wptr;
  logic [PTR_W-1:0] rptr;
  logic [PTR_W-1:0] wptr_in_r;
  logic [PTR_W-1:0] rptr_in_w;
  logic             push;
  logic             pop;

  // write side
  assign wready_o = (wptr - rptr_in_w) != PTR_W'(DEPTH);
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
  assign rvalid_o = (wptr_in_r != rptr);
  assign rdata_o = mem[rptr[DEPTH_LOG2-1:0]];
  assign pop = rvalid_o && rready_i;

  always_ff @(posedge rclk or negedge rrst_n) begin
    if (!rrst_n) begin
      rptr <= '0;
    end else if (pop) begin
      rptr <= rptr + 1'b1;
    end
  end

  // pointer crossings
  cpd_gray_sync #(
    .WIDTH(PTR_W)
  ) u_wptr_sync (
    .src_clk  (wclk),
    .src_rst_n(wrst_n),
    .src_bin_i(wptr),
    .dst_clk  (rclk),
    .dst_rst_n(rrst_n),
    .dst_bin_o(wptr_in_r)
  );

  cpd_gray_sync #(
    .WIDTH(PTR_W)
  ) u_rptr_sync (
    .src_clk  (rclk),
    .src_rst_n(rrst_n),
    .src_bin_i(rptr),
    .dst_clk  (wclk),
    .dst_rst_n(wrst_n),
    .dst_bin_o(rptr_in_w)
  );

`ifndef SYNTHESIS
  a_no_overflow: assert property (
    @(posedge wclk) disable iff (!wrst_n) (wptr - rptr_in_w) <= PTR_W'(DEPTH)
  );
  a_no_underflow: assert property (
    @(posedge rclk) disable iff (!rrst_n) (wptr_in_r - rptr) <= PTR_W'(DEPTH)
  );
  a_rdata_known: assert property (
    @(posedge rclk) disable iff (!rrst_n) rvalid_o |-> !$isunknown(rdata_o)
  );
`endif

endmodule
