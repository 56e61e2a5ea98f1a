module cpd_desync
  import cpd_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  cpd_cfg_desync_t                                 cfg_i,
    input  cpd_tx_time_t                                    tm_i,
    input  cpd_vc12_beat_t                                  vc12_a_i,
    input  cpd_vc12_beat_t                                  vc12_b_i,
    input  cpd_sncp_sel_t                                   sel_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the add addresses and the TUG-3 structures belong to other units
    input  cpd_grp_tbl_t                                    grp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ttb_t                                            gtb_e3_i,
    input  ttb_t                                            gtb_ds3_i,
    input  cpd_grp_sncp_t   [TRIB_GROUPS-1:0]               grp_sncp_i,
    input  cpd_vc3_beat_t                                   vc3_a_i,
    input  cpd_vc3_beat_t                                   vc3_b_i,
    input  logic            [          N-1:0][C3_ADJ_W-1:0] au_adj_a_i,
    input  logic            [          N-1:0][C3_ADJ_W-1:0] au_adj_b_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the unit has no two-bank table and its one table is read only
    input  logic                                            commit_i,
    output logic                                            commit_busy_o,
    input  cpd_reg_req_t                                    reg_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output cpd_reg_rsp_t                                    reg_rsp_o,
    output e1_t                                             trib_slot_o,
    output logic                                            trib_valid_o,
    output byte_t                                           trib_data_o,
    output stamp_t                                          trib_stamp_o,
    output logic                                            slip_o
);

  localparam int unsigned STORE_AW = E1_W + 2;
  localparam int unsigned VISITS = TRIB_GROUP_SLOTS;

  logic                              pub_re;
  tpos_t                             pub_a_raddr;
  tpos_t                             pub_b_raddr;
  cpd_desync_pub_t                   pub_a;
  cpd_desync_pub_t                   pub_b;
  logic                              store_a_re;
  logic                              store_b_re;
  logic            [   STORE_AW-1:0] store_a_raddr;
  logic            [   STORE_AW-1:0] store_b_raddr;
  logic            [           63:0] store_a;
  logic            [           63:0] store_b;
  logic                              ready_a;
  logic                              ready_b;
  logic                              ready_egress;
  logic                              visit;
  e1_t                               visit_e1;
  logic            [ REG_DATA_W-1:0] visit_status;
  e1_t                               e1_slot;
  logic                              e1_valid;
  byte_t                             e1_data;
  stamp_t                            e1_stamp;
  logic                              e1_slip;

  logic            [TRIB_GROUPS-1:0] group_park;

  // destuffers
  cpd_desync_destuff #(
      .STORE_AW(STORE_AW)
  ) u_destuff_a (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame_i      (tm_i.frame),
      .ttb_i        (tm_i.ttb[DESYNC_TTB_W-1:0]),
      .beat_i       (vc12_a_i),
      .store_re_i   (store_a_re),
      .store_raddr_i(store_a_raddr),
      .store_rdata_o(store_a),
      .pub_re_i     (pub_re),
      .pub_raddr_i  (pub_a_raddr),
      .pub_rdata_o  (pub_a),
      .ready_o      (ready_a)
  );

  cpd_desync_destuff #(
      .STORE_AW(STORE_AW)
  ) u_destuff_b (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame_i      (tm_i.frame),
      .ttb_i        (tm_i.ttb[DESYNC_TTB_W-1:0]),
      .beat_i       (vc12_b_i),
      .store_re_i   (store_b_re),
      .store_raddr_i(store_b_raddr),
      .store_rdata_o(store_b),
      .pub_re_i     (pub_re),
      .pub_raddr_i  (pub_b_raddr),
      .pub_rdata_o  (pub_b),
      .ready_o      (ready_b)
  );

  // egress
  cpd_desync_egress #(
      .STORE_AW(STORE_AW)
  ) u_egress (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_i          (cfg_i),
      .tm_i           (tm_i),
      .sel_i          (sel_i),
      .park_i         (group_park),
      .pub_re_o       (pub_re),
      .pub_a_raddr_o  (pub_a_raddr),
      .pub_b_raddr_o  (pub_b_raddr),
      .pub_a_i        (pub_a),
      .pub_b_i        (pub_b),
      .store_a_re_o   (store_a_re),
      .store_b_re_o   (store_b_re),
      .store_a_raddr_o(store_a_raddr),
      .store_b_raddr_o(store_b_raddr),
      .store_a_i      (store_a),
      .store_b_i      (store_b),
      .slot_o         (e1_slot),
      .valid_o        (e1_valid),
      .data_o         (e1_data),
      .stamp_o        (e1_stamp),
      .slip_o         (e1_slip),
      .visit_o        (visit),
      .visit_e1_o     (visit_e1),
      .visit_status_o (visit_status),
      .ready_o        (ready_egress)
  );

  // destuffing rate of every TUG-3 on each copy
  logic           [TUG3S-1:0][1:0] rate_a_w;
  logic           [TUG3S-1:0][1:0] rate_b_w;
  cpd_trib_mode_e [TUG3S-1:0]      rate_a_q;
  cpd_trib_mode_e [TUG3S-1:0]      rate_b_q;
  logic                            fs_q;

  // the refusals leave at most one rate per TUG-3 and copy, so the rates can be ORed
  always_comb begin
    rate_a_w = '0;
    rate_b_w = '0;
    for (int g = 0; g < int'(TRIB_GROUPS); g++) begin
      for (int t = 0; t < int'(TUG3S); t++) begin
        if (grp_i.grp[g].mode != TRIB_E1) begin
          if (grp_i.grp[g].a.en && (tug3_index(
                  grp_i.grp[g].a.slot, grp_i.grp[g].a.k
              ) == tug3_t'(t)))
            rate_a_w[t] = rate_a_w[t] | grp_i.grp[g].mode;
          if (grp_i.grp[g].b.en && (tug3_index(
                  grp_i.grp[g].b.slot, grp_i.grp[g].b.k
              ) == tug3_t'(t)))
            rate_b_w[t] = rate_b_w[t] | grp_i.grp[g].mode;
        end
      end
    end
  end

  // the table flips at a frame start, so the rates are taken one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_q     <= 1'b0;
      rate_a_q <= {TUG3S{TRIB_E1}};
      rate_b_q <= {TUG3S{TRIB_E1}};
    end else begin
      fs_q <= tm_i.pos.fs;
      if (fs_q) begin
        for (int t = 0; t < int'(TUG3S); t++) begin
          rate_a_q[t] <= cpd_trib_mode_e'(rate_a_w[t]);
          rate_b_q[t] <= cpd_trib_mode_e'(rate_b_w[t]);
        end
      end
    end
  end

  // C-3 destuffers
  logic                          c3_store_a_re;
  logic                          c3_store_b_re;
  logic        [C3_STORE_AW-1:0] c3_store_a_raddr;
  logic        [C3_STORE_AW-1:0] c3_store_b_raddr;
  logic        [           63:0] c3_store_a;
  logic        [           63:0] c3_store_b;
  tug3_t                         c3_pub_a_raddr;
  tug3_t                         c3_pub_b_raddr;
  cpd_c3_pub_t                   c3_pub_a;
  cpd_c3_pub_t                   c3_pub_b;

  cpd_desync_c3 u_c3_a (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame_i      (tm_i.frame),
      .mode_i       (rate_a_q),
      .beat_i       (vc3_a_i),
      .store_re_i   (c3_store_a_re),
      .store_raddr_i(c3_store_a_raddr),
      .store_rdata_o(c3_store_a),
      .pub_raddr_i  (c3_pub_a_raddr),
      .pub_rdata_o  (c3_pub_a)
  );

  cpd_desync_c3 u_c3_b (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame_i      (tm_i.frame),
      .mode_i       (rate_b_q),
      .beat_i       (vc3_b_i),
      .store_re_i   (c3_store_b_re),
      .store_raddr_i(c3_store_b_raddr),
      .store_rdata_o(c3_store_b),
      .pub_raddr_i  (c3_pub_b_raddr),
      .pub_rdata_o  (c3_pub_b)
  );

  // pass evaluation, SNCP_LAT cycles ahead of the first visit at sel_i
  logic  eval_w;
  tug3_t eval_group_w;

  always_comb begin
    eval_w = 1'b0;
    eval_group_w = '0;
    for (int g = 0; g < int'(TRIB_GROUPS); g++) begin
      if (int'(tm_i.trib_slot) == g * int'(VISITS)) begin
        eval_w = 1'b1;
        eval_group_w = tug3_t'(g);
      end
    end
  end

  // A pass evaluated after the frame start cycle takes the new entry. Its first visit then reaches the
  // port 22 or more cycles after the frame start, which is the commit rule of the egress bus.
  cpd_trib_mode_e [TRIB_GROUPS-1:0] group_mode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_mode_q <= {TRIB_GROUPS{TRIB_E1}};
    end else if (eval_w) begin
      group_mode_q[eval_group_w] <= grp_i.grp[eval_group_w].mode;
    end
  end

  always_comb begin
    for (int g = 0; g < int'(TRIB_GROUPS); g++) group_park[g] = group_mode_q[g] != TRIB_E1;
  end

  // drop addresses of the pass, carried to its first visit
  typedef struct packed {
    logic  first;
    tug3_t group;
    logic  en_a;
    logic  en_b;
    tug3_t tug3_a;
    tug3_t tug3_b;
  } pass_t;

  pass_t          pass_w;
  pass_t          pass_pipe [SNCP_LAT];
  pass_t          pass_now;
  cpd_grp_addr_t  eval_a_w;
  cpd_grp_addr_t  eval_b_w;
  cpd_group_sel_t group_sel;

  always_comb begin
    eval_a_w      = grp_i.grp[eval_group_w].a;
    eval_b_w      = grp_i.grp[eval_group_w].b;
    pass_w.first  = eval_w;
    pass_w.group  = eval_group_w;
    pass_w.en_a   = eval_a_w.en;
    pass_w.en_b   = eval_b_w.en;
    pass_w.tug3_a = tug3_index(eval_a_w.slot, eval_a_w.k);
    pass_w.tug3_b = tug3_index(eval_b_w.slot, eval_b_w.k);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < int'(SNCP_LAT); i++) pass_pipe[i] <= '0;
    end else begin
      pass_pipe[0] <= pass_w;
      for (int i = 1; i < int'(SNCP_LAT); i++) pass_pipe[i] <= pass_pipe[i-1];
    end
  end

  assign pass_now = pass_pipe[SNCP_LAT-1];

  // a selected copy whose drop address is disabled is squelched
  always_comb begin
    group_sel.tug3_a = pass_now.tug3_a;
    group_sel.tug3_b = pass_now.tug3_b;
    group_sel.sel_b = grp_sncp_i[pass_now.group].sel_b;
    group_sel.squelch = grp_sncp_i[pass_now.group].squelch
        || !(group_sel.sel_b ? pass_now.en_b : pass_now.en_a);
  end

  // group egress
  e1_t                     group_slot;
  logic                    group_active;
  logic                    group_valid;
  byte_t                   group_data;
  stamp_t                  group_stamp;
  logic                    group_slip;
  logic                    group_ready;
  logic                    group_status_valid;
  tug3_t                   group_status_group;
  logic   [REG_DATA_W-1:0] group_status;

  cpd_desync_group u_group (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_i          (cfg_i),
      .tm_i           (tm_i),
      .gtb_e3_i       (gtb_e3_i),
      .gtb_ds3_i      (gtb_ds3_i),
      .visit_i        (sel_i.valid),
      .slot_i         (sel_i.e1),
      .mode_i         (group_mode_q),
      .sel_i          (group_sel),
      .au_adj_a_i     (au_adj_a_i),
      .au_adj_b_i     (au_adj_b_i),
      .pub_a_raddr_o  (c3_pub_a_raddr),
      .pub_b_raddr_o  (c3_pub_b_raddr),
      .pub_a_i        (c3_pub_a),
      .pub_b_i        (c3_pub_b),
      .store_a_re_o   (c3_store_a_re),
      .store_b_re_o   (c3_store_b_re),
      .store_a_raddr_o(c3_store_a_raddr),
      .store_b_raddr_o(c3_store_b_raddr),
      .store_a_i      (c3_store_a),
      .store_b_i      (c3_store_b),
      .slot_o         (group_slot),
      .active_o       (group_active),
      .valid_o        (group_valid),
      .data_o         (group_data),
      .stamp_o        (group_stamp),
      .slip_o         (group_slip),
      .status_valid_o (group_status_valid),
      .status_group_o (group_status_group),
      .status_o       (group_status),
      .ready_o        (group_ready)
  );

  // egress multiplexer, slot by slot
  assign trib_slot_o   = e1_slot;
  assign trib_valid_o  = group_active ? group_valid : e1_valid;
  assign trib_data_o   = group_active ? group_data : e1_data;
  assign trib_stamp_o  = group_active ? group_stamp : e1_stamp;
  assign slip_o        = group_slip || (e1_slip && !group_active);

  // no two-bank tables here, so a commit never waits on this unit
  assign commit_busy_o = 1'b0;

  // group of the requested entry
  tug3_t req_group_w;
  logic  req_first_w;

  always_comb begin
    req_group_w = '0;
    for (int g = 1; g < int'(TRIB_GROUPS); g++) begin
      if (int'(reg_req_i.index) >= g * int'(VISITS)) req_group_w = tug3_t'(g);
    end
    req_first_w = int'(reg_req_i.index) == int'(req_group_w) * int'(VISITS);
  end

  // status table, answered when the E1 egress next visits the entry, or after the next pass of its group
  // while the group is in E3 or DS3 mode
  logic req_pending;

  assign req_pending = reg_req_i.valid && !reg_rsp_o.ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp_o <= '0;
    end else begin
      reg_rsp_o <= '0;
      if (req_pending && ready_a && ready_b && ready_egress && group_ready) begin
        if (reg_req_i.write || (reg_req_i.tbl != TBL_DESYNC)
            || (int'(reg_req_i.index) >= int'(E1S))) begin
          reg_rsp_o.ready <= 1'b1;
          reg_rsp_o.err   <= 1'b1;
        end else if (group_mode_q[req_group_w] == TRIB_E1) begin
          if (visit && (TBL_INDEX_W'(visit_e1) == reg_req_i.index)) begin
            reg_rsp_o.ready <= 1'b1;
            reg_rsp_o.rdata <= visit_status;
          end
        end else if (group_status_valid && (group_status_group == req_group_w)) begin
          reg_rsp_o.ready <= 1'b1;
          reg_rsp_o.rdata <= req_first_w ? group_status : '0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic  first_visit_w;
  tug3_t first_group_w;

  always_comb begin
    first_visit_w = 1'b0;
    first_group_w = '0;
    for (int g = 0; g < int'(TRIB_GROUPS); g++) begin
      if (int'(sel_i.e1) == g * int'(VISITS)) begin
        first_visit_w = sel_i.valid;
        first_group_w = tug3_t'(g);
      end
    end
  end

  a_commit_never_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_busy_o);
  a_rsp_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_o.ready |=> !reg_rsp_o.ready);
  a_rsp_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_o.ready |-> $past(reg_req_i.valid));
  a_group_slot_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) group_active |-> (group_slot == e1_slot));
  // passes evaluated during the reset reach their first visit with an empty pipeline
  int unsigned since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < SNCP_LAT) since_reset <= since_reset + 1;
  end

  a_pass_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    (first_visit_w && (since_reset >= SNCP_LAT)) |-> (pass_now.first && (pass_now.group == first_group_w)));

  for (genvar t = 0; t < int'(TUG3S); t++) begin : g_rate
    a_one_rate :
    assert property (@(posedge clk) disable iff (!rst_n)
      fs_q |-> ((rate_a_w[t] != 2'b11) && (rate_b_w[t] != 2'b11)));
  end
`endif

endmodule
