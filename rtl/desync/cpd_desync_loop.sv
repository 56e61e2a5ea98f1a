module cpd_desync_loop
  import cpd_pkg::*;
#(
    parameter int unsigned STORE_AW = E1_W + 2,
    parameter int unsigned WORD_W   = 64
) (
    input  logic                               clk,
    input  logic                               rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // the leak rate and acquisition length are applied ahead of the loop
    input  cpd_cfg_desync_t                    cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ttb_t                               ttb_i,
    input  cpd_desync_visit_t                  visit_i,
    output logic                               store_a_re_o,
    output logic                               store_b_re_o,
    output logic              [  STORE_AW-1:0] store_a_raddr_o,
    output logic              [  STORE_AW-1:0] store_b_raddr_o,
    input  logic              [    WORD_W-1:0] store_a_i,
    input  logic              [    WORD_W-1:0] store_b_i,
    output logic                               wb_valid_o,
    output e1_t                                wb_e1_o,
    output cpd_desync_nco_t                    wb_state_o,
    output logic                               valid_o,
    output byte_t                              data_o,
    output stamp_t                             stamp_o,
    output logic                               slip_o,
    output logic                               visit_o,
    output e1_t                                visit_e1_o,
    output logic              [REG_DATA_W-1:0] visit_status_o
);

  localparam int unsigned FRAC = DESYNC_FRAC;
  localparam int unsigned RD_W = DESYNC_RD_W;
  localparam int unsigned T_W = DESYNC_T_W;
  localparam int unsigned P_W = $bits(DESYNC_P_NOM);
  localparam int unsigned WBITS_W = $bits(visit_i.py.wbits);
  localparam int unsigned TICKS_PER_BIT = 16;
  localparam int unsigned TICK_W = $clog2(TICKS_PER_BIT);
  localparam int unsigned BYTE_SHIFT = $clog2($bits(byte_t));
  localparam int unsigned PHASE_W = WBITS_W + TICK_W;
  localparam int unsigned FILL_W = PHASE_W + 1;
  localparam int unsigned LEAD_W = T_W - FRAC;
  localparam int unsigned ERR_W = 32;
  localparam int unsigned GAIN_SHIFT = 16;
  localparam int unsigned WIDE_W = ERR_W + GAIN_SHIFT;
  localparam int unsigned SHIFT_W = $clog2(ERR_W);
  localparam int unsigned BYTE_SEL_W = $clog2(WORD_W / $bits(byte_t));
  localparam int unsigned WORD_SEL_W = STORE_AW - $bits(tpos_t);
  localparam int unsigned RD_LOW_W = WORD_SEL_W + BYTE_SEL_W;
  localparam int unsigned FILL_CENTRE = (DESYNC_CENTRE_BYTES << (BYTE_SHIFT + TICK_W)) + EGRESS_LEAD;
  localparam int signed AVAIL_MIN = DESYNC_AVAIL_MIN;
  localparam int signed AVAIL_MAX = DESYNC_AVAIL_MAX;
  localparam logic [P_W-1:0] P_NOM = DESYNC_P_NOM;
  localparam logic [P_W-1:0] P_MIN = 'h7800_0000;
  localparam logic [P_W-1:0] P_MAX = 'h8800_0000;
  localparam int signed LEAK_Q = 256;
  localparam int unsigned LEAK_SHIFT = $clog2(LEAK_Q);
  localparam int signed ACC_MAX = (1 << (DESYNC_ACC_W - 1)) - 1;
  localparam int signed ACC_MIN = -(1 << (DESYNC_ACC_W - 1));
  localparam int unsigned ACQ_KP_BASE = 6;
  localparam int unsigned ACQ_KI_BASE = 15;
  localparam int unsigned KP_BASE = 7;
  localparam int unsigned KI_BASE = 15;

  typedef logic [RD_W-1:0] rd_t;
  typedef logic signed [DESYNC_ACC_W-1:0] acc_t;
  typedef cpd_desync_nco_t nco_t;
  typedef cpd_desync_visit_t visit_t;
  typedef logic [P_W-1:0] period_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [ERR_W-1:0] err_t;

  localparam wide_t WIDE_P_MIN = wide_t'(P_MIN);
  localparam wide_t WIDE_P_MAX = wide_t'(P_MAX);

  function automatic period_t p_clamp(input wide_t v);
    if (v > WIDE_P_MAX) return P_MAX;
    if (v < WIDE_P_MIN) return P_MIN;
    return v[P_W-1:0];
  endfunction

  function automatic acc_t acc_clamp(input err_t v);
    if (v > err_t'(ACC_MAX)) return acc_t'(ACC_MAX);
    if (v < err_t'(ACC_MIN)) return acc_t'(ACC_MIN);
    return acc_t'(v);
  endfunction

  // E6: fill
  visit_t                         v6;
  ttb_t                           now_q;
  logic signed [      FILL_W-1:0] fill_q;
  logic signed [      FILL_W-1:0] entry_fill_q;
  logic        [         T_W-1:0] t6_w;
  logic        [     PHASE_W-1:0] phase_w;
  logic        [      LEAD_W-1:0] lead_w;
  logic        [DESYNC_TTB_W-1:0] age_w;
  logic signed [      FILL_W-1:0] fill_w;

  always_comb begin
    t6_w = visit_i.fresh ? {ttb_i + ttb_t'(EGRESS_LEAD - 1), FRAC'(0)} : visit_i.st.t;
    phase_w = (PHASE_W'(visit_i.py.wbits) << TICK_W) - PHASE_W'($signed(visit_i.py.gap)) -
        (PHASE_W'(visit_i.st.rd) << (BYTE_SHIFT + TICK_W)) + (PHASE_W'(visit_i.st.lag) << TICK_W);
    lead_w = t6_w[T_W-1:FRAC] - ttb_i;
    age_w = DESYNC_TTB_W'(ttb_i) - visit_i.py.ttb;
    fill_w = FILL_W'($signed(phase_w)) + FILL_W'($signed(lead_w));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v6           <= '0;
      now_q        <= '0;
      fill_q       <= '0;
      entry_fill_q <= '0;
    end else begin
      v6 <= visit_i;
      v6.st.t <= t6_w;
      now_q <= ttb_i;
      fill_q <= fill_w;
      entry_fill_q <= fill_w + FILL_W'(age_w) - FILL_W'(DESYNC_BEAT_AGE);
    end
  end

  // E7: error
  visit_t v7;
  ttb_t   now7_q;
  err_t   err_q;
  err_t   dev_w;
  err_t   entry_dev_w;
  acc_t   acc7_w;

  // an entry visit moves its whole fill offset to the leak accumulator, measured with the age of the last
  // beat added so that the single sample does not carry the staircase of the beats
  always_comb begin
    dev_w = (err_t'(fill_q) - err_t'(FILL_CENTRE)) <<< LEAK_SHIFT;
    entry_dev_w = (err_t'(entry_fill_q) - err_t'(FILL_CENTRE)) <<< LEAK_SHIFT;
    acc7_w = (v6.data && v6.entry) ? acc_clamp(entry_dev_w) : v6.st.acc;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v7     <= '0;
      now7_q <= '0;
      err_q  <= '0;
    end else begin
      v7        <= v6;
      v7.st.acc <= acc7_w;
      now7_q    <= now_q;
      err_q     <= dev_w - err_t'(acc7_w);
    end
  end

  // E8: loop filter shifts
  visit_t               v8;
  ttb_t                 now8_q;
  wide_t                big_w;
  logic   [SHIFT_W-1:0] kp_w;
  logic   [SHIFT_W-1:0] ki_w;
  wide_t                prop_q;
  wide_t                psub_q;

  always_comb begin
    big_w = wide_t'(err_q) <<< GAIN_SHIFT;
    if (v7.st.acq != '0) begin
      kp_w = SHIFT_W'(cfg_i.acq_kp_shift) + SHIFT_W'(ACQ_KP_BASE);
      ki_w = SHIFT_W'(cfg_i.acq_ki_shift) + SHIFT_W'(ACQ_KI_BASE);
    end else begin
      kp_w = SHIFT_W'(cfg_i.kp_shift) + SHIFT_W'(KP_BASE);
      ki_w = SHIFT_W'(cfg_i.ki_shift) + SHIFT_W'(KI_BASE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v8     <= '0;
      now8_q <= '0;
      prop_q <= '0;
      psub_q <= '0;
    end else begin
      v8     <= v7;
      now8_q <= now7_q;
      prop_q <= big_w >>> kp_w;
      psub_q <= wide_t'(v7.st.p) - (big_w >>> ki_w);
    end
  end

  // E9: integral word and the period for this visit
  visit_t  v9;
  ttb_t    now9_q;
  period_t p9_w;
  wide_t   pesub_w;
  wide_t   pesub_q;

  // the three candidates are formed in parallel, so the clamp and the subtraction share one cycle
  always_comb begin
    p9_w = v8.data ? p_clamp(psub_q) : v8.st.p;
    if (psub_q > WIDE_P_MAX) begin
      pesub_w = WIDE_P_MAX - prop_q;
    end else if (psub_q < WIDE_P_MIN) begin
      pesub_w = WIDE_P_MIN - prop_q;
    end else begin
      pesub_w = psub_q - prop_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v9      <= '0;
      now9_q  <= '0;
      pesub_q <= '0;
    end else begin
      v9      <= v8;
      v9.st.p <= p9_w;
      now9_q  <= now8_q;
      pesub_q <= v8.data ? pesub_w : wide_t'(P_NOM);
    end
  end

  // E10: leak
  visit_t  v10;
  ttb_t    now10_q;
  period_t pe_q;
  nco_t    st10_w;

  always_comb begin
    st10_w = v9.st;
    if (v9.data && ((v9.lbit != v9.st.lbit) || (v9.st.acq != '0))) begin
      if (v9.st.acc >= acc_t'(LEAK_Q)) begin
        st10_w.acc = v9.st.acc - acc_t'(LEAK_Q);
        st10_w.t   = v9.st.t - (T_W'(1) << FRAC);
      end else if (v9.st.acc <= -acc_t'(LEAK_Q)) begin
        st10_w.acc = v9.st.acc + acc_t'(LEAK_Q);
        st10_w.t   = v9.st.t + (T_W'(1) << FRAC);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v10     <= '0;
      now10_q <= '0;
      pe_q    <= '0;
    end else begin
      v10     <= v9;
      v10.st  <= st10_w;
      now10_q <= now9_q;
      pe_q    <= p_clamp(pesub_q);
    end
  end

  // E11: stamp and issue
  /* verilator lint_off UNUSEDSIGNAL */
  // the last stage carries the whole visit record, of which only part is still needed
  visit_t                   v11;
  /* verilator lint_on UNUSEDSIGNAL */
  stamp_t                   stamp_w;
  logic                     issue_w;
  stamp_t                   stamp_q;
  logic                     issue_q;
  period_t                  pe11_q;
  logic    [  RD_LOW_W-1:0] held_rd_w;
  logic    [BYTE_SEL_W-1:0] held_rd_q;
  logic                     read_new_w;
  logic                     read_old_w;
  logic    [  STORE_AW-1:0] addr_new_w;
  logic    [  STORE_AW-1:0] addr_old_w;

  // on a hand-over the byte still comes from the old copy, while the new copy gives the bits held
  // ahead of its read count, so each store is read at most once
  always_comb begin
    stamp_w = stamp_t'((v10.st.t + (T_W'(1) << (FRAC - 1))) >> FRAC);
    issue_w = v10.valid && ((stamp_w - now10_q) < stamp_t'(EGRESS_LEAD));
    held_rd_w = v10.st.rd[RD_LOW_W-1:0] - 1'b1 + RD_LOW_W'(issue_w);
    read_new_w = v10.data && (v10.handover || issue_w);
    read_old_w = v10.data && v10.handover && issue_w;
    addr_new_w = {
      v10.st.pos, v10.handover ? held_rd_w[RD_LOW_W-1:BYTE_SEL_W] : v10.st.rd[RD_LOW_W-1:BYTE_SEL_W]
    };
    addr_old_w = {v10.x_pos, v10.x_rd[RD_LOW_W-1:BYTE_SEL_W]};
  end

  assign store_a_re_o    = v10.st.lane ? read_old_w : read_new_w;
  assign store_b_re_o    = v10.st.lane ? read_new_w : read_old_w;
  assign store_a_raddr_o = v10.st.lane ? addr_old_w : addr_new_w;
  assign store_b_raddr_o = v10.st.lane ? addr_new_w : addr_old_w;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v11       <= '0;
      stamp_q   <= '0;
      issue_q   <= 1'b0;
      pe11_q    <= '0;
      held_rd_q <= '0;
    end else begin
      v11       <= v10;
      stamp_q   <= stamp_w;
      issue_q   <= issue_w;
      pe11_q    <= pe_q;
      held_rd_q <= held_rd_w[BYTE_SEL_W-1:0];
    end
  end

  // E12: byte, state write-back
  nco_t                   st12_w;
  byte_t                  byte_w;
  logic  [    WORD_W-1:0] word_w;
  logic  [    WORD_W-1:0] word_old_w;
  byte_t                  new_byte_w;
  byte_t                  old_byte_w;
  byte_t                  bits_w;
  logic  [BYTE_SEL_W-1:0] byte_sel_w;

  always_comb begin
    word_w = v11.st.lane ? store_b_i : store_a_i;
    word_old_w = v11.st.lane ? store_a_i : store_b_i;
    byte_sel_w = v11.handover ? held_rd_q : v11.st.rd[BYTE_SEL_W-1:0];
    new_byte_w = word_w[byte_sel_w*$bits(byte_t)+:$bits(byte_t)];
    old_byte_w = word_old_w[v11.x_rd[BYTE_SEL_W-1:0]*$bits(byte_t)+:$bits(byte_t)];
    bits_w     = byte_t'(v11.handover ? ({v11.x_held, old_byte_w} >> v11.x_lag)
                                 : ({v11.st.held, new_byte_w} >> v11.st.lag));
    byte_w = v11.data ? bits_w : 8'hFF;
    st12_w = v11.st;
    if (v11.data && (v11.handover || issue_q)) st12_w.held = new_byte_w[6:0];
    if (issue_q) begin
      st12_w.t = v11.st.t + T_W'(pe11_q);
      if (v11.data) st12_w.rd = v11.st.rd + 1'b1;
    end
    st12_w.lbit = v11.lbit;
    if ((v11.fbit != v11.st.fbit) && (v11.st.acq != '0)) st12_w.acq = v11.st.acq - 1'b1;
    st12_w.fbit = v11.fbit;
  end

  assign wb_valid_o = v11.valid;
  assign wb_e1_o    = v11.e1;
  assign wb_state_o = st12_w;

  // E13: port
  rd_t avail11_w;

  assign avail11_w = v11.py.wbits[WBITS_W-1:BYTE_SHIFT] - v11.st.rd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_o        <= 1'b0;
      data_o         <= '0;
      stamp_o        <= '0;
      slip_o         <= 1'b0;
      visit_o        <= 1'b0;
      visit_e1_o     <= '0;
      visit_status_o <= '0;
    end else begin
      valid_o <= issue_q;
      data_o <= byte_w;
      stamp_o <= stamp_q;
      slip_o <= v11.slip;
      visit_o <= v11.valid;
      visit_e1_o <= v11.e1;
      visit_status_o <= {
        st12_w.p[31:16], 8'(avail11_w), 5'd0, st12_w.lane, (st12_w.acq != 8'd0), st12_w.ais
      };
    end
  end

`ifndef SYNTHESIS
  logic signed [RD_W-1:0] avail11_s;

  assign avail11_s = avail11_w;

  a_issue_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_w |-> ((stamp_w - now10_q) >= stamp_t'(EGRESS_LEAD - EGRESS_WINDOW)));
  a_period_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    v11.valid |-> (pe11_q >= P_MIN) && (pe11_q <= P_MAX));
  a_store_two_reads_on_handover :
  assert property (@(posedge clk) disable iff (!rst_n) (store_a_re_o && store_b_re_o) |-> v10.handover);
  a_data_avail :
  assert property (@(posedge clk) disable iff (!rst_n)
    (v11.valid && v11.data && issue_q) |->
      (avail11_s >= RD_W'(AVAIL_MIN)) && (avail11_s <= RD_W'(AVAIL_MAX)));
`endif

endmodule
