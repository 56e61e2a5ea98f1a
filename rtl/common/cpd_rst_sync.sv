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
  a_release_after_two: assert property (
    @(posedge clk) $rose(rst_out_n) |-> $past(rst_in_n, 1) && $past(rst_in_n, 2)
  );
`endif

endmodule
