module cpd_grp_sncp
  import cpd_pkg::*;
#(
    localparam int unsigned GROUP_W  = (TRIB_GROUPS > 1) ? $clog2(TRIB_GROUPS) : 1,
    localparam int unsigned MIRROR_W = 16
) (
    input logic          clk,
    input logic          rst_n,
    input cpd_cfg_sncp_t cfg_i,

    // start-up clear of the cross-connect
    input logic init_i,
    input e1_t  init_e1_i,

    // egress rotation and frame count, as the E1 selector sees them
    input e1_t                slot_i,
    input logic [FRAME_W-1:0] frame_i,

    // drop flip, active drop tables and the shadow bank that the flip copies in
    input logic flip_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the selector needs no add address, structure or rdi_tx
    input cpd_grp_tbl_t grp_i,
    input cpd_grp_tbl_t grp_next_i,

    input cpd_vc3_def_t [TUG3S-1:0] vc3_def_a_i,
    input cpd_vc3_def_t [TUG3S-1:0] vc3_def_b_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // E1 of the slot evaluated one cycle earlier lies in a group in E3 or DS3 mode
    output logic e1_park_o,

    // host commands and readback of the group selectors
    input  logic                cmd_we_i,
    input  logic [ GROUP_W-1:0] cmd_addr_i,
    input  logic [         2:0] cmd_i,
    input  logic                cmd_seq_i,
    output logic                cmd_inflight_o,
    input  logic                mirror_re_i,
    input  logic [ GROUP_W-1:0] mirror_addr_i,
    output logic [MIRROR_W-1:0] mirror_o,

    output cpd_grp_sncp_t [TRIB_GROUPS-1:0] grp_sncp_o,
    output logic                            switch_o
);

  localparam int unsigned LAST_VISIT = TRIB_GROUP_SLOTS - 1;

  // group and visit of the slot, followed from the egress rotation
  logic [GROUP_W-1:0] group;
  logic [        4:0] visit;
  logic [GROUP_W-1:0] group_q;
  logic [        4:0] visit_q;

  always_comb begin
    if (slot_i == '0) begin
      group = '0;
      visit = '0;
    end else if (int'(visit_q) == int'(LAST_VISIT)) begin
      group = group_q + 1'b1;
      visit = '0;
    end else begin
      group = group_q;
      visit = visit_q + 1'b1;
    end
  end

  // restart of a group that enters E3 or DS3 mode or changes its drop addresses at a flip
  logic [TRIB_GROUPS-1:0] restart;
  logic                   eval;

  assign eval = ~init_i & (visit == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q <= '0;
      visit_q <= '0;
      restart <= '0;
    end else begin
      group_q <= group;
      visit_q <= visit;
      if (eval) restart[group] <= 1'b0;
      if (flip_i) begin
        for (int g = 0; g < int'(TRIB_GROUPS); g++) begin
          if (grp_next_i.grp[g].mode != TRIB_E1 &&
              (grp_next_i.grp[g].mode != grp_i.grp[g].mode || grp_next_i.grp[g].a != grp_i.grp[g].a ||
               grp_next_i.grp[g].b != grp_i.grp[g].b))
            restart[g] <= 1'b1;
        end
      end
    end
  end

  // group entry one cycle after the evaluation, defects one cycle later
  /* verilator lint_off UNUSEDSIGNAL */
  // the selector reads no add address, and a lookup needs no enable
  cpd_grp_entry_t entry_q;
  logic           fresh_q;
  cpd_lo_sts_t    sts_a;
  cpd_lo_sts_t    sts_b;

  function automatic cpd_tu12_addr_t drop_addr(cpd_grp_addr_t a);
    cpd_tu12_addr_t t;
    t      = '0;
    t.slot = a.slot;
    t.k    = a.k;
    return t;
  endfunction

  function automatic cpd_lo_sts_t def_sts(cpd_vc3_def_t d);
    cpd_lo_sts_t s;
    s      = '0;
    s.ais  = d.ais;
    s.lop  = d.lop;
    s.uneq = d.uneq;
    s.tim  = d.tim;
    s.plm  = d.plm;
    s.exc  = d.exc;
    s.deg  = d.deg;
    return s;
  endfunction

  function automatic tug3_t addr_tug3(cpd_grp_addr_t a);
    if ((int'(a.slot) < int'(N)) && (a.k != 2'd3)) return tug3_index(a.slot, a.k);
    return '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q   <= '0;
      fresh_q   <= 1'b0;
      e1_park_o <= 1'b0;
      sts_a     <= '0;
      sts_b     <= '0;
    end else begin
      entry_q   <= grp_i.grp[group];
      fresh_q   <= restart[group];
      e1_park_o <= grp_i.grp[group].mode != TRIB_E1;
      sts_a     <= def_sts(vc3_def_a_i[addr_tug3(entry_q.a)]);
      sts_b     <= def_sts(vc3_def_b_i[addr_tug3(entry_q.b)]);
    end
  end

  // one selector per group, answering a cycle early so the output register meets SNCP_LAT
  logic          sel_switch;
  /* verilator lint_off UNUSEDSIGNAL */
  // the defects are looked up here by TUG-3, and the E1 fields of the selection are not used
  cpd_sncp_sel_t sel;
  tpos_t         sts_a_addr;
  tpos_t         sts_b_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  cpd_sncp_sel #(
      .DEPTH  (TRIB_GROUPS),
      .OUT_LAT(SNCP_LAT - 1)
  ) u_sel (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_i         (cfg_i),
      .init_i        (init_i && int'(init_e1_i) < int'(TRIB_GROUPS)),
      .init_addr_i   (GROUP_W'(init_e1_i)),
      .eval_i        (eval),
      .eval_e1_i     (group),
      .eval_frame_i  (frame_i),
      .drop_a_en_i   (entry_q.a.en),
      .drop_a_i      (drop_addr(entry_q.a)),
      .drop_b_en_i   (entry_q.b.en),
      .drop_b_i      (drop_addr(entry_q.b)),
      .eval_park_i   (entry_q.mode == TRIB_E1),
      .eval_fresh_i  (fresh_q),
      .sts_a_addr_o  (sts_a_addr),
      .sts_a_i       (sts_a),
      .sts_b_addr_o  (sts_b_addr),
      .sts_b_i       (sts_b),
      .cmd_we_i      (cmd_we_i),
      .cmd_addr_i    (cmd_addr_i),
      .cmd_i         (cmd_i),
      .cmd_seq_i     (cmd_seq_i),
      .cmd_inflight_o(cmd_inflight_o),
      .mirror_re_i   (mirror_re_i),
      .mirror_addr_i (mirror_addr_i),
      .mirror_o      (mirror_o),
      .sel_o         (sel),
      .switch_o      (sel_switch)
  );

  // selection held for the pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switch_o <= 1'b0;
      for (int g = 0; g < int'(TRIB_GROUPS); g++) begin
        grp_sncp_o[g].sel_b   <= 1'b0;
        grp_sncp_o[g].squelch <= 1'b1;
      end
    end else begin
      switch_o <= sel_switch;
      if (sel.valid) begin
        grp_sncp_o[GROUP_W'(sel.e1)].sel_b   <= sel.sel_b;
        grp_sncp_o[GROUP_W'(sel.e1)].squelch <= sel.squelch;
      end
    end
  end

`ifndef SYNTHESIS
  a_group_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) int'(group) < int'(TRIB_GROUPS));
  a_group_follows_slot :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    !init_i && visit == '0 |-> int'(slot_i) == int'(group) * int'(TRIB_GROUP_SLOTS));
`endif

endmodule
