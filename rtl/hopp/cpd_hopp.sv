module cpd_hopp
  import cpd_pkg::*;
(
    input  logic                 rx_clk,
    input  logic                 rx_rst_n,
    input  cpd_rx_beat_t         rx_beat_i,
    input  logic                 rx_fail_i,
    output logic         [N-1:0] rx_ptr_inc_o,
    output logic         [N-1:0] rx_ptr_dec_o,
    output logic         [N-1:0] rx_ptr_ndf_o,
    input  logic                 tx_clk,
    input  logic                 tx_rst_n,
    input  cpd_tx_time_t         tm_i,
    input  logic                 line_fail_i,
    output cpd_tx_beat_t         beat_o,
    output logic         [N-1:0] slip_o
);

  // 64 bytes of store per slot, each with its J1 and discard flags
  localparam int unsigned AW = 6;
  localparam int unsigned RAM_AW = AW + $clog2(N);
  localparam int unsigned WORD_W = 10;

  logic                    we;
  logic [RAM_AW-1:0]       waddr;
  logic [WORD_W-1:0]       wdata;
  logic                    re;
  logic [RAM_AW-1:0]       raddr;
  logic [WORD_W-1:0]       rdata;
  logic [     N-1:0][AW:0] wptr_rx;
  logic [     N-1:0][AW:0] wptr_rx_sync;
  logic [     N-1:0][AW:0] wptr_tx;
  logic [     N-1:0]       ok_rx;
  logic [     N-1:0]       conc_rx;
  logic [     N-1:0]       ok_sync;
  logic [     N-1:0]       conc_sync;
  logic [     N-1:0]       ok_tx;
  logic [     N-1:0]       conc_tx;

  cpd_hopp_rx #(
      .AW    (AW),
      .RAM_AW(RAM_AW),
      .WORD_W(WORD_W)
  ) u_rx (
      .clk      (rx_clk),
      .rst_n    (rx_rst_n),
      .beat_i   (rx_beat_i),
      .fail_i   (rx_fail_i),
      .ptr_inc_o(rx_ptr_inc_o),
      .ptr_dec_o(rx_ptr_dec_o),
      .ptr_ndf_o(rx_ptr_ndf_o),
      .we_o     (we),
      .waddr_o  (waddr),
      .wdata_o  (wdata),
      .wptr_o   (wptr_rx),
      .ok_o     (ok_rx),
      .conc_o   (conc_rx)
  );

  cpd_ram_1r1w_2clk #(
      .WIDTH(WORD_W),
      .DEPTH(N << AW)
  ) u_store (
      .wclk   (rx_clk),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .rclk   (tx_clk),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // write pointers, one gray crossing per slot
  for (genvar s = 0; s < int'(N); s++) begin : g_wptr
    cpd_gray_sync #(
        .WIDTH(AW + 1)
    ) u_wptr_sync (
        .src_clk  (rx_clk),
        .src_rst_n(rx_rst_n),
        .src_bin_i(wptr_rx[s]),
        .src_jump_i(1'b0),
        .dst_clk  (tx_clk),
        .dst_rst_n(tx_rst_n),
        .dst_bin_o(wptr_rx_sync[s])
    );
  end

  cpd_sync_bits #(
      .WIDTH(2 * N)
  ) u_slot_sync (
      .clk  (tx_clk),
      .rst_n(tx_rst_n),
      .d_i  ({conc_rx, ok_rx}),
      .q_o  ({conc_sync, ok_sync})
  );

  // One flop more than the receive reset level in line_fail_i, so a pointer or flag sampled while the
  // receive reset clears it reaches the read side no earlier than the level that masks it.
  always_ff @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      wptr_tx <= '0;
      ok_tx   <= '0;
      conc_tx <= '0;
    end else begin
      wptr_tx <= wptr_rx_sync;
      ok_tx   <= ok_sync;
      conc_tx <= conc_sync;
    end
  end

  cpd_hopp_tx #(
      .AW    (AW),
      .RAM_AW(RAM_AW),
      .WORD_W(WORD_W)
  ) u_tx (
      .clk        (tx_clk),
      .rst_n      (tx_rst_n),
      .tm_i       (tm_i),
      .line_fail_i(line_fail_i),
      .wptr_i     (wptr_tx),
      .ok_i       (ok_tx),
      .conc_i     (conc_tx),
      .re_o       (re),
      .raddr_o    (raddr),
      .rdata_i    (rdata),
      .beat_o     (beat_o),
      .slip_o     (slip_o)
  );

`ifndef SYNTHESIS
  logic [N-1:0][AW:0] wptr_last;
  logic [N-1:0]       wptr_moved;

  always_ff @(posedge rx_clk) wptr_last <= wptr_rx;

  always_comb begin
    for (int s = 0; s < int'(N); s++) wptr_moved[s] = (wptr_rx[s] != wptr_last[s]);
  end

  // one store write per receive cycle, and only the written slot's pointer moves
  a_one_pointer_moves :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) $onehot0(
      wptr_moved
  ) || !$past(
      rx_rst_n
  ));
  a_member_with_ok :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) (ok_rx & conc_rx) == '0);
`endif

endmodule
