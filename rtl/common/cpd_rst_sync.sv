module cpd_rst_sync (
  input  logic clk,
  input  logic rst_in_n,
  output logic rst_out_n
);

  logic [1:0] stage;

  // asynchronous assert, synchronous release
  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      stage <= '0;
    end else begin
      stage <= {stage[0], 1'b1};
    end
  end

  assign rst_out_n = stage[1];

`ifndef SYNTHESIS
  // both properties start from a sampled reset input, so random start-up state cannot trip them
  a_held_in_reset: assert property (@(posedge clk) !rst_in_n |=> !rst_out_n);
  a_release_after_two: assert property (@(posedge clk) !rst_in_n ##1 rst_in_n |=> !rst_out_n);
`endif

endmodule
