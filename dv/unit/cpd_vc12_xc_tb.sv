module cpd_vc12_xc_tb
  import cpd_pkg::*;
#(
    parameter int unsigned ADD_FS_DELAY = 7
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  cpd_cfg_sncp_t                         cfg,
    input  logic                                  commit,
    input  cpd_reg_req_t                          reg_req,
    input  cpd_add_lookup_req_t                   add_req,
    input  logic                                  sts_we,
    input  logic                                  sts_copy,
    input  tpos_t                                 sts_pos,
    input  cpd_lo_sts_t                           sts_value,
    input  e1_t                                   probe_e1,
    input  logic                [    FRAME_W-1:0] frame_step,
    input  cpd_vc3_def_t        [      TUG3S-1:0] vc3_def_a,
    input  cpd_vc3_def_t        [      TUG3S-1:0] vc3_def_b,
    output cpd_grp_tbl_t                          grp_add,
    output cpd_grp_tbl_t                          grp_drop,
    output cpd_grp_sncp_t       [TRIB_GROUPS-1:0] grp_sncp,
    output int unsigned                           switch_count,
    output int unsigned                           grp_sel_errors,
    output cpd_add_lookup_rsp_t                   add_rsp,
    output cpd_reg_rsp_t                          reg_rsp,
    output logic                                  busy,
    output logic                                  tm_fs,
    output logic                                  add_fs,
    output logic                [    FRAME_W-1:0] frame,
    output logic                [           31:0] frame_count,
    output logic                                  probe_sel_b,
    output logic                                  probe_squelch,
    output tpos_t                                 probe_pos_a,
    output tpos_t                                 probe_pos_b,
    output int unsigned                           probe_switches,
    output int unsigned                           probe_switch_frame,
    output int unsigned                           sel_errors,
    output logic                                  switch_any
);

  // timing: frame start, frame count and the egress rotation
  // a non-zero frame_step advances the frame count by that much every cycle, to run the timers quickly
  int unsigned cycle;
  cpd_tx_time_t tm;
  logic [ADD_FS_DELAY-1:0] fs_delay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle       <= 0;
      frame       <= '0;
      frame_count <= '0;
      tm          <= '0;
      fs_delay    <= '0;
    end else begin
      cycle        <= (cycle == FRAME_CYCLES - 1) ? 0 : cycle + 1;
      tm.pos.fs    <= (cycle == FRAME_CYCLES - 1);
      tm.trib_slot <= (int'(tm.trib_slot) == int'(E1S) - 1) ? '0 : tm.trib_slot + 1'b1;
      if (frame_step != '0) begin
        frame       <= frame + frame_step;
        tm.frame    <= frame + frame_step;
        frame_count <= frame_count + 32'(frame_step);
      end else if (cycle == FRAME_CYCLES - 1) begin
        frame       <= frame + 1'b1;
        tm.frame    <= frame + 1'b1;
        frame_count <= frame_count + 1;
      end
      fs_delay <= {fs_delay[ADD_FS_DELAY-2:0], tm.pos.fs};
    end
  end

  assign tm_fs  = tm.pos.fs;
  assign add_fs = fs_delay[ADD_FS_DELAY-1];

  // lane status tables answered one cycle after the address
  cpd_lo_sts_t sts_mem    [2][E1S];
  tpos_t       sts_a_addr;
  tpos_t       sts_b_addr;
  cpd_lo_sts_t sts_a;
  cpd_lo_sts_t sts_b;

  always_ff @(posedge clk) begin
    if (sts_we) sts_mem[sts_copy][sts_pos] <= sts_value;
    sts_a <= sts_mem[0][sts_a_addr];
    sts_b <= sts_mem[1][sts_b_addr];
  end

  cpd_sncp_sel_t sel;

  cpd_vc12_xc u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_i        (cfg),
      .tm_i         (tm),
      .add_fs_i     (add_fs),
      .add_req_i    (add_req),
      .add_rsp_o    (add_rsp),
      .sts_a_addr_o (sts_a_addr),
      .sts_a_i      (sts_a),
      .sts_b_addr_o (sts_b_addr),
      .sts_b_i      (sts_b),
      .sel_o        (sel),
      .grp_add_o    (grp_add),
      .grp_drop_o   (grp_drop),
      .vc3_def_a_i  (vc3_def_a),
      .vc3_def_b_i  (vc3_def_b),
      .grp_sncp_o   (grp_sncp),
      .commit_i     (commit),
      .commit_busy_o(busy),
      .reg_req_i    (reg_req),
      .reg_rsp_o    (reg_rsp),
      .switch_o     (switch_any)
  );

  // the selection of every E1 as last seen, and the rotation check
  logic        probe_sel_b_mem  [     E1S];
  logic        probe_squelch_mem[     E1S];
  tpos_t       probe_pos_a_mem  [     E1S];
  tpos_t       probe_pos_b_mem  [     E1S];
  int unsigned switches_mem     [     E1S];
  int unsigned switch_frame_mem [     E1S];
  e1_t         slot_history     [SNCP_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_errors <= 0;
      for (int i = 0; i < int'(SNCP_LAT); i++) slot_history[i] <= '0;
      for (int e = 0; e < int'(E1S); e++) begin
        switches_mem[e]     <= 0;
        switch_frame_mem[e] <= 0;
      end
    end else begin
      slot_history[0] <= tm.trib_slot;
      for (int i = 1; i < int'(SNCP_LAT); i++) slot_history[i] <= slot_history[i-1];
      if (sel.valid) begin
        probe_sel_b_mem[sel.e1]   <= sel.sel_b;
        probe_squelch_mem[sel.e1] <= sel.squelch;
        probe_pos_a_mem[sel.e1]   <= sel.pos_a;
        probe_pos_b_mem[sel.e1]   <= sel.pos_b;
        if (sel.switched) begin
          switches_mem[sel.e1]     <= switches_mem[sel.e1] + 1;
          switch_frame_mem[sel.e1] <= frame_count;
        end
        if (sel.e1 != slot_history[SNCP_LAT-1]) sel_errors <= sel_errors + 1;
      end
    end
  end

  // a group selection may change only SNCP_LAT cycles after the group's first slot
  cpd_grp_sncp_t [TRIB_GROUPS-1:0] grp_sncp_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switch_count   <= 0;
      grp_sel_errors <= 0;
      grp_sncp_last  <= grp_sncp;
    end else begin
      grp_sncp_last <= grp_sncp;
      if (switch_any) switch_count <= switch_count + 1;
      for (int g = 0; g < int'(TRIB_GROUPS); g++) begin
        if (grp_sncp[g] != grp_sncp_last[g] &&
            int'(slot_history[SNCP_LAT-1]) != g * int'(TRIB_GROUP_SLOTS))
          grp_sel_errors <= grp_sel_errors + 1;
      end
    end
  end

  assign probe_sel_b        = probe_sel_b_mem[probe_e1];
  assign probe_squelch      = probe_squelch_mem[probe_e1];
  assign probe_pos_a        = probe_pos_a_mem[probe_e1];
  assign probe_pos_b        = probe_pos_b_mem[probe_e1];
  assign probe_switches     = switches_mem[probe_e1];
  assign probe_switch_frame = switch_frame_mem[probe_e1];

endmodule
