module cpd_tx_soh_tb
  import cpd_pkg::*;
#(
    parameter int unsigned SECOND_FRAMES = FRAMES_PER_SECOND,
    parameter bit          PAYLOAD_RESET = 1'b1,
    parameter int unsigned BEAT_LAG      = 0
) (
    input  logic               clk,
    input  logic               rst_in_n,
    input  logic               hold_off,
    input  logic [        1:0] force_ms_ais,
    input  logic [        1:0] force_ms_rdi,
    input  logic [        1:0] auto_ms_rdi,
    input  logic [        1:0] b1_inv,
    input  logic [        1:0] b2_inv,
    input  logic [       15:0] k1,
    input  logic [       15:0] k2,
    input  logic [        7:0] s1,
    input  logic [       15:0] e1,
    input  logic [       15:0] e2,
    input  logic [       15:0] f1,
    input  logic [      255:0] j0,
    input  logic [        1:0] los,
    input  logic [        1:0] lof,
    input  logic [        1:0] ms_ais,
    input  logic [        1:0] rpt_valid,
    input  logic [       19:0] rpt_b2_err,
    input  logic [        3:0] dcc_push,
    input  logic [        7:0] dcc_data,
    output logic [        3:0] dcc_pop,
    output logic               fs,
    output logic [  ROW_W-1:0] row,
    output logic [  COL_W-1:0] col,
    output logic [ SLOT_W-1:0] slot,
    output logic [        1:0] mf,
    output logic [FRAME_W-1:0] frame,
    output logic               sec,
    output logic [  TTB_W-1:0] ttb,
    output logic               ttb_tick,
    output logic [   E1_W-1:0] trib_slot,
    output logic               beat_fs,
    output logic [  ROW_W-1:0] beat_row,
    output logic [  COL_W-1:0] beat_col,
    output logic [        7:0] beat_data,
    output logic [        7:0] tx_w_data,
    output logic [        7:0] tx_e_data
);

  // reset held from time zero, since input ports start with random values
  logic hold = 1'b1;
  logic rst_n;

  always_comb rst_n = rst_in_n && !hold;

  always @(posedge hold_off) hold = 1'b0;

  cpd_tx_time_t           tm;
  cpd_tx_beat_t           beat;
  cpd_tx_beat_t           beat_early;
  cpd_cfg_txport_t [ 1:0] cfg;
  cpd_line_sts_t          line_sts   [2];
  logic                   rpt_valid_u[2];
  cpd_rx_report_t         rpt        [2];
  logic            [ 1:0] pop        [2];
  logic            [ 1:0] avail      [2];
  logic            [ 7:0] head       [2] [2];
  logic            [15:0] payload;

  cpd_tx_timing #(
      .SECOND_FRAMES(SECOND_FRAMES)
  ) u_timing (
      .clk  (clk),
      .rst_n(rst_n),
      .tm_o (tm)
  );

  // payload source, a free-running 16-bit lfsr
  logic [15:0] payload_next;

  assign payload_next = {payload[14:0], payload[15] ^ payload[13] ^ payload[12] ^ payload[10]};

  if (PAYLOAD_RESET) begin : g_payload_reset
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        payload <= 16'hACE1;
      end else begin
        payload <= payload_next;
      end
    end
  end else begin : g_payload_free
    // keeps its random initial value through reset, as the data path of an upstream unit does
    always_ff @(posedge clk) payload <= payload_next;
  end

  always_comb begin
    beat_early = '0;
    beat_early.pos = tm.pos;
    beat_early.data = payload[7:0];
    beat_early.pl = (tm.pos.col >= COL_W'(SOH_COLS));
  end

  // stands for the cross-connect and pointer pipeline between the timing generator and the unit
  cpd_pipe #(
      .T    (cpd_tx_beat_t),
      .DEPTH(BEAT_LAG)
  ) u_lag (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (beat_early),
      .q_o  (beat)
  );

  always_comb begin
    cfg = '0;
    for (int p = 0; p < 2; p++) begin
      cfg[p].force_ms_ais = force_ms_ais[p];
      cfg[p].force_ms_rdi = force_ms_rdi[p];
      cfg[p].auto_ms_rdi = auto_ms_rdi[p];
      cfg[p].b1_inv = b1_inv[p];
      cfg[p].b2_inv = b2_inv[p];
      cfg[p].k1 = k1[8*p+:8];
      cfg[p].k2 = k2[8*p+:8];
      cfg[p].s1 = s1[4*p+:4];
      cfg[p].e1 = e1[8*p+:8];
      cfg[p].e2 = e2[8*p+:8];
      cfg[p].f1 = f1[8*p+:8];
      cfg[p].j0 = j0[128*p+:128];
      line_sts[p] = '0;
      line_sts[p].los = los[p];
      line_sts[p].lof = lof[p];
      line_sts[p].ms_ais = ms_ais[p];
      rpt_valid_u[p] = rpt_valid[p];
      rpt[p] = '0;
      rpt[p].b2_err = rpt_b2_err[10*p+:10];
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_port
    for (genvar k = 0; k < 2; k++) begin : g_kind
      cpd_host_dcc_fifo #(
          .DEPTH(32)
      ) u_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .push_i (dcc_push[2*p+k]),
          .data_i (dcc_data),
          .full_o (),
          .level_o(),
          .avail_o(avail[p][k]),
          .head_o (head[p][k]),
          .pop_i  (pop[p][k])
      );
      assign dcc_pop[2*p+k] = pop[p][k];
    end
  end

  cpd_tx_soh u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_i      (cfg),
      .beat_i     (beat),
      .line_sts_i (line_sts),
      .rpt_valid_i(rpt_valid_u),
      .rpt_i      (rpt),
      .dcc_pop_o  (pop),
      .dcc_avail_i(avail),
      .dcc_byte_i (head),
      .tx_w_data_o(tx_w_data),
      .tx_e_data_o(tx_e_data)
  );

  assign fs = tm.pos.fs;
  assign row = tm.pos.row;
  assign col = tm.pos.col;
  assign slot = tm.pos.slot;
  assign mf = tm.mf;
  assign frame = tm.frame;
  assign sec = tm.sec;
  assign ttb = tm.ttb;
  assign ttb_tick = tm.ttb_tick;
  assign trib_slot = tm.trib_slot;
  assign beat_fs = beat.pos.fs;
  assign beat_row = beat.pos.row;
  assign beat_col = beat.pos.col;
  assign beat_data = beat.data;

endmodule
