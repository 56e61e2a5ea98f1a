module cpd_desync_egress
  import cpd_pkg::*;
#(
    parameter int unsigned STORE_AW = E1_W + 2
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  cpd_cfg_desync_t                  cfg_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the frame position, frame count and TTB are used
    input  cpd_tx_time_t                     tm_i,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    // a switch is seen as a change of the selected copy, so the switched flag is not needed
    input  cpd_sncp_sel_t                    sel_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             park_i,
    output logic                             visit_park_o,
    output logic                             pub_re_o,
    output tpos_t                            pub_a_raddr_o,
    output tpos_t                            pub_b_raddr_o,
    input  cpd_desync_pub_t                  pub_a_i,
    input  cpd_desync_pub_t                  pub_b_i,
    output logic                             store_a_re_o,
    output logic                             store_b_re_o,
    output logic            [  STORE_AW-1:0] store_a_raddr_o,
    output logic            [  STORE_AW-1:0] store_b_raddr_o,
    input  logic            [          63:0] store_a_i,
    input  logic            [          63:0] store_b_i,
    output e1_t                              slot_o,
    output logic                             valid_o,
    output byte_t                            data_o,
    output stamp_t                           stamp_o,
    output logic                             slip_o,
    output logic                             visit_o,
    output e1_t                              visit_e1_o,
    output logic            [REG_DATA_W-1:0] visit_status_o,
    output logic                             ready_o
);

  localparam int unsigned RD_W = DESYNC_RD_W;
  localparam int unsigned ACC_W = DESYNC_ACC_W;
  localparam int unsigned CENTRE_BYTES = DESYNC_CENTRE_BYTES;
  localparam int signed AVAIL_MIN = DESYNC_AVAIL_MIN;
  localparam int signed AVAIL_MAX = DESYNC_AVAIL_MAX;
  localparam logic [31:0] P_NOM = DESYNC_P_NOM;
  localparam int signed CREDIT_64 = 29127;
  localparam int signed CREDIT_66 = 30037;
  localparam int signed ACC_MAX = (1 << (ACC_W - 1)) - 1;
  localparam int signed ACC_MIN = -(1 << (ACC_W - 1));

  typedef logic [RD_W-1:0] rd_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef cpd_desync_nco_t nco_t;
  typedef cpd_desync_visit_t visit_t;

  function automatic acc_t acc_sat(input logic signed [ACC_W+1:0] v);
    if (v > (ACC_W + 2)'(ACC_MAX)) return acc_t'(ACC_MAX);
    if (v < (ACC_W + 2)'(ACC_MIN)) return acc_t'(ACC_MIN);
    return acc_t'(v);
  endfunction

  function automatic rd_t avail_of(input rd_t bytes, input rd_t rd);
    return bytes - rd;
  endfunction

  function automatic logic avail_ok(input rd_t avail);
    return ($signed(avail) >= RD_W'(AVAIL_MIN)) && ($signed(avail) <= RD_W'(AVAIL_MAX));
  endfunction

  // init sweep
  logic init_busy;
  e1_t  init_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
      init_idx  <= '0;
    end else if (init_busy) begin
      if (int'(init_idx) == int'(E1S) - 1) init_busy <= 1'b0;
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

  // E0: reads
  nco_t nco_rdata;
  visit_t v0;
  logic [FRAME_W-1:0] frame_q;

  assign pub_re_o      = sel_i.valid;
  assign pub_a_raddr_o = sel_i.pos_a;
  assign pub_b_raddr_o = sel_i.pos_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v0 <= '0;
      frame_q <= '0;
    end else begin
      v0         <= '0;
      v0.valid   <= sel_i.valid && !init_busy;
      v0.e1      <= sel_i.e1;
      v0.pos_a   <= sel_i.pos_a;
      v0.pos_b   <= sel_i.pos_b;
      v0.sel_b   <= sel_i.sel_b;
      v0.squelch <= sel_i.squelch;
      v0.fbit    <= tm_i.frame[0];
      frame_q    <= tm_i.frame;
      v0.lbit    <= half_frames[cfg_i.leak_rate];
    end
  end

  // E1: path start and corrected fills
  visit_t                             v1;
  logic            [            19:0] diff_q;
  cpd_desync_pub_t                    py_w;
  logic            [            15:0] px_wbits_w;
  logic            [            11:0] px_gap_w;
  logic            [DESYNC_TTB_W-1:0] px_ttb_w;
  logic            [DESYNC_TTB_W-1:0] beat_gap_w;
  tpos_t                              pos_y_w;
  tpos_t                              pos_x_w;
  nco_t                               st1_w;
  logic                               start_w;

  always_comb begin
    py_w = v0.sel_b ? pub_b_i : pub_a_i;
    if ((frame_q - py_w.frame) >= FRAME_W'(2)) py_w.since = '0;
    px_wbits_w = nco_rdata.lane ? pub_b_i.wbits : pub_a_i.wbits;
    px_gap_w = nco_rdata.lane ? pub_b_i.gap : pub_a_i.gap;
    px_ttb_w = nco_rdata.lane ? pub_b_i.ttb : pub_a_i.ttb;
    beat_gap_w = px_ttb_w - py_w.ttb;
    pos_y_w = v0.sel_b ? v0.pos_b : v0.pos_a;
    pos_x_w = nco_rdata.lane ? v0.pos_b : v0.pos_a;
    start_w = !nco_rdata.run || (nco_rdata.pos != pos_x_w);
    st1_w = nco_rdata;
    if (start_w) begin
      st1_w.rd   = rd_t'(py_w.wbits[15:3]) - rd_t'(CENTRE_BYTES);
      st1_w.lag  = '0;
      st1_w.p    = P_NOM;
      st1_w.acc  = '0;
      st1_w.run  = 1'b1;
      st1_w.ais  = 1'b1;
      st1_w.lane = v0.sel_b;
      st1_w.pos  = pos_y_w;
    end
    if (!nco_rdata.run) begin
      st1_w.seen = '0;
      st1_w.acq  = '0;
      st1_w.fbit = 1'b0;
      st1_w.lbit = 1'b0;
    end
  end

  logic [15:0] read_bit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1 <= '0;
      diff_q <= '0;
      read_bit_q <= '0;
    end else begin
      v1 <= v0;
      read_bit_q <= {st1_w.rd, 3'd0} - 16'(st1_w.lag);
      v1.fresh <= !nco_rdata.run;
      v1.py <= py_w;
      v1.st <= st1_w;
      // each copy's fill is carried forward from its last beat at the nominal rate of one sixteenth per
      // TTB unit, so the difference does not depend on where the two copies' TU-12 bytes fall in time
      diff_q <= ({py_w.wbits, 4'd0} - 20'($signed(
          py_w.gap
      ))) - ({px_wbits_w, 4'd0} - 20'($signed(
          px_gap_w
      ))) + 20'($signed(
          beat_gap_w
      ));
    end
  end

  // E2: hand-over arithmetic
  visit_t             v2;
  logic        [15:0] bit_y_w;
  logic signed [ 7:0] resid_q;
  rd_t                rd_ho_q;
  logic        [ 2:0] lag_ho_q;
  rd_t                rd_rc_q;
  logic               unread_q;

  // the new copy is entered at the nearest bit, so only half a bit of the difference is left to the leak
  always_comb begin
    bit_y_w = read_bit_q + diff_q[19:4] + 16'(diff_q[3]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2       <= '0;
      resid_q  <= '0;
      rd_ho_q  <= '0;
      lag_ho_q <= '0;
      rd_rc_q  <= '0;
      unread_q <= 1'b0;
    end else begin
      v2       <= v1;
      resid_q  <= 8'($signed({diff_q[3], diff_q[3:0]}));
      rd_ho_q  <= bit_y_w[15:3] + rd_t'(bit_y_w[2:0] != 3'd0);
      lag_ho_q <= 3'd0 - bit_y_w[2:0];
      rd_rc_q  <= rd_t'(v1.py.wbits[15:3]) - rd_t'(CENTRE_BYTES);
      unread_q <= $signed(avail_of(v1.py.wbits[15:3], v1.st.rd)) >= $signed(RD_W'(CENTRE_BYTES));
    end
  end

  // E3: squelch, AIS exit and hand-over
  visit_t v3;
  visit_t v3_w;
  rd_t    avail_ho_w;
  logic   since_ok_w;
  logic   trusted_w;
  tpos_t  pos_y2_w;

  always_comb begin
    pos_y2_w = v2.sel_b ? v2.pos_b : v2.pos_a;
    avail_ho_w = avail_of(v2.py.wbits[15:3], rd_ho_q);
    since_ok_w = (v2.py.since >= 6'(CENTRE_BYTES));
    // a part-byte entry also takes bits from the byte before the read count, which must be trusted too
    trusted_w = (lag_ho_q == 3'd0) ? ($signed(avail_ho_w) <= $signed({7'd0, v2.py.since})) :
        ($signed(avail_ho_w) < $signed({7'd0, v2.py.since}));
    v3_w = v2;
    // squelch counts every byte written so far as read, so the exit waits for 13 bytes written after
    // the defect even while the stale since count of the silent copy still looks trusted
    if (v2.squelch) begin
      v3_w.st.ais  = 1'b1;
      v3_w.st.lane = v2.sel_b;
      v3_w.st.pos  = pos_y2_w;
      v3_w.st.rd   = v2.py.wbits[15:3];
      v3_w.st.lag  = '0;
    end else if (v2.st.ais) begin
      v3_w.st.lane = v2.sel_b;
      v3_w.st.pos  = pos_y2_w;
      if (since_ok_w && unread_q) begin
        v3_w.st.rd   = rd_rc_q;
        v3_w.st.lag  = '0;
        v3_w.st.acc  = '0;
        v3_w.st.seen = v2.py.adj;
        v3_w.st.acq  = cfg_i.acq_frames;
        v3_w.st.ais  = 1'b0;
        v3_w.entry   = 1'b1;
      end
    end else if (v2.sel_b != v2.st.lane) begin
      v3_w.st.lane = v2.sel_b;
      v3_w.st.pos  = pos_y2_w;
      if (avail_ok(avail_ho_w) && trusted_w) begin
        v3_w.st.rd    = rd_ho_q;
        v3_w.st.lag   = lag_ho_q;
        v3_w.st.acc   = acc_sat((ACC_W + 2)'(v2.st.acc) + ((ACC_W + 2)'(resid_q) <<< 8));
        v3_w.st.seen  = v2.py.adj;
        v3_w.handover = 1'b1;
        v3_w.x_pos    = v2.st.pos;
        v3_w.x_rd     = v2.st.rd;
        v3_w.x_lag    = v2.st.lag;
        v3_w.x_held   = v2.st.held;
      end else begin
        v3_w.st.ais = 1'b1;
        v3_w.st.rd  = rd_rc_q;
        v3_w.st.lag = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v3 <= '0;
    end else begin
      v3 <= v3_w;
    end
  end

  // E4: credit and slip test
  visit_t                  v4;
  nco_t                    st4_w;
  logic        [      7:0] adj_diff_w;
  logic signed [ACC_W+1:0] credit_w;
  rd_t                     avail_w;
  logic                    slip_w;
  rd_t                     rd_rc4_q;
  logic                    unread4_q;

  always_comb begin
    st4_w      = v3.st;
    adj_diff_w = v3.py.adj - v3.st.seen;
    credit_w   = v3.py.cls ? (ACC_W + 2)'(CREDIT_66) : (ACC_W + 2)'(CREDIT_64);
    avail_w    = avail_of(v3.py.wbits[15:3], v3.st.rd);
    slip_w     = 1'b0;
    st4_w.seen = v3.py.adj;
    if (v3.st.ais) begin
      st4_w.acc = '0;
    end else begin
      if (adj_diff_w == 8'd1) begin
        st4_w.acc = acc_sat((ACC_W + 2)'(v3.st.acc) - credit_w);
      end else if (adj_diff_w == 8'hFF) begin
        st4_w.acc = acc_sat((ACC_W + 2)'(v3.st.acc) + credit_w);
      end
      slip_w = !avail_ok(avail_w);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v4        <= '0;
      rd_rc4_q  <= '0;
      unread4_q <= 1'b0;
    end else begin
      v4        <= v3;
      v4.st     <= st4_w;
      v4.slip   <= v3.valid && slip_w;
      rd_rc4_q  <= rd_t'(v3.py.wbits[15:3]) - rd_t'(CENTRE_BYTES);
      unread4_q <= $signed(avail_w) >= $signed(RD_W'(CENTRE_BYTES));
    end
  end

  // E5: slip re-centre
  visit_t v5;
  nco_t   st5_w;
  logic   entry5_w;

  always_comb begin
    st5_w = v4.st;
    entry5_w = v4.entry;
    // a store that ran dry keeps its read count and sends all-ones until 13 bytes that never left
    // have arrived, because re-centring on bytes already read would replay them
    if (v4.slip) begin
      st5_w.lag = '0;
      if ((v4.py.since >= 6'(CENTRE_BYTES)) && unread4_q) begin
        st5_w.rd   = rd_rc4_q;
        st5_w.acc  = '0;
        st5_w.seen = v4.py.adj;
        st5_w.acq  = cfg_i.acq_frames;
        entry5_w   = 1'b1;
      end else begin
        st5_w.ais = 1'b1;
        st5_w.acc = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v5 <= '0;
    end else begin
      v5          <= v4;
      v5.st       <= st5_w;
      v5.data     <= !st5_w.ais;
      v5.handover <= v4.handover && !v4.slip;
      v5.entry    <= entry5_w && !st5_w.ais;
    end
  end

  // E6 to E13: fill, loop filter, leak, issue and byte
  logic wb_valid;
  e1_t  wb_e1;
  nco_t wb_state;

  cpd_desync_loop #(
      .STORE_AW(STORE_AW)
  ) u_loop (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_i          (cfg_i),
      .ttb_i          (tm_i.ttb),
      .visit_i        (v5),
      .store_a_re_o   (store_a_re_o),
      .store_b_re_o   (store_b_re_o),
      .store_a_raddr_o(store_a_raddr_o),
      .store_b_raddr_o(store_b_raddr_o),
      .store_a_i      (store_a_i),
      .store_b_i      (store_b_i),
      .wb_valid_o     (wb_valid),
      .wb_e1_o        (wb_e1),
      .wb_state_o     (wb_state),
      .valid_o        (valid_o),
      .data_o         (data_o),
      .stamp_o        (stamp_o),
      .slip_o         (slip_o),
      .visit_o        (visit_o),
      .visit_e1_o     (visit_e1_o),
      .visit_status_o (visit_status_o)
  );

  // NCO state, written back by the loop
  logic nco_we;
  e1_t  nco_waddr;
  nco_t nco_wdata;

  // An E1 visited in a pass of its group in E3 or DS3 mode is written back without a path, so it starts a
  // new one when the group returns to E1 mode.
  localparam int unsigned WB_STAGES = 12;

  logic [WB_STAGES:0] park_pipe;
  logic               park_w;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_pipe <= '0;
    end else begin
      park_pipe <= {park_pipe[WB_STAGES-1:0], park_i};
    end
  end

  assign park_w       = park_pipe[WB_STAGES-1];
  assign visit_park_o = park_pipe[WB_STAGES];

  assign nco_we       = init_busy || wb_valid;
  assign nco_waddr    = init_busy ? init_idx : wb_e1;
  assign nco_wdata    = (init_busy || park_w) ? '0 : wb_state;

  cpd_ram_1r1w #(
      .WIDTH($bits(nco_t)),
      .DEPTH(E1S)
  ) u_nco (
      .clk    (clk),
      .we_i   (nco_we),
      .waddr_i(nco_waddr),
      .wdata_i(nco_wdata),
      .re_i   (sel_i.valid),
      .raddr_i(sel_i.e1),
      .rdata_o(nco_rdata)
  );

  // egress slot
  e1_t slot_pipe[13];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 13; i++) slot_pipe[i] <= '0;
    end else begin
      slot_pipe[0] <= sel_i.e1;
      for (int i = 1; i < 13; i++) slot_pipe[i] <= slot_pipe[i-1];
    end
  end

  assign slot_o = slot_pipe[12];

`ifndef SYNTHESIS
  a_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) (sel_i.valid && $past(
      sel_i.valid
  )) |-> (int'(sel_i.e1) == ((int'($past(
      sel_i.e1
  )) + 1) % int'(E1S))));
  a_park_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> (wb_e1 == slot_pipe[WB_STAGES-1]));
  a_slot_latency :
  assert property (@(posedge clk) disable iff (!rst_n) visit_o |-> (visit_e1_o == slot_o));
  a_slot_steps :
  assert property (@(posedge clk) disable iff (!rst_n) (visit_o && $past(
      visit_o
  )) |-> (int'(slot_o) == ((int'($past(
      slot_o
  )) + 1) % int'(E1S))));
`endif

endmodule
