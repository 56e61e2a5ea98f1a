module cpd_line_sts_cdc
  import cpd_pkg::*;
(
    input  logic          rx_rst_n,
    input  cpd_line_sts_t rx_sts_i,
    input  logic          clk,
    input  logic          rst_n,
    output logic          rx_reset_o,
    output cpd_line_sts_t sts_o
);

  cpd_line_sts_t sts_sync;
  cpd_line_sts_t sts_q;

  // receive reset as a level
  cpd_rst_level #(
      .HOLD(2)
  ) u_rx_rst_in_tx (
      .clk       (clk),
      .rst_n     (rst_n),
      .peer_rst_n(rx_rst_n),
      .peer_rst_o(rx_reset_o)
  );

  cpd_sync_bits #(
      .WIDTH($bits(cpd_line_sts_t))
  ) u_line_sts_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (rx_sts_i),
      .q_o  (sts_sync)
  );

  // The level's own first flop can resolve one edge late, so the status takes one flop more than the level.
  // A status sampled while the receive reset clears it then arrives no earlier than the LOS that masks it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_q <= '0;
    end else begin
      sts_q <= sts_sync;
    end
  end

  // a line in reset looks like LOS
  always_comb begin
    sts_o     = sts_q;
    sts_o.los = sts_q.los | rx_reset_o;
  end

endmodule
