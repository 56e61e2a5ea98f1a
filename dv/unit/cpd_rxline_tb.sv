module cpd_rxline_tb
  import cpd_pkg::*;
(
    input  logic         rx_clk,
    input  logic         tx_clk,
    input  logic         tb_rst_n,
    input  logic         rx_rst_n,
    input  logic         tx_rst_n,
    input  logic         load,
    input  logic         dump,
    input  logic         play,
    input  logic [ 31:0] stim_len,
    input  logic [  1:0] ready_mode,
    input  logic [  3:0] oof_bad,
    input  logic [  3:0] if_good,
    input  logic [  7:0] lof_set,
    input  logic [  7:0] lof_clr,
    input  logic [  7:0] los_bits,
    input  logic [  9:0] b2_exc_thr,
    input  logic [  9:0] b2_deg_thr,
    input  logic [  3:0] b2_window,
    input  logic         j0_tim_en,
    input  logic [127:0] j0_exp,
    input  logic         ptr_inc,
    input  logic         ptr_dec,
    input  logic         ptr_ndf,
    output logic         los,
    output logic         oof,
    output logic         lof,
    output logic         dead,
    output logic [ 31:0] cap_count,
    output logic [ 31:0] rpt_count,
    output logic [ 31:0] dccr_count,
    output logic [ 31:0] dccm_count,
    output logic [ 31:0] dccr_ovf_count,
    output logic [ 31:0] dccm_ovf_count,
    output logic         dcc_valid_in_reset,
    output logic [ 31:0] off_edge_count
);

  localparam int unsigned MEM_DEPTH = 1 << 20;
  localparam int unsigned LOG_DEPTH = 1 << 12;

  // Assertions are held off while the testbench reset is low. A reset synchronizer that powers up low
  // gives its flops no falling edge, so they keep random values until the first clock edge.
  always @(negedge tb_rst_n) $assertoff;
  always @(posedge tb_rst_n) $asserton;

  // resets as at the top
  logic rx_rst_sync_n;
  logic tx_rst_sync_n;

  cpd_rst_sync u_rx_rst (
      .clk      (rx_clk),
      .rst_in_n (rx_rst_n),
      .rst_out_n(rx_rst_sync_n)
  );

  cpd_rst_sync u_tx_rst (
      .clk      (tx_clk),
      .rst_in_n (tx_rst_n),
      .rst_out_n(tx_rst_sync_n)
  );

  // stimulus playback
  logic [ 7:0] stim       [MEM_DEPTH];
  logic [31:0] play_index;
  logic [ 7:0] line_data;
  logic        load_q;

  always_ff @(posedge rx_clk) begin
    load_q <= load;
    if (load && !load_q) $readmemh("stim.hex", stim);
  end

  always_ff @(posedge rx_clk or negedge tb_rst_n) begin
    if (!tb_rst_n) begin
      play_index <= '0;
      line_data  <= '0;
    end else if (play) begin
      line_data  <= stim[play_index[19:0]];
      play_index <= (play_index + 1 >= stim_len) ? '0 : play_index + 1;
    end
  end

  // units under test
  cpd_cfg_framer_t       framer_cfg;
  cpd_cfg_rxsoh_t        soh_cfg;
  cpd_cfg_rxline_t       line_cfg;
  cpd_rx_beat_t          frm_beat;
  cpd_rx_beat_t          soh_beat;
  cpd_line_sts_t         soh_sts;
  logic                  rpt_valid;
  cpd_rx_report_t        rpt;
  logic                  dccr_valid;
  logic            [7:0] dccr_data;
  logic                  dccm_valid;
  logic            [7:0] dccm_data;
  logic                  dccr_ready;
  logic                  dccm_ready;
  logic                  dccr_ovf;
  logic                  dccm_ovf;

  assign framer_cfg.oof_bad = oof_bad;
  assign framer_cfg.if_good = if_good;
  assign framer_cfg.lof_set = lof_set;
  assign framer_cfg.lof_clr = lof_clr;
  assign framer_cfg.los_bits = los_bits;
  assign soh_cfg.b2_exc_thr = b2_exc_thr;
  assign soh_cfg.b2_deg_thr = b2_deg_thr;
  assign soh_cfg.b2_window = b2_window;
  assign soh_cfg.j0_tim_en = j0_tim_en;

  // trace bytes arrive first byte in the low bits
  assign line_cfg.j0_exp = j0_exp;

  cpd_rx_framer u_framer (
      .clk   (rx_clk),
      .rst_n (rx_rst_sync_n),
      .cfg_i (framer_cfg),
      .data_i(line_data),
      .beat_o(frm_beat),
      .los_o (los),
      .oof_o (oof),
      .lof_o (lof)
  );

  cpd_clk_activity u_activity (
      .rx_clk  (rx_clk),
      .rx_rst_n(rx_rst_sync_n),
      .clk     (tx_clk),
      .rst_n   (tx_rst_sync_n),
      .dead_o  (dead)
  );

  cpd_rx_soh u_soh (
      .clk         (rx_clk),
      .rst_n       (rx_rst_sync_n),
      .cfg_i       (soh_cfg),
      .cfg_line_i  (line_cfg),
      .beat_i      (frm_beat),
      .los_i       (los),
      .lof_i       (lof),
      .ptr_inc_i   ({N{ptr_inc}}),
      .ptr_dec_i   ({N{ptr_dec}}),
      .ptr_ndf_i   ({N{ptr_ndf}}),
      .beat_o      (soh_beat),
      .sts_o       (soh_sts),
      .tx_clk      (tx_clk),
      .tx_rst_n    (tx_rst_sync_n),
      .rpt_valid_o (rpt_valid),
      .rpt_o       (rpt),
      .dccr_valid_o(dccr_valid),
      .dccr_data_o (dccr_data),
      .dccr_ready_i(dccr_ready),
      .dccm_valid_o(dccm_valid),
      .dccm_data_o (dccm_data),
      .dccm_ready_i(dccm_ready),
      .dccr_ovf_o  (dccr_ovf),
      .dccm_ovf_o  (dccm_ovf)
  );

  // receive-side capture, one entry per played cycle
  logic [63:0] cap[MEM_DEPTH];

  always_ff @(posedge rx_clk or negedge tb_rst_n) begin
    if (!tb_rst_n) begin
      cap_count <= '0;
    end else if (play && (cap_count < MEM_DEPTH)) begin
      cap_count <= cap_count + 1;
    end
  end

  always_ff @(posedge rx_clk) begin
    if (play && (cap_count < MEM_DEPTH)) begin
      cap[cap_count[19:0]] <= {
        frm_beat.valid,
        frm_beat.pos.fs,
        4'(frm_beat.pos.row),
        16'(frm_beat.pos.col),
        frm_beat.scr,
        frm_beat.data,
        los,
        oof,
        lof,
        soh_sts.ms_ais,
        soh_sts.ms_rdi,
        soh_sts.b2_exc,
        soh_sts.b2_deg,
        soh_sts.j0_tim,
        soh_beat.valid,
        rx_rst_sync_n,
        dead,
        15'd0
      };
    end
  end

  // transmit-side capture
  logic [15:0] ready_lfsr;
  cpd_rx_report_t rpt_log[LOG_DEPTH];
  logic [7:0] dccr_log[LOG_DEPTH];
  logic [7:0] dccm_log[LOG_DEPTH];

  assign dccr_ready = (ready_mode == 2'd0) || ((ready_mode == 2'd1) && ready_lfsr[0]);
  assign dccm_ready = (ready_mode == 2'd0) || ((ready_mode == 2'd1) && ready_lfsr[5]);

  always_ff @(posedge tx_clk or negedge tb_rst_n) begin
    if (!tb_rst_n) begin
      ready_lfsr <= 16'hACE1;
      rpt_count <= '0;
      dccr_count <= '0;
      dccm_count <= '0;
      dccr_ovf_count <= '0;
      dccm_ovf_count <= '0;
      dcc_valid_in_reset <= 1'b0;
    end else begin
      ready_lfsr <= {
        ready_lfsr[14:0], ready_lfsr[15] ^ ready_lfsr[13] ^ ready_lfsr[12] ^ ready_lfsr[10]
      };
      if (rpt_valid) rpt_count <= rpt_count + 1;
      if (dccr_valid && dccr_ready) dccr_count <= dccr_count + 1;
      if (dccm_valid && dccm_ready) dccm_count <= dccm_count + 1;
      if (dccr_ovf) dccr_ovf_count <= dccr_ovf_count + 1;
      if (dccm_ovf) dccm_ovf_count <= dccm_ovf_count + 1;
      if ((rx_reset_edges == 2'd3 || !tx_rst_sync_n) && (dccr_valid || dccm_valid || rpt_valid)) begin
        dcc_valid_in_reset <= 1'b1;
      end
    end
  end

  // transmit edges at which the receive reset was seen low, counted to three
  logic [1:0] rx_reset_edges;

  always_ff @(posedge tx_clk or negedge tb_rst_n) begin
    if (!tb_rst_n) begin
      rx_reset_edges <= '0;
    end else if (rx_rst_sync_n) begin
      rx_reset_edges <= '0;
    end else if (rx_reset_edges != 2'd3) begin
      rx_reset_edges <= rx_reset_edges + 2'd1;
    end
  end

  // Outside the transmit reset, the transmit-side outputs may change only in the time step of a tx_clk
  // edge. A change at any other instant is a clear from another domain, which hardware would show as a
  // partly cleared state.
  realtime tx_edge_at;
  logic    tx_side_live;

  assign tx_side_live = tb_rst_n && tx_rst_sync_n;

  always @(posedge tx_clk) tx_edge_at = $realtime;

  initial off_edge_count = '0;

  always @(rpt_valid or dccr_valid or dccm_valid or dccr_ovf or dccm_ovf) begin
    if (tx_side_live && ($realtime != tx_edge_at)) off_edge_count = off_edge_count + 1;
  end

  always @(rpt) begin
    if (tx_side_live && rpt_valid && ($realtime != tx_edge_at)) off_edge_count = off_edge_count + 1;
  end

  always @(dccr_data) begin
    if (tx_side_live && dccr_valid && ($realtime != tx_edge_at)) off_edge_count = off_edge_count + 1;
  end

  always @(dccm_data) begin
    if (tx_side_live && dccm_valid && ($realtime != tx_edge_at)) off_edge_count = off_edge_count + 1;
  end

  always_ff @(posedge tx_clk) begin
    if (rpt_valid) rpt_log[rpt_count[11:0]] <= rpt;
    if (dccr_valid && dccr_ready) dccr_log[dccr_count[11:0]] <= dccr_data;
    if (dccm_valid && dccm_ready) dccm_log[dccm_count[11:0]] <= dccm_data;
  end

  // files for the test to read
  logic dump_q;

  always_ff @(posedge tx_clk) begin
    dump_q <= dump;
    if (dump && !dump_q) begin
      if (cap_count != 0) $writememh("cap.hex", cap, 0, cap_count - 1);
      if (rpt_count != 0)
        $writememh("rpt.hex", rpt_log, 0, (rpt_count > LOG_DEPTH ? LOG_DEPTH : rpt_count) - 1);
      if (dccr_count != 0)
        $writememh("dccr.hex", dccr_log, 0, (dccr_count > LOG_DEPTH ? LOG_DEPTH : dccr_count) - 1);
      if (dccm_count != 0)
        $writememh("dccm.hex", dccm_log, 0, (dccm_count > LOG_DEPTH ? LOG_DEPTH : dccm_count) - 1);
    end
  end

endmodule
