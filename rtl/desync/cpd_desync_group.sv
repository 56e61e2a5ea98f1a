module cpd_desync_group
  import cpd_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  cpd_cfg_desync_t                   cfg_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the frame position, frame count and evaluation slot are used
    input  cpd_tx_time_t                      tm_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  stamp_t                            gtb_e3_i,
    input  stamp_t                            gtb_ds3_i,
    input  logic                              visit_i,
    input  e1_t                               slot_i,
    output tug3_t                             grp_idx_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // the add address belongs to the mapper
    input  cpd_grp_view_t                     grp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output tug3_t                             pub_a_raddr_o,
    output tug3_t                             pub_b_raddr_o,
    input  cpd_c3_pub_t                       pub_a_i,
    input  cpd_c3_pub_t                       pub_b_i,
    output logic                              store_a_re_o,
    output logic                              store_b_re_o,
    output logic            [C3_STORE_AW-1:0] store_a_raddr_o,
    output logic            [C3_STORE_AW-1:0] store_b_raddr_o,
    input  logic            [           63:0] store_a_i,
    input  logic            [           63:0] store_b_i,
    output logic                              park_o,
    output e1_t                               slot_o,
    output logic                              active_o,
    output logic                              valid_o,
    output byte_t                             data_o,
    output stamp_t                            stamp_o,
    output logic                              slip_o,
    output logic                              status_valid_o,
    output tug3_t                             status_group_o,
    output logic            [ REG_DATA_W-1:0] status_o,
    output logic                              ready_o
);

  localparam int unsigned FRAC = GROUP_FRAC;
  localparam int unsigned T_W = GROUP_T_W;
  localparam int unsigned ACC_W = GROUP_ACC_W;
  localparam int unsigned RD_W = C3_RD_W;
  localparam int unsigned CENTRE_BYTES = GROUP_CENTRE_BYTES;
  localparam int unsigned VISITS = TRIB_GROUP_SLOTS;
  localparam int unsigned VISIT_W = $clog2(VISITS);
  localparam int unsigned LATENCY = DESYNC_GTB_LEAD;
  localparam int signed ACC_MAX = (1 << (ACC_W - 1)) - 1;
  localparam int signed ACC_MIN = -(1 << (ACC_W - 1));
  localparam int unsigned PASS_STAGES = SNCP_LAT - 1;
  // cycles from the NCO read at a first visit to its write-back
  localparam int unsigned WB_LATENCY = 29;
  localparam bit STATE_TILES = N > 1;

  typedef logic [RD_W-1:0] rd_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [ACC_W+2:0] sum_t;
  typedef cpd_group_nco_t nco_t;
  typedef cpd_group_rot_t rot_t;

  function automatic acc_t acc_sat(input sum_t v);
    if (v > sum_t'(ACC_MAX)) return acc_t'(ACC_MAX);
    if (v < sum_t'(ACC_MIN)) return acc_t'(ACC_MIN);
    return acc_t'(v);
  endfunction

  function automatic logic avail_ok(input rd_t avail);
    return ($signed(avail) >= RD_W'(GROUP_AVAIL_MIN)) && ($signed(avail) <= RD_W'(GROUP_AVAIL_MAX));
  endfunction

  // Sampling correction. The pass sees the store at one phase of the 3N-cycle lattice of the TUG-3's bytes,
  // so the bits of the last two beats, by their age, stand in for the samples 3N and 6N cycles earlier.
  localparam int unsigned BOX_X_W = 5;
  localparam int unsigned BOX_W = 17;
  localparam int unsigned BOX_MUL = 21845;
  localparam int unsigned BOX_SHIFT = 4;
  localparam int unsigned PUBLISH_DELAY = 2;
  localparam int unsigned AGE_W = C3_AGE_W + 1;
  localparam int unsigned BOX_MEAN_E3 = 21724;
  localparam int unsigned BOX_MEAN_DS3 = 28278;

  typedef logic signed [BOX_W-1:0] corr_t;

  function automatic logic [BOX_X_W-1:0] box_bits(input logic [C3_BITS_W-1:0] last,
                                                  input logic [C3_BITS_W-1:0] prev,
                                                  input logic [C3_AGE_W-1:0] age);
    logic signed [AGE_W-1:0] delay;
    logic                    near;
    logic                    mid;
    delay = $signed({1'b0, age}) - AGE_W'(PUBLISH_DELAY);
    near  = delay < $signed(AGE_W'(3 * N));
    mid   = delay < $signed(AGE_W'(6 * N));
    return BOX_X_W'(last) * (BOX_X_W'(near) + BOX_X_W'(mid)) + (near ? BOX_X_W'(prev) : '0);
  endfunction

  // 4096 x / 3 in 1/4096 UI, and its mean, which is the class 0 AU-4 credit
  function automatic logic [BOX_W-2:0] box_of(input logic [BOX_X_W-1:0] x);
    return (BOX_W - 1)'((32'(x) * BOX_MUL) >> BOX_SHIFT);
  endfunction

  function automatic logic [BOX_W-2:0] box_mean(input cpd_trib_mode_e mode);
    return (mode == TRIB_DS3) ? (BOX_W - 1)'(BOX_MEAN_DS3) : (BOX_W - 1)'(BOX_MEAN_E3);
  endfunction

  // group of a bus slot, floor(slot / 21) as a multiply, exact below 4,999
  localparam int unsigned GROUP_RECIP = 3121;
  localparam int unsigned GROUP_RECIP_SHIFT = 16;

  function automatic tug3_t group_of(input e1_t slot);
    return tug3_t'((int'(slot) * GROUP_RECIP) >> GROUP_RECIP_SHIFT);
  endfunction

  // The published entries are read whatever the address holds, so an address that names no TUG-3, which
  // only a disabled one can, reads TUG-3 0.
  function automatic tug3_t drop_tug3(input slot_t slot, input logic [1:0] k);
    if ((k == 2'd3) || (int'(slot) >= int'(N))) return '0;
    return tug3_index(slot, k);
  endfunction

  function automatic e1_t group_base(input tug3_t group);
    return e1_t'(int'(group) * VISITS);
  endfunction

  // init sweep
  logic  init_busy;
  tug3_t init_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
      init_idx  <= '0;
    end else if (init_busy) begin
      if (int'(init_idx) == int'(TRIB_GROUPS) - 1) init_busy <= 1'b0;
      init_idx <= init_idx + 1'b1;
    end
  end

  assign ready_o = !init_busy;

  // half-frame count for the leak
  logic [7:0] half_frames;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_frames <= '0;
    end else if ((tm_i.pos.row == ROW_W'(0) && tm_i.pos.col == '0)
                 || (tm_i.pos.row == ROW_W'(4) && int'(tm_i.pos.col) == 135 * int'(N))) begin
      half_frames <= half_frames + 1'b1;
    end
  end

  // Evaluation of the pass of group g at tm_i.trib_slot = 21g, SNCP_LAT cycles ahead of its first visit.
  // The view is looked up three times within the group's slots: the entry at the evaluation, the selection
  // one cycle before the first visit, and the entry again at the last slot to see a mode change in the pass.
  logic  [VISIT_W-1:0] eval_k_w;
  tug3_t               eval_group_w;
  logic                look_first_q;
  logic                look_last_q;
  tug3_t               look_group_q;

  always_comb begin
    eval_group_w = group_of(tm_i.trib_slot);
    eval_k_w     = VISIT_W'(tm_i.trib_slot - group_base(eval_group_w));
  end

  assign grp_idx_o = eval_group_w;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_first_q <= 1'b0;
      look_last_q  <= 1'b0;
      look_group_q <= '0;
    end else begin
      look_first_q <= eval_k_w == '0;
      look_last_q  <= int'(eval_k_w) == int'(VISITS) - 1;
      look_group_q <= eval_group_w;
    end
  end

  // drop addresses and mode of the pass, carried to its first visit
  typedef struct packed {
    logic           first;
    tug3_t          group;
    cpd_trib_mode_e mode;
    logic           en_a;
    logic           en_b;
    tug3_t          tug3_a;
    tug3_t          tug3_b;
  } pass_t;

  pass_t          pass_w;
  pass_t          pass_pipe         [PASS_STAGES];
  pass_t          pass_now;
  cpd_trib_mode_e look_mode_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // probed by the cover points of the top-level harness
  logic           group_mode_change;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    pass_w        = '0;
    pass_w.first  = look_first_q;
    pass_w.group  = look_group_q;
    pass_w.mode   = grp_i.entry.mode;
    pass_w.en_a   = grp_i.entry.a.en;
    pass_w.en_b   = grp_i.entry.b.en;
    pass_w.tug3_a = drop_tug3(grp_i.entry.a.slot, grp_i.entry.a.k);
    pass_w.tug3_b = drop_tug3(grp_i.entry.b.slot, grp_i.entry.b.k);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < int'(PASS_STAGES); i++) pass_pipe[i] <= '0;
      look_mode_q <= TRIB_E1;
    end else begin
      pass_pipe[0] <= pass_w;
      for (int i = 1; i < int'(PASS_STAGES); i++) pass_pipe[i] <= pass_pipe[i-1];
      if (look_first_q) look_mode_q <= grp_i.entry.mode;
    end
  end

  assign pass_now = pass_pipe[PASS_STAGES-1];

  // a commit that lands inside the pass changes the entry, and the pass keeps its own mode to the end
  assign group_mode_change = look_last_q && (grp_i.entry.mode != look_mode_q);

  // G0: first visit of a group, reads
  logic                         first_w;
  tug3_t                        group_w;
  cpd_trib_mode_e               mode0_w;
  cpd_group_sel_t               sel_w;
  logic                         en_y_w;
  logic                         park_q;
  rot_t                         r0;
  cpd_group_sel_t               sel0;
  logic           [FRAME_W-1:0] frame0;

  // a selected copy whose drop address is disabled is squelched
  always_comb begin
    first_w       = visit_i && pass_now.first;
    group_w       = pass_now.group;
    mode0_w       = pass_now.mode;
    sel_w.tug3_a  = pass_now.tug3_a;
    sel_w.tug3_b  = pass_now.tug3_b;
    sel_w.sel_b   = grp_i.sel.sel_b;
    en_y_w        = grp_i.sel.sel_b ? pass_now.en_b : pass_now.en_a;
    sel_w.squelch = grp_i.sel.squelch || !en_y_w;
  end

  // the E1 egress parks the E1s of every visit of a pass in E3 or DS3 mode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_q <= 1'b0;
    end else if (first_w) begin
      park_q <= mode0_w != TRIB_E1;
    end
  end

  assign park_o = first_w ? (mode0_w != TRIB_E1) : park_q;

  assign pub_a_raddr_o = sel_w.tug3_a;
  assign pub_b_raddr_o = sel_w.tug3_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r0     <= '0;
      sel0   <= '0;
      frame0 <= '0;
    end else begin
      r0 <= '0;
      r0.valid <= first_w && !init_busy;
      r0.group <= group_w;
      r0.mode <= mode0_w;
      r0.t <= (mode0_w == TRIB_DS3) ? gtb_ds3_i : gtb_e3_i;
      r0.fbit <= tm_i.frame[0];
      r0.lbit <= half_frames[cfg_i.leak_rate];
      sel0 <= sel_w;
      frame0 <= tm_i.frame;
    end
  end

  // Last group to read each drop TUG-3, per copy, and the parity of the rotation in which it read. Another
  // group than this one that read since this group's last pass shares the TUG-3.
  typedef struct packed {
    logic  valid;
    tug3_t group;
    logic  parity;
  } reader_t;

  logic          rot_parity;
  logic          rd_pass_q;
  tug3_t         rd_group_q;
  logic          rd_lane_q;
  tug3_t         rd_tug3_q;
  reader_t [1:0] reader_rdata;
  reader_t [1:0] reader_wdata;
  reader_t       reader_old_w;
  /* verilator lint_off UNUSEDSIGNAL */
  // probed by the cover points of the top-level harness
  logic          group_shared_tug3;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_parity <= 1'b0;
      rd_pass_q  <= 1'b0;
      rd_group_q <= '0;
      rd_lane_q  <= 1'b0;
      rd_tug3_q  <= '0;
    end else begin
      if (first_w && (group_w == '0)) rot_parity <= !rot_parity;
      rd_pass_q  <= first_w && !init_busy && (mode0_w != TRIB_E1) && en_y_w;
      rd_group_q <= group_w;
      rd_lane_q  <= sel_w.sel_b;
      rd_tug3_q  <= sel_w.sel_b ? sel_w.tug3_b : sel_w.tug3_a;
    end
  end

  always_comb begin
    reader_old_w = reader_rdata[rd_lane_q];
    group_shared_tug3 = rd_pass_q && reader_old_w.valid && (reader_old_w.group != rd_group_q) &&
        (reader_old_w.parity == ((reader_old_w.group < rd_group_q) ? rot_parity : !rot_parity));
    reader_wdata = reader_rdata;
    reader_wdata[rd_lane_q] = '{valid: 1'b1, group: rd_group_q, parity: rot_parity};
    if (init_busy) reader_wdata = '0;
  end

  cpd_ram_1r1w #(
      .WIDTH ($bits(reader_t) * 2),
      .DEPTH (TUG3S),
      .TILES (STATE_TILES),
      .ADDR_W(TUG3_W)
  ) u_reader (
      .clk    (clk),
      .we_i   (init_busy || rd_pass_q),
      .waddr_i(init_busy ? init_idx : rd_tug3_q),
      .wdata_i(reader_wdata),
      .re_i   (first_w),
      .raddr_i(sel_w.sel_b ? sel_w.tug3_b : sel_w.tug3_a),
      .rdata_o(reader_rdata)
  );

  // G1: path start
  nco_t                       nco_rdata;
  rot_t                       r1;
  cpd_c3_pub_t                py_w;
  logic        [ BOX_X_W-1:0] box_x_w;
  tug3_t                      pos_y_w;
  tug3_t                      pos_x_w;
  nco_t                       st1_w;
  logic                       start_w;
  logic                       squelch1;
  logic                       sel_b1;
  tug3_t                      pos_y1;
  logic        [C3_PHI_W-1:0] phi1;
  logic        [ BOX_X_W-1:0] box_x1;
  logic                       since_ok1;
  rd_t                        wbytes1;
  rd_t                        rc1;
  rd_t                        avail1;

  always_comb begin
    py_w = sel0.sel_b ? pub_b_i : pub_a_i;
    if ((frame0 - py_w.frame) >= FRAME_W'(2)) py_w.since = '0;
    pos_y_w = sel0.sel_b ? sel0.tug3_b : sel0.tug3_a;
    box_x_w = box_bits(py_w.last, py_w.prev, py_w.age);
    pos_x_w = nco_rdata.lane ? sel0.tug3_b : sel0.tug3_a;
    start_w = !nco_rdata.run || (nco_rdata.mode != r0.mode) || (nco_rdata.pos != pos_x_w);
    st1_w   = nco_rdata;
    if (start_w) begin
      st1_w = '0;
      st1_w.t = {r0.t + stamp_t'(group_start_lead(r0.mode)), FRAC'(0)};
      st1_w.p = GROUP_P_NOM;
      st1_w.run = 1'b1;
      st1_w.mode = r0.mode;
      st1_w.ais = 1'b1;
      st1_w.lane = sel0.sel_b;
      st1_w.pos = pos_y_w;
      st1_w.rd = rd_t'(py_w.wbits[15:3]) - rd_t'(CENTRE_BYTES);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1        <= '0;
      squelch1  <= 1'b0;
      sel_b1    <= 1'b0;
      pos_y1    <= '0;
      phi1      <= '0;
      box_x1    <= '0;
      since_ok1 <= 1'b0;
      wbytes1   <= '0;
      rc1       <= '0;
      avail1    <= '0;
    end else begin
      r1        <= r0;
      r1.wbits  <= py_w.wbits;
      r1.st     <= st1_w;
      squelch1  <= sel0.squelch;
      sel_b1    <= sel0.sel_b;
      pos_y1    <= pos_y_w;
      phi1      <= py_w.phi;
      box_x1    <= box_x_w;
      since_ok1 <= py_w.since >= C3_SINCE_W'(CENTRE_BYTES);
      wbytes1   <= rd_t'(py_w.wbits[15:3]);
      rc1       <= rd_t'(py_w.wbits[15:3]) - rd_t'(CENTRE_BYTES);
      avail1    <= rd_t'(py_w.wbits[15:3]) - st1_w.rd;
    end
  end

  // G2: squelch, AIS exit, copy change, credit and slip
  rot_t                 r2_w;
  rot_t                 r2;
  logic                 ok_w;
  logic                 recentre_w;
  logic  [C3_PHI_W-1:0] change_w;
  corr_t                corr2;

  always_comb begin
    r2_w = r1;
    ok_w = since_ok1 && ($signed(avail1) >= $signed(RD_W'(CENTRE_BYTES)));
    recentre_w = 1'b0;
    change_w = r1.st.seen - phi1;

    if (squelch1) begin
      r2_w.st.ais  = 1'b1;
      r2_w.st.lane = sel_b1;
      r2_w.st.pos  = pos_y1;
      r2_w.st.rd   = wbytes1;
    end else if (r1.st.ais) begin
      r2_w.st.lane = sel_b1;
      r2_w.st.pos  = pos_y1;
      recentre_w   = ok_w;
    end else if (sel_b1 != r1.st.lane) begin
      r2_w.st.lane = sel_b1;
      r2_w.st.pos  = pos_y1;
      recentre_w   = ok_w;
      if (!ok_w) begin
        r2_w.st.ais = 1'b1;
        r2_w.st.rd  = rc1;
      end
    end else begin
      r2_w.st.acc  = acc_sat(sum_t'(r1.st.acc) + sum_t'($signed(change_w)));
      r2_w.st.seen = phi1;
      // A store that the destuffer restarted after the last re-centre drains what it holds and then sends
      // all-ones, because it is not running and its running dry is no slip.
      if (!avail_ok(avail1)) begin
        if (!since_ok1) begin
          r2_w.st.ais = 1'b1;
          r2_w.st.rd  = wbytes1;
        end else begin
          r2_w.slip  = 1'b1;
          recentre_w = ok_w;
          if (!ok_w) r2_w.st.ais = 1'b1;
        end
      end
    end

    if (recentre_w) begin
      r2_w.st.rd  = rc1;
      r2_w.st.acc = '0;
      r2_w.st.avg = '0;
      r2_w.st.acq = group_acq_frames(cfg_i.acq_frames);
      r2_w.st.ais = 1'b0;
    end
    if (recentre_w || r2_w.st.ais) r2_w.st.seen = phi1;
    if (r2_w.st.ais) r2_w.st.acc = '0;
    r2_w.data = !r2_w.st.ais;
    if (r1.mode == TRIB_E1) r2_w.data = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2    <= '0;
      corr2 <= '0;
    end else begin
      r2    <= r2_w;
      corr2 <= corr_t'(box_mean(r1.mode)) - corr_t'(box_of(box_x1));
    end
  end

  // G3 to G7: fill, loop filter, leak and period
  rot_t           rot_q;
  logic [   31:0] pe_w;
  logic [T_W-1:0] tr_w;

  cpd_desync_gloop #(
      .CORR_W(BOX_W)
  ) u_gloop (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_i(cfg_i),
      .rot_i(r2),
      .corr_i(corr2),
      .rot_o(rot_q),
      .pe_o(pe_w),
      .tr_o(tr_w)
  );

  // issue, write-back and port
  logic  wb_valid;
  tug3_t wb_group;
  nco_t  wb_st;

  cpd_desync_gissue u_gissue (
      .clk           (clk),
      .rst_n         (rst_n),
      .rot_i         (rot_q),
      .pe_i          (pe_w),
      .tr_i          (tr_w),
      .store_a_re_o  (store_a_re_o),
      .store_b_re_o  (store_b_re_o),
      .store_raddr_o (store_a_raddr_o),
      .store_a_i     (store_a_i),
      .store_b_i     (store_b_i),
      .wb_valid_o    (wb_valid),
      .wb_group_o    (wb_group),
      .wb_st_o       (wb_st),
      .status_valid_o(status_valid_o),
      .status_o      (status_o),
      .active_o      (active_o),
      .valid_o       (valid_o),
      .data_o        (data_o),
      .stamp_o       (stamp_o),
      .slip_o        (slip_o)
  );

  assign store_b_raddr_o = store_a_raddr_o;
  assign status_group_o  = wb_group;

  logic  nco_we;
  tug3_t nco_waddr;
  nco_t  nco_wdata;

  assign nco_we    = init_busy || wb_valid;
  assign nco_waddr = init_busy ? init_idx : wb_group;
  assign nco_wdata = init_busy ? '0 : wb_st;

  cpd_ram_1r1w #(
      .WIDTH ($bits(nco_t)),
      .DEPTH (TRIB_GROUPS),
      .TILES (STATE_TILES),
      .ADDR_W(TUG3_W)
  ) u_nco (
      .clk    (clk),
      .we_i   (nco_we),
      .waddr_i(nco_waddr),
      .wdata_i(nco_wdata),
      .re_i   (first_w),
      .raddr_i(group_w),
      .rdata_o(nco_rdata)
  );

  // slot of the visit at the port, aligned with the E1 egress
  e1_t slot_pipe[LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < int'(LATENCY); i++) slot_pipe[i] <= '0;
    end else begin
      slot_pipe[0] <= slot_i;
      for (int i = 1; i < int'(LATENCY); i++) slot_pipe[i] <= slot_pipe[i-1];
    end
  end

  assign slot_o = slot_pipe[LATENCY-1];

`ifndef SYNTHESIS
  cpd_a_visit_steps :
  assert property (@(posedge clk) disable iff (!rst_n) (visit_i && $past(
      visit_i
  )) |-> (int'(slot_i) == ((int'($past(
      slot_i
  )) + 1) % int'(E1S))));
  cpd_a_writeback_not_read :
  assert property (@(posedge clk) disable iff (!rst_n) (nco_we && first_w && !init_busy) |-> (nco_waddr != group_w));

  // Passes come 21 cycles apart in group order, so a group comes back after 63 x N cycles. Its state is
  // read at the first visit and written back WB_LATENCY cycles later, which must be sooner.
  if (WB_LATENCY >= E1S) begin : g_revisit_too_short
    $error("group state written back after its next read");
  end

  int unsigned since_first;
  int unsigned since_reset;
  logic        seen_first;
  tug3_t       last_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
    end else if (since_reset < SNCP_LAT) begin
      since_reset <= since_reset + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_first <= 0;
      seen_first  <= 1'b0;
      last_group  <= '0;
    end else if (first_w) begin
      since_first <= 1;
      seen_first  <= 1'b1;
      last_group  <= group_w;
    end else if (since_first < E1S) begin
      since_first <= since_first + 1;
    end
  end

  cpd_a_pass_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    (first_w && seen_first && visit_i) |->
      ((since_first == VISITS) && (int'(group_w) == (int'(last_group) + 1) % int'(TRIB_GROUPS))));
  // the write-back is checked against the read one pipeline depth earlier
  /* verilator lint_off TICKCOUNT */
  cpd_a_writeback_in_revisit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (first_w && !init_busy) |-> ##WB_LATENCY (wb_valid && (wb_group == $past(
      group_w, WB_LATENCY
  ))));
  /* verilator lint_on TICKCOUNT */
  cpd_a_pass_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) first_w |-> (slot_i == group_base(group_w)));
  cpd_a_pass_at_first_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (visit_i && (slot_i == group_base(
      group_of(slot_i)
  )) && (since_reset >= SNCP_LAT)) |-> pass_now.first);
`endif

endmodule
