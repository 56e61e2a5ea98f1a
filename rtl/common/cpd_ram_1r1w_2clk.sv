module cpd_ram_1r1w_2clk #(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              wclk,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              rclk,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // flop threshold, lowered by CPD_FLOP_BITS for unit layouts
`ifdef CPD_FLOP_BITS
  localparam int unsigned FLOP_BITS = `CPD_FLOP_BITS;
`else
  localparam int unsigned FLOP_BITS = 4096;
`endif

  // the fakeregfile times its read pins on rclk and its write pins on wclk alone, so one tile serves
  // both clocks, and the writer must keep reads off the word it is writing
  if (WIDTH * DEPTH > FLOP_BITS) begin : g_tiles
    cpd_ram_tile_grid #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_grid (
        .wclk   (wclk),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i),
        .rclk   (rclk),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge wclk) begin
      if (we_i) begin
        mem[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge rclk) begin
      if (re_i) begin
        rdata_q <= mem[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge wclk) we_i |-> (int'(waddr_i) < int'(DEPTH)));
  a_raddr_range :
  assert property (@(posedge rclk) re_i |-> (int'(raddr_i) < int'(DEPTH)));
  a_we_known :
  assert property (@(posedge wclk) !$isunknown(we_i));
  a_re_known :
  assert property (@(posedge rclk) !$isunknown(re_i));
`endif

endmodule
