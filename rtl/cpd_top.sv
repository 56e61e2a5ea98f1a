module cpd_top
  import cpd_pkg::*;
(
  // west line
  input  logic                  rx_w_clk,
  input  logic                  rx_w_rst_n,
  input  logic [7:0]            rx_w_data,

  // east line
  input  logic                  rx_e_clk,
  input  logic                  rx_e_rst_n,
  input  logic [7:0]            rx_e_data,

  // transmit domain
  input  logic                  tx_clk,
  input  logic                  tx_rst_n,
  output logic [7:0]            tx_w_data,
  output logic [7:0]            tx_e_data,

  // tributary ingress
  input  logic [E1_W-1:0]       trib_in_slot,
  input  logic                  trib_in_valid,
  input  logic [7:0]            trib_in_data,
  input  logic [STAMP_W-1:0]    trib_in_stamp,

  // tributary egress
  output logic [E1_W-1:0]       trib_out_slot,
  output logic                  trib_out_valid,
  output logic [7:0]            trib_out_data,
  output logic [STAMP_W-1:0]    trib_out_stamp,
  output logic [TTB_W-1:0]      trib_time,
  output logic [TTB_W-1:0]      trib_time_e3,
  output logic [TTB_W-1:0]      trib_time_ds3,

  // received DCC
  output logic                  dccr_w_valid,
  output logic [7:0]            dccr_w_data,
  input  logic                  dccr_w_ready,
  output logic                  dccm_w_valid,
  output logic [7:0]            dccm_w_data,
  input  logic                  dccm_w_ready,
  output logic                  dccr_e_valid,
  output logic [7:0]            dccr_e_data,
  input  logic                  dccr_e_ready,
  output logic                  dccm_e_valid,
  output logic [7:0]            dccm_e_data,
  input  logic                  dccm_e_ready,

  // host
  input  logic                  psel,
  input  logic                  penable,
  input  logic                  pwrite,
  input  logic [REG_ADDR_W-1:0] paddr,
  input  logic [REG_DATA_W-1:0] pwdata,
  input  logic [3:0]            pstrb,
  input  logic [2:0]            pprot,
  output logic [REG_DATA_W-1:0] prdata,
  output logic                  pready,
  output logic                  pslverr,
  output logic                  irq
);

  localparam int unsigned LINES = 2;
  localparam int unsigned WEST = 0;
  localparam int unsigned EAST = 1;

  // host table ports
  localparam int unsigned UNIT_VC12XC = 0;
  localparam int unsigned UNIT_MAPPER = 1;
  localparam int unsigned UNIT_LO_A = 2;
  localparam int unsigned UNIT_LO_B = 3;
  localparam int unsigned UNIT_HOPOH = 4;
  localparam int unsigned UNIT_DESYNC = 5;
  localparam int unsigned TBL_UNITS = 6;

  // resets
  logic rx_rst_sync_n [LINES];
  logic tx_rst_sync_n;
  logic rx_rst_in_tx [LINES];
  logic rx_clk [LINES];
  logic rx_rst_in_n [LINES];
  logic [7:0] rx_data [LINES];

  assign rx_clk[WEST] = rx_w_clk;
  assign rx_clk[EAST] = rx_e_clk;
  assign rx_rst_in_n[WEST] = rx_w_rst_n;
  assign rx_rst_in_n[EAST] = rx_e_rst_n;
  assign rx_data[WEST] = rx_w_data;
  assign rx_data[EAST] = rx_e_data;

  // received DCC
  logic       dccr_valid [LINES];
  logic [7:0] dccr_data [LINES];
  logic       dccr_ready [LINES];
  logic       dccm_valid [LINES];
  logic [7:0] dccm_data [LINES];
  logic       dccm_ready [LINES];

  assign dccr_w_valid = dccr_valid[WEST];
  assign dccr_w_data = dccr_data[WEST];
  assign dccr_ready[WEST] = dccr_w_ready;
  assign dccm_w_valid = dccm_valid[WEST];
  assign dccm_w_data = dccm_data[WEST];
  assign dccm_ready[WEST] = dccm_w_ready;
  assign dccr_e_valid = dccr_valid[EAST];
  assign dccr_e_data = dccr_data[EAST];
  assign dccr_ready[EAST] = dccr_e_ready;
  assign dccm_e_valid = dccm_valid[EAST];
  assign dccm_e_data = dccm_data[EAST];
  assign dccm_ready[EAST] = dccm_e_ready;

  cpd_rst_sync u_tx_rst_sync (
    .clk      (tx_clk),
    .rst_in_n (tx_rst_n),
    .rst_out_n(tx_rst_sync_n)
  );

  // configuration
  cpd_cfg_t cfg;
  cpd_cfg_t cfg_snap;
  logic     cfg_toggle;
  cpd_cfg_t cfg_rx [LINES];
  logic     commit;
  logic [TBL_UNITS-1:0] commit_busy;

  // transmit timing and its aligned copies
  cpd_tx_time_t tm;
  cpd_tx_time_t tm_add;
  cpd_tx_time_t tm_line;
  cpd_tx_time_t tm_xc;

  // streams
  cpd_rx_beat_t   rx_frm_beat [LINES];
  cpd_rx_beat_t   rx_soh_beat [LINES];
  cpd_tx_beat_t   hopp_beat [LINES];
  cpd_tx_beat_t   mon_beat [LINES];
  cpd_tx_beat_t   map_beat;
  cpd_tx_beat_t   add_beat;
  cpd_tx_beat_t   xc_tx_beat;
  cpd_tx_beat_t   xc_a_beat;
  cpd_tx_beat_t   xc_b_beat;
  cpd_xc_from_t   xc_a_from;
  cpd_xc_from_t   xc_b_from;
  cpd_vc12_beat_t vc12_a;
  cpd_vc12_beat_t vc12_b;
  cpd_sncp_sel_t  sncp_sel;

  // receive-domain status
  logic          rx_los [LINES];
  logic          rx_oof [LINES];
  logic          rx_lof [LINES];
  cpd_line_sts_t rx_soh_sts [LINES];
  logic [N-1:0]  rx_ptr_inc [LINES];
  logic [N-1:0]  rx_ptr_dec [LINES];
  logic [N-1:0]  rx_ptr_ndf [LINES];

  // transmit-domain status
  cpd_line_sts_t  line_sts_rx [LINES];
  cpd_line_sts_t  line_sts [LINES];
  logic           clk_dead [LINES];
  logic           line_fail [LINES];
  logic [LINES-1:0] line_sf;
  logic [LINES-1:0] line_sd;
  logic           rpt_valid [LINES];
  cpd_rx_report_t rpt [LINES];
  logic           dcc_ovf [LINES][2];
  cpd_ho_sts_t [N-1:0] ho_sts [LINES];
  logic           ho_cnt_valid [LINES];
  cpd_ho_cnt_t [N-1:0] ho_cnt [LINES];
  cpd_j1_pub_t    j1_pub [LINES];
  cpd_j2_acc_t    j2_acc [LINES];
  cpd_reg_req_t   j1_exp_req [LINES];
  cpd_reg_rsp_t   j1_exp_rsp [LINES];
  logic           j1_exp_busy [LINES];
  logic [N-1:0]   hopp_slip [LINES];
  logic           msp_east;
  logic [N-1:0]   xc_break_4c  [3];
  logic [N-1:0]   xc_break_16c [3];
  logic           msp_switch;
  logic           trib_seq_err;
  logic           lo_change_a;
  logic           lo_change_b;
  logic           sncp_switch;
  logic           desync_slip;
  logic           mapper_slip;
  cpd_status_t    status;

  // cross-unit lookups
  cpd_add_lookup_req_t add_req;
  cpd_add_lookup_rsp_t add_rsp;
  logic                add_fs;
  tpos_t               sts_a_addr;
  tpos_t               sts_b_addr;
  cpd_lo_sts_t         sts_a;
  cpd_lo_sts_t         sts_b;
  tpos_t               pub_a_addr;
  tpos_t               pub_b_addr;
  cpd_lo_pub_t         pub_a;
  cpd_lo_pub_t         pub_b;

  // groups and VC-3 paths
  tug3_t                             grp_add_idx;
  cpd_grp_view_t                     grp_add;
  tug3_t                             grp_g1_idx;
  cpd_grp_view_t                     grp_g1;
  tug3_t                             tug3_add_idx;
  cpd_tug3_view_t                    tug3_add;
  tug3_t                             grp_drop_idx;
  cpd_grp_view_t                     grp_drop;
  tug3_t                             tug3_drop_idx;
  cpd_tug3_view_t                    tug3_drop;
  tug3_t                             tug3_lane_idx [LINES];
  cpd_tug3_view_t                    tug3_lane [LINES];
  tug3_t                             vc3_sts_idx [LINES];
  cpd_vc3_def_t                      vc3_sts [LINES];
  tug3_t                             vc3_pub_idx [LINES];
  cpd_vc3_pub_t                      vc3_pub [LINES];
  cpd_vc3_cnt_ev_t                   vc3_cnt [LINES];
  cpd_vc3_beat_t                     vc3_a;
  cpd_vc3_beat_t                     vc3_b;
  logic                              vc3_change_a;
  logic                              vc3_change_b;

  // transmit DCC from the host
  logic [1:0]   dcc_tx_pop [LINES];
  logic [1:0]   dcc_tx_avail [LINES];
  logic [7:0]   dcc_tx_byte [LINES][2];

  // host tables
  cpd_reg_req_t tbl_req [TBL_UNITS];
  cpd_reg_rsp_t tbl_rsp [TBL_UNITS];

  // receive lines
  for (genvar l = 0; l < LINES; l++) begin : g_line
    cpd_rst_sync u_rx_rst_sync (
      .clk      (rx_clk[l]),
      .rst_in_n (rx_rst_in_n[l]),
      .rst_out_n(rx_rst_sync_n[l])
    );

    cpd_cfg_cdc u_cfg_cdc (
      .rx_clk    (rx_clk[l]),
      .rx_rst_n  (rx_rst_sync_n[l]),
      .rx_fs     (rx_frm_beat[l].valid & rx_frm_beat[l].pos.fs),
      .tx_rst_n  (tx_rst_n),
      .snap_i    (cfg_snap),
      .toggle_i  (cfg_toggle),
      .cfg_o     (cfg_rx[l])
    );

    cpd_rx_framer u_rx_framer (
      .clk      (rx_clk[l]),
      .rst_n    (rx_rst_sync_n[l]),
      .cfg_i    (cfg_rx[l].framer),
      .data_i   (rx_data[l]),
      .beat_o   (rx_frm_beat[l]),
      .los_o    (rx_los[l]),
      .oof_o    (rx_oof[l]),
      .lof_o    (rx_lof[l])
    );

    cpd_clk_activity u_clk_activity (
      .rx_clk   (rx_clk[l]),
      .rx_rst_n (rx_rst_sync_n[l]),
      .clk      (tx_clk),
      .rst_n    (tx_rst_sync_n),
      .dead_o   (clk_dead[l])
    );

    cpd_rx_soh u_rx_soh (
      .clk          (rx_clk[l]),
      .rst_n        (rx_rst_sync_n[l]),
      .cfg_i        (cfg_rx[l].rxsoh),
      .cfg_line_i   (cfg_rx[l].rxline[l]),
      .beat_i       (rx_frm_beat[l]),
      .los_i        (rx_los[l]),
      .lof_i        (rx_lof[l]),
      .ptr_inc_i    (rx_ptr_inc[l]),
      .ptr_dec_i    (rx_ptr_dec[l]),
      .ptr_ndf_i    (rx_ptr_ndf[l]),
      .beat_o       (rx_soh_beat[l]),
      .sts_o        (rx_soh_sts[l]),
      .tx_clk       (tx_clk),
      .tx_rst_n     (tx_rst_sync_n),
      .rpt_valid_o  (rpt_valid[l]),
      .rpt_o        (rpt[l]),
      .dccr_valid_o (dccr_valid[l]),
      .dccr_data_o  (dccr_data[l]),
      .dccr_ready_i (dccr_ready[l]),
      .dccm_valid_o (dccm_valid[l]),
      .dccm_data_o  (dccm_data[l]),
      .dccm_ready_i (dccm_ready[l]),
      .dccr_ovf_o   (dcc_ovf[l][0]),
      .dccm_ovf_o   (dcc_ovf[l][1])
    );

    // line defects to the transmit domain
    cpd_line_sts_t rx_line_sts;

    always_comb begin
      rx_line_sts = rx_soh_sts[l];
      rx_line_sts.los = rx_los[l];
      rx_line_sts.oof = rx_oof[l];
      rx_line_sts.lof = rx_lof[l];
    end

    // the receive reset reaches transmit logic only as a synchronized level, which shows as LOS
    cpd_line_sts_cdc u_line_sts_cdc (
      .rx_rst_n  (rx_rst_sync_n[l]),
      .rx_sts_i  (rx_line_sts),
      .clk       (tx_clk),
      .rst_n     (tx_rst_sync_n),
      .rx_reset_o(rx_rst_in_tx[l]),
      .sts_o     (line_sts_rx[l])
    );

    // a line with a stopped clock looks like LOS
    always_comb begin
      line_sts[l] = line_sts_rx[l];
      line_sts[l].los = line_sts_rx[l].los | clk_dead[l];
      line_fail[l] = line_sts[l].los | line_sts[l].lof | line_sts[l].ms_ais;
      line_sf[l] = line_fail[l] | line_sts[l].b2_exc;
      line_sd[l] = line_sts[l].b2_deg;
    end

    cpd_hopp u_hopp (
      .rx_clk      (rx_clk[l]),
      .rx_rst_n    (rx_rst_sync_n[l]),
      .rx_beat_i   (rx_soh_beat[l]),
      .rx_fail_i   (rx_lof[l] | rx_los[l] | rx_soh_sts[l].ms_ais),
      .rx_ptr_inc_o(rx_ptr_inc[l]),
      .rx_ptr_dec_o(rx_ptr_dec[l]),
      .rx_ptr_ndf_o(rx_ptr_ndf[l]),
      .tx_clk      (tx_clk),
      .tx_rst_n    (tx_rst_sync_n),
      .tm_i        (tm_line),
      .line_fail_i (line_fail[l]),
      .beat_o      (hopp_beat[l]),
      .slip_o      (hopp_slip[l])
    );

    cpd_ho_pohmon u_ho_pohmon (
      .clk         (tx_clk),
      .rst_n       (tx_rst_sync_n),
      .cfg_i       (cfg.ho),
      .beat_i      (hopp_beat[l]),
      .beat_o      (mon_beat[l]),
      .sts_o       (ho_sts[l]),
      .cnt_valid_o (ho_cnt_valid[l]),
      .cnt_o       (ho_cnt[l]),
      .commit_i    (commit),
      .exp_req_i   (j1_exp_req[l]),
      .exp_rsp_o   (j1_exp_rsp[l]),
      .exp_busy_o  (j1_exp_busy[l]),
      .j1_o        (j1_pub[l])
    );
  end

  // transmit timing
  cpd_tx_timing u_tx_timing (
    .clk  (tx_clk),
    .rst_n(tx_rst_sync_n),
    .tm_o (tm)
  );

  cpd_pipe #(
    .T    (cpd_tx_time_t),
    .DEPTH(XC_IN_LAT - ADD_PATH_LAT)
  ) u_tm_add (
    .clk  (tx_clk),
    .rst_n(tx_rst_sync_n),
    .d_i  (tm),
    .q_o  (tm_add)
  );

  cpd_pipe #(
    .T    (cpd_tx_time_t),
    .DEPTH(XC_IN_LAT - LINE_PATH_LAT)
  ) u_tm_line (
    .clk  (tx_clk),
    .rst_n(tx_rst_sync_n),
    .d_i  (tm),
    .q_o  (tm_line)
  );

  cpd_pipe #(
    .T    (cpd_tx_time_t),
    .DEPTH(XC_IN_LAT)
  ) u_tm_xc (
    .clk  (tx_clk),
    .rst_n(tx_rst_sync_n),
    .d_i  (tm),
    .q_o  (tm_xc)
  );

  // group time bases, aligned with tm
  ttb_t gtb_e3;
  ttb_t gtb_ds3;

  cpd_group_time u_group_time (
    .clk      (tx_clk),
    .rst_n    (tx_rst_sync_n),
    .gtb_e3_o (gtb_e3),
    .gtb_ds3_o(gtb_ds3)
  );

  // the desynchronizer's group engine works ahead of its egress visits
  ttb_t gtb_lead_e3;
  ttb_t gtb_lead_ds3;

  cpd_group_time #(
    .LEAD(DESYNC_GTB_LEAD)
  ) u_group_time_lead (
    .clk      (tx_clk),
    .rst_n    (tx_rst_sync_n),
    .gtb_e3_o (gtb_lead_e3),
    .gtb_ds3_o(gtb_lead_ds3)
  );

  // add path
  cpd_mapper u_mapper (
    .clk           (tx_clk),
    .rst_n         (tx_rst_sync_n),
    .cfg_i         (cfg.mapper),
    .tm_i          (tm_add),
    .trib_slot_i   (trib_in_slot),
    .trib_valid_i  (trib_in_valid),
    .trib_data_i   (trib_in_data),
    .trib_stamp_i  (trib_in_stamp),
    .add_fs_o      (add_fs),
    .add_req_o     (add_req),
    .add_rsp_i     (add_rsp),
    .pub_a_addr_o  (pub_a_addr),
    .pub_a_i       (pub_a),
    .pub_b_addr_o  (pub_b_addr),
    .pub_b_i       (pub_b),
    .sncp_sel_i    (sncp_sel),
    .grp_idx_o     (grp_add_idx),
    .grp_i         (grp_add),
    .grp_g1_idx_o  (grp_g1_idx),
    .grp_g1_i      (grp_g1),
    .tug3_idx_o    (tug3_add_idx),
    .tug3_i        (tug3_add),
    .vc3_pub_a_idx_o(vc3_pub_idx[0]),
    .vc3_pub_a_i   (vc3_pub[0]),
    .vc3_pub_b_idx_o(vc3_pub_idx[1]),
    .vc3_pub_b_i   (vc3_pub[1]),
    .gtb_e3_i      (gtb_e3),
    .gtb_ds3_i     (gtb_ds3),
    .j1_len64_i    (cfg.vc3.j1_len64),
    .commit_i      (commit),
    .commit_busy_o (commit_busy[UNIT_MAPPER]),
    .reg_req_i     (tbl_req[UNIT_MAPPER]),
    .reg_rsp_o     (tbl_rsp[UNIT_MAPPER]),
    .beat_o        (map_beat),
    .seq_err_o     (trib_seq_err),
    .slip_o        (mapper_slip)
  );

  cpd_ho_pohgen u_ho_pohgen (
    .clk          (tx_clk),
    .rst_n        (tx_rst_sync_n),
    .cfg_i        (cfg.ho),
    .cfg_xc_a_i   (cfg.xc_a),
    .msp_east_i   (msp_east),
    .ho_sts_i     (ho_sts),
    .cnt_valid_i  (ho_cnt_valid),
    .cnt_i        (ho_cnt),
    .commit_i     (commit),
    .commit_busy_o(commit_busy[UNIT_HOPOH]),
    .reg_req_i    (tbl_req[UNIT_HOPOH]),
    .reg_rsp_o    (tbl_rsp[UNIT_HOPOH]),
    .exp_req_o    (j1_exp_req),
    .exp_rsp_i    (j1_exp_rsp),
    .exp_busy_i   (j1_exp_busy),
    .beat_i       (map_beat),
    .beat_o       (add_beat)
  );

  // VC-4 cross-connect and MSP
  cpd_vc4_xc_group u_vc4_xc_group (
    .clk        (tx_clk),
    .rst_n      (tx_rst_sync_n),
    .cfg_tx_i   (cfg.xc_tx),
    .cfg_a_i    (cfg.xc_a),
    .cfg_b_i    (cfg.xc_b),
    .msp_east_i (msp_east),
    .fs_i       (tm_xc.pos.fs),
    .break_4c_o (xc_break_4c),
    .break_16c_o(xc_break_16c)
  );

  cpd_vc4_xc u_vc4_xc (
    .clk         (tx_clk),
    .rst_n       (tx_rst_sync_n),
    .cfg_tx_i    (cfg.xc_tx),
    .cfg_a_i     (cfg.xc_a),
    .cfg_b_i     (cfg.xc_b),
    .cfg_msp_i   (cfg.msp),
    .tm_i        (tm_xc),
    .west_i      (mon_beat[WEST]),
    .east_i      (mon_beat[EAST]),
    .add_i       (add_beat),
    .sf_i        (line_sf),
    .sd_i        (line_sd),
    .break_4c_i  (xc_break_4c),
    .break_16c_i (xc_break_16c),
    .tx_o        (xc_tx_beat),
    .a_o         (xc_a_beat),
    .b_o         (xc_b_beat),
    .a_from_o    (xc_a_from),
    .b_from_o    (xc_b_from),
    .msp_east_o  (msp_east),
    .msp_switch_o(msp_switch)
  );

  // transmit section
  cpd_tx_soh u_tx_soh (
    .clk           (tx_clk),
    .rst_n         (tx_rst_sync_n),
    .cfg_i         (cfg.txport),
    .beat_i        (xc_tx_beat),
    .line_sts_i    (line_sts),
    .rpt_valid_i   (rpt_valid),
    .rpt_i         (rpt),
    .dcc_pop_o     (dcc_tx_pop),
    .dcc_avail_i   (dcc_tx_avail),
    .dcc_byte_i    (dcc_tx_byte),
    .tx_w_data_o   (tx_w_data),
    .tx_e_data_o   (tx_e_data)
  );

  // low-order receive lanes
  cpd_lo_rx #(
    .LANE(0)
  ) u_lo_rx_a (
    .clk           (tx_clk),
    .rst_n         (tx_rst_sync_n),
    .cfg_i         (cfg.lo),
    .ho_cfg_i      (cfg.ho),
    .beat_i        (xc_a_beat),
    .from_i        (xc_a_from),
    .west_i        (mon_beat[WEST]),
    .east_i        (mon_beat[EAST]),
    .vc12_o        (vc12_a),
    .sts_addr_i    (sts_a_addr),
    .sts_o         (sts_a),
    .pub_addr_i    (pub_a_addr),
    .pub_o         (pub_a),
    .commit_i      (commit),
    .commit_busy_o (commit_busy[UNIT_LO_A]),
    .reg_req_i     (tbl_req[UNIT_LO_A]),
    .reg_rsp_o     (tbl_rsp[UNIT_LO_A]),
    .j2_o          (j2_acc[0]),
    .change_o      (lo_change_a),
    .tug3_idx_o    (tug3_lane_idx[0]),
    .tug3_i        (tug3_lane[0]),
    .ho_sts_i      (ho_sts),
    .j1_len64_i    (cfg.vc3.j1_len64),
    .vc3_o         (vc3_a),
    .vc3_sts_idx_i (vc3_sts_idx[0]),
    .vc3_sts_o     (vc3_sts[0]),
    .vc3_pub_idx_i (vc3_pub_idx[0]),
    .vc3_pub_o     (vc3_pub[0]),
    .vc3_cnt_o     (vc3_cnt[0]),
    .vc3_change_o  (vc3_change_a)
  );

  cpd_lo_rx #(
    .LANE(1)
  ) u_lo_rx_b (
    .clk           (tx_clk),
    .rst_n         (tx_rst_sync_n),
    .cfg_i         (cfg.lo),
    .ho_cfg_i      (cfg.ho),
    .beat_i        (xc_b_beat),
    .from_i        (xc_b_from),
    .west_i        (mon_beat[WEST]),
    .east_i        (mon_beat[EAST]),
    .vc12_o        (vc12_b),
    .sts_addr_i    (sts_b_addr),
    .sts_o         (sts_b),
    .pub_addr_i    (pub_b_addr),
    .pub_o         (pub_b),
    .commit_i      (commit),
    .commit_busy_o (commit_busy[UNIT_LO_B]),
    .reg_req_i     (tbl_req[UNIT_LO_B]),
    .reg_rsp_o     (tbl_rsp[UNIT_LO_B]),
    .j2_o          (j2_acc[1]),
    .change_o      (lo_change_b),
    .tug3_idx_o    (tug3_lane_idx[1]),
    .tug3_i        (tug3_lane[1]),
    .ho_sts_i      (ho_sts),
    .j1_len64_i    (cfg.vc3.j1_len64),
    .vc3_o         (vc3_b),
    .vc3_sts_idx_i (vc3_sts_idx[1]),
    .vc3_sts_o     (vc3_sts[1]),
    .vc3_pub_idx_i (vc3_pub_idx[1]),
    .vc3_pub_o     (vc3_pub[1]),
    .vc3_cnt_o     (vc3_cnt[1]),
    .vc3_change_o  (vc3_change_b)
  );

  // VC-12 cross-connect and SNCP
  cpd_vc12_xc u_vc12_xc (
    .clk           (tx_clk),
    .rst_n         (tx_rst_sync_n),
    .cfg_i         (cfg.sncp),
    .tm_i          (tm),
    .add_fs_i      (add_fs),
    .add_req_i     (add_req),
    .add_rsp_o     (add_rsp),
    .sts_a_addr_o  (sts_a_addr),
    .sts_a_i       (sts_a),
    .sts_b_addr_o  (sts_b_addr),
    .sts_b_i       (sts_b),
    .sel_o         (sncp_sel),
    .commit_i      (commit),
    .commit_busy_o (commit_busy[UNIT_VC12XC]),
    .reg_req_i     (tbl_req[UNIT_VC12XC]),
    .reg_rsp_o     (tbl_rsp[UNIT_VC12XC]),
    .switch_o      (sncp_switch),
    .grp_add_idx_i (grp_add_idx),
    .grp_add_o     (grp_add),
    .grp_g1_idx_i  (grp_g1_idx),
    .grp_g1_o      (grp_g1),
    .tug3_add_idx_i(tug3_add_idx),
    .tug3_add_o    (tug3_add),
    .grp_drop_idx_i(grp_drop_idx),
    .grp_drop_o    (grp_drop),
    .tug3_drop_idx_i(tug3_drop_idx),
    .tug3_drop_o   (tug3_drop),
    .tug3_a_idx_i  (tug3_lane_idx[0]),
    .tug3_a_o      (tug3_lane[0]),
    .tug3_b_idx_i  (tug3_lane_idx[1]),
    .tug3_b_o      (tug3_lane[1]),
    .vc3_sts_a_idx_o(vc3_sts_idx[0]),
    .vc3_sts_a_i   (vc3_sts[0]),
    .vc3_sts_b_idx_o(vc3_sts_idx[1]),
    .vc3_sts_b_i   (vc3_sts[1])
  );

  // desynchronizer
  cpd_desync u_desync (
    .clk           (tx_clk),
    .rst_n         (tx_rst_sync_n),
    .cfg_i         (cfg.desync),
    .tm_i          (tm),
    .vc12_a_i      (vc12_a),
    .vc12_b_i      (vc12_b),
    .sel_i         (sncp_sel),
    .grp_idx_o     (grp_drop_idx),
    .grp_i         (grp_drop),
    .tug3_idx_o    (tug3_drop_idx),
    .tug3_i        (tug3_drop),
    .gtb_e3_i      (gtb_lead_e3),
    .gtb_ds3_i     (gtb_lead_ds3),
    .vc3_a_i       (vc3_a),
    .vc3_b_i       (vc3_b),
    .commit_i      (commit),
    .commit_busy_o (commit_busy[UNIT_DESYNC]),
    .reg_req_i     (tbl_req[UNIT_DESYNC]),
    .reg_rsp_o     (tbl_rsp[UNIT_DESYNC]),
    .trib_slot_o   (trib_out_slot),
    .trib_valid_o  (trib_out_valid),
    .trib_data_o   (trib_out_data),
    .trib_stamp_o  (trib_out_stamp),
    .slip_o        (desync_slip)
  );

  assign trib_time = tm.ttb;
  assign trib_time_e3 = gtb_e3;
  assign trib_time_ds3 = gtb_ds3;

  // alarm sources
  always_comb begin
    status = '0;
    for (int l = 0; l < int'(LINES); l++) begin
      status.line[l] = line_sts[l];
      status.rx_reset[l] = rx_rst_in_tx[l];
      status.clk_dead[l] = clk_dead[l];
      status.ho[l] = ho_sts[l];
      status.hopp_slip[l] = hopp_slip[l];
      status.dcc_ovf[l][0] = dcc_ovf[l][0];
      status.dcc_ovf[l][1] = dcc_ovf[l][1];
    end
    status.msp_east = msp_east;
    status.msp_switch = msp_switch;
    status.trib_seq_err = trib_seq_err;
    status.lo_change = {lo_change_b, lo_change_a};
    status.sncp_switch = sncp_switch;
    status.desync_slip = desync_slip;
    status.mapper_slip = mapper_slip;
    status.vc3_change = {vc3_change_b, vc3_change_a};
  end

  // host
  cpd_host #(
    .TBL_UNITS(TBL_UNITS)
  ) u_host (
    .clk          (tx_clk),
    .rst_n        (tx_rst_sync_n),
    .psel_i       (psel),
    .penable_i    (penable),
    .pwrite_i     (pwrite),
    .paddr_i      (paddr),
    .pwdata_i     (pwdata),
    .pstrb_i      (pstrb),
    .pprot_i      (pprot),
    .prdata_o     (prdata),
    .pready_o     (pready),
    .pslverr_o    (pslverr),
    .irq_o        (irq),
    .tm_i         (tm),
    .cfg_o        (cfg),
    .cfg_snap_o   (cfg_snap),
    .cfg_toggle_o (cfg_toggle),
    .commit_o     (commit),
    .commit_busy_i(commit_busy),
    .tbl_req_o    (tbl_req),
    .tbl_rsp_i    (tbl_rsp),
    .status_i     (status),
    .rpt_valid_i  (rpt_valid),
    .rpt_i        (rpt),
    .ho_cnt_valid_i(ho_cnt_valid),
    .ho_cnt_i     (ho_cnt),
    .vc3_cnt_i    (vc3_cnt),
    .j1_pub_i     (j1_pub),
    .j2_i         (j2_acc),
    .dcc_pop_i    (dcc_tx_pop),
    .dcc_avail_o  (dcc_tx_avail),
    .dcc_byte_o   (dcc_tx_byte)
  );

endmodule
