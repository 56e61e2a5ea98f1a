module cpd_fv_line_sts_cdc
  import cpd_pkg::*;
(
    input logic          rx_clk,
    input logic          tx_clk,
    input logic          rx_rst_in_n,
    input logic          tx_rst_in_n,
    input cpd_line_sts_t steady_i
);

  // status flops after a receive reset, as the framer and the receive SOH unit clear them
  localparam cpd_line_sts_t RX_RESET_STS = '{oof: 1'b1, default: 1'b0};

  logic          rx_rst_n;
  logic          tx_rst_n;
  cpd_line_sts_t source;
  logic          rx_reset;
  cpd_line_sts_t sts;

  cpd_rst_sync u_rx_rst (
      .clk      (rx_clk),
      .rst_in_n (rx_rst_in_n),
      .rst_out_n(rx_rst_n)
  );

  cpd_rst_sync u_tx_rst (
      .clk      (tx_clk),
      .rst_in_n (tx_rst_in_n),
      .rst_out_n(tx_rst_n)
  );

  // the receive domain holds one status outside its reset
  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      source <= RX_RESET_STS;
    end else begin
      source <= steady_i;
    end
  end

  cpd_line_sts_cdc u_dut (
      .rx_rst_n  (rx_rst_n),
      .rx_sts_i  (source),
      .clk       (tx_clk),
      .rst_n     (tx_rst_n),
      .rx_reset_o(rx_reset),
      .sts_o     (sts)
  );

  // transmit edges since the receive domain last left reset
  logic [1:0] released;
  logic       window;
  logic       masked;

  always_ff @(posedge tx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      released <= '0;
    end else if (released != 2'd2) begin
      released <= released + 1'b1;
    end
  end

  // From the receive reset until two transmit edges after the receive domain has left it, the transmit
  // side sees the held status or LOS, never a status that the reset has partly cleared. The receive clock
  // may stop, and the domain then stays in reset after the reset input has released.
  assign window = !rx_rst_n || (released != 2'd2);
  assign masked = sts.los || (sts == steady_i);

  // bits other than LOS that differ from the held status
  cpd_line_sts_t differ;

  always_comb begin
    differ     = sts ^ steady_i;
    differ.los = 1'b0;
  end

`ifdef FORMAL
  (* gclk *)logic                step_clk;
  logic                started = 1'b0;
  cpd_line_sts_t       steady;
  logic          [2:0] held = '0;
  logic                calm = 1'b1;

  always_ff @(posedge step_clk) started <= 1'b1;

  // a free status, fixed for the whole run
  always_ff @(posedge tx_clk) steady <= steady;

  // transmit edges at which the receive status was the held one, up to four, and whether a receive
  // reset may begin, frozen while the reset is asserted
  always_ff @(posedge tx_clk) begin
    if (source != steady_i) begin
      held <= '0;
    end else if (held != 3'd4) begin
      held <= held + 1'b1;
    end
    if (rx_rst_in_n) calm <= (held == 3'd4);
  end

  // Both domains start in reset. A receive reset begins only once the status has been the held one for
  // four transmit edges, so no earlier change is still on its way across.
  always_comb begin
    assume (steady_i == steady);
    if (!started) begin
      assume (!rx_rst_in_n && !tx_rst_in_n);
    end else if (!rx_rst_in_n) begin
      assume (calm);
    end
  end

  always_comb begin
    if (window) assert (masked);
  end

  // a cleared status behind LOS after the first release, and the held status back after that reset
  logic up_once = 1'b0;
  logic was_reset = 1'b0;

  always_ff @(posedge tx_clk) begin
    if (released == 2'd2) up_once <= 1'b1;
    if (up_once && !rx_rst_in_n) was_reset <= 1'b1;
  end

  always_comb begin
    cover (was_reset && window && sts.los && !steady_i.los && (u_dut.sts_q == RX_RESET_STS) && (differ != '0));
    cover (was_reset && !window && !rx_reset && (sts == steady_i) && !steady_i.los);
  end
`else
  // tallies for the testbench
  int unsigned window_edges;
  int unsigned masked_clears;

  always_ff @(posedge tx_clk) begin
    if (window) window_edges <= window_edges + 1;
    if (window && sts.los && !steady_i.los && (differ != '0)) masked_clears <= masked_clears + 1;
  end

  a_clear_masked :
  assert property (@(posedge tx_clk) window |-> masked);
`endif

endmodule
