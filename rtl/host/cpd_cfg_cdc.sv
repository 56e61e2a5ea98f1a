module cpd_cfg_cdc
  import cpd_pkg::*;
(
    input  logic     rx_clk,
    input  logic     rx_rst_n,
    input  logic     rx_fs,
    input  logic     tx_rst_n,
    input  cpd_cfg_t snap_i,
    input  logic     toggle_i,
    output cpd_cfg_t cfg_o
);

  localparam int unsigned SETTLE_CYCLES = 3;
  localparam int unsigned CAPTURE_HOLD = 2;
  localparam int unsigned START_HOLD = 4;
  localparam logic [START_HOLD-1:0] CAPTURE_YOUNG = START_HOLD'((1 << CAPTURE_HOLD) - 1);
  localparam logic [START_HOLD-1:0] START_YOUNG = '1;

  logic                      tx_in_reset;
  logic                      toggle_sync;
  logic                      toggle_seen;
  logic     [           1:0] settle;
  logic                      running;
  logic                      loading;
  logic                      staged;
  cpd_cfg_t                  stage_cfg;
  logic                      capture;
  logic                      apply;

  logic     [START_HOLD-1:0] young;

  // transmit reset as a level in this domain, held two edges past its release so the toggle has settled
  cpd_rst_level #(
      .HOLD(2)
  ) u_tx_rst (
      .clk       (rx_clk),
      .rst_n     (rx_rst_n),
      .peer_rst_n(tx_rst_n),
      .peer_rst_o(tx_in_reset)
  );

  cpd_sync_bits #(
      .WIDTH(1)
  ) u_toggle_sync (
      .clk  (rx_clk),
      .rst_n(rx_rst_n),
      .d_i  (toggle_i),
      .q_o  (toggle_sync)
  );

  // A transmit reset clears the toggle and the snapshot, and the level can be seen up to two edges after a
  // capture made during that clear. Every capture, the start-up load included, is therefore held for at
  // least two edges before it may be applied, so the level discards it first. The start-up capture is made
  // at any edge and can meet a commit's change of the snapshot. With the receive clock twice as fast as the
  // transmit clock, that commit's toggle change makes a new capture by the fifth edge after the start-up
  // capture, so the start-up capture is held for four edges and is replaced before it can be applied.
  assign capture = running && !tx_in_reset &&
      ((toggle_sync != toggle_seen) || (loading && !staged));
  assign apply = running && staged && (young == '0) && (rx_fs || loading) && !capture &&
      !tx_in_reset;

  // start-up load, then staged updates applied at frame start
  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      settle      <= '0;
      running     <= 1'b0;
      loading     <= 1'b1;
      toggle_seen <= 1'b0;
      staged      <= 1'b0;
      young       <= '0;
    end else if (!running) begin
      settle <= settle + 1'b1;
      if (settle == 2'(SETTLE_CYCLES - 1)) begin
        running     <= 1'b1;
        toggle_seen <= toggle_sync;
      end
    end else begin
      if (tx_in_reset || capture) begin
        toggle_seen <= toggle_sync;
      end
      if (tx_in_reset || apply) begin
        staged <= 1'b0;
      end else if (capture) begin
        staged <= 1'b1;
      end
      if (apply) begin
        loading <= 1'b0;
      end
      young <= capture ? (loading ? START_YOUNG : CAPTURE_YOUNG) : (young >> 1);
    end
  end

  // the snapshot is held for a whole frame after the toggle, so a staged capture samples it safely
  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      stage_cfg <= CFG_RESET;
      cfg_o     <= CFG_RESET;
    end else begin
      if (capture) begin
        stage_cfg <= snap_i;
      end
      if (apply) begin
        cfg_o <= stage_cfg;
      end
    end
  end

`ifndef SYNTHESIS
  a_cfg_only_at_fs :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) running && $past(
      running
  ) && !$past(
      loading
  ) && (cfg_o != $past(
      cfg_o
  )) |-> $past(
      rx_fs
  ));
  a_no_capture_in_tx_reset :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) running && tx_in_reset |=> $stable(
      stage_cfg
  ));
  a_nothing_staged_in_tx_reset :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) tx_in_reset |=> !staged);
  for (genvar edge_back = 1; edge_back <= START_HOLD; edge_back++) begin : g_start_up_hold
    a_start_up_hold :
    assert property (@(posedge rx_clk) disable iff (!rx_rst_n) apply && loading |-> !$past(
        capture, edge_back
    ));
  end
  a_apply_after_hold :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) apply |-> !$past(
      capture
  ) && !$past(
      capture, 2
  ) && !$past(
      tx_in_reset
  ) && !$past(
      tx_in_reset, 2
  ));
`endif

endmodule
