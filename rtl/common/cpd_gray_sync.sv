module cpd_gray_sync #(
  parameter int unsigned WIDTH = 4
) (
  input  logic             src_clk,
  input  logic             src_rst_n,
  input  logic [WIDTH-1:0] src_bin_i,
  input  logic             src_jump_i,
  input  logic             dst_clk,
  input  logic             dst_rst_n,
  output logic [WIDTH-1:0] dst_bin_o
);

  logic [WIDTH-1:0] src_gray;
  logic [WIDTH-1:0] meta;
  logic [WIDTH-1:0] sync;

  // gray register in the source domain
  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_gray <= '0;
    end else begin
      src_gray <= src_bin_i ^ (src_bin_i >> 1);
    end
  end

  // two flops in the destination domain
  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      meta <= '0;
      sync <= '0;
    end else begin
      meta <= src_gray;
      sync <= meta;
    end
  end

  // gray to binary
  always_comb begin
    dst_bin_o[WIDTH-1] = sync[WIDTH-1];
    for (int i = int'(WIDTH) - 2; i >= 0; i--) begin
      dst_bin_o[i] = dst_bin_o[i+1] ^ sync[i];
    end
  end

`ifndef SYNTHESIS
  // the source may hold or step by one, or jump while the destination ignores the value
  a_step_by_one: assert property (
    @(posedge src_clk) disable iff (!src_rst_n)
    (src_bin_i == $past(src_bin_i)) || (src_bin_i == $past(src_bin_i) + 1'b1) || $past(src_jump_i)
  );
`endif

endmodule
