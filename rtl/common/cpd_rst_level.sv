module cpd_rst_level #(
    parameter int unsigned HOLD = 8
) (
    input  logic clk,
    input  logic rst_n,
    input  logic peer_rst_n,
    output logic peer_rst_o
);

  localparam int unsigned HOLD_W = $clog2(HOLD + 1);

  logic              caught;
  logic              seen;
  logic [HOLD_W-1:0] hold_left;

  // The catch flop is set by the other domain's reset and feeds only the synchronizer. It clears once the
  // synchronized level is high, so a reset pulse shorter than a cycle of clk is never missed.
  always_ff @(posedge clk or negedge peer_rst_n) begin
    if (!peer_rst_n) begin
      caught <= 1'b1;
    end else if (seen) begin
      caught <= 1'b0;
    end
  end

  cpd_sync_bits #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (caught),
      .q_o  (seen)
  );

  // stretch past the release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_left <= HOLD_W'(HOLD);
    end else if (seen) begin
      hold_left <= HOLD_W'(HOLD);
    end else if (hold_left != '0) begin
      hold_left <= hold_left - 1'b1;
    end
  end

  assign peer_rst_o = seen || (hold_left != '0);

`ifndef SYNTHESIS
  if (HOLD < 2) begin : g_hold_check
    $error("cpd_rst_level needs HOLD of 2 or more");
  end

  a_reset_seen :
  assert property (@(posedge clk) disable iff (!rst_n) !peer_rst_n |-> ##[1:3] peer_rst_o);
`endif

endmodule
