module cpd_sync_bits #(
  parameter int unsigned WIDTH = 1,
  parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic [WIDTH-1:0] d_i,
  output logic [WIDTH-1:0] q_o
);

  // quasi-static levels only, each bit is synchronized on its own
  logic [WIDTH-1:0] meta;
  logic [WIDTH-1:0] sync;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta <= RESET_VALUE;
      sync <= RESET_VALUE;
    end else begin
      meta <= d_i;
      sync <= meta;
    end
  end

  assign q_o = sync;

`ifndef SYNTHESIS
  a_known: assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sync));
`endif

endmodule
