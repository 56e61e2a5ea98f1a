module cpd_desync_gloop
  import cpd_pkg::*;
#(
    parameter int unsigned CORR_W = 17
) (
    input  logic                            clk,
    input  logic                            rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the tracking shifts are used here
    input  cpd_cfg_desync_t                 cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cpd_group_rot_t                  rot_i,
    input  logic signed     [   CORR_W-1:0] corr_i,
    output cpd_group_rot_t                  rot_o,
    output logic            [         31:0] pe_o,
    output logic            [GROUP_T_W-1:0] tr_o
);

  localparam int unsigned FRAC = GROUP_FRAC;
  localparam int unsigned T_W = GROUP_T_W;
  localparam int unsigned ACC_W = GROUP_ACC_W;
  localparam int unsigned TICK_W = 4;
  localparam int unsigned PHASE_W = 20;
  localparam int unsigned FILL_W = PHASE_W + 1;
  localparam int unsigned ERR_W = 32;
  localparam int unsigned GAIN_SHIFT = 16;
  localparam int unsigned WIDE_W = ERR_W + GAIN_SHIFT;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned GEAR_SHIFT = $clog2(GROUP_GEAR_FRAMES);
  localparam int unsigned GEAR_W = 8 - GEAR_SHIFT;
  localparam int unsigned GEARED_FRAMES = GROUP_GEARS * GROUP_GEAR_FRAMES;
  localparam int signed LEAK_Q = 256;
  localparam int unsigned LEAK_SHIFT = 8;
  localparam int unsigned BYTE_TICKS_SHIFT = 7;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic [31:0] period_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  localparam wide_t WIDE_P_MIN = wide_t'(GROUP_P_MIN);
  localparam wide_t WIDE_P_MAX = wide_t'(GROUP_P_MAX);

  function automatic period_t p_clamp(input wide_t v);
    if (v > WIDE_P_MAX) return GROUP_P_MAX;
    if (v < WIDE_P_MIN) return GROUP_P_MIN;
    return v[31:0];
  endfunction

  // fill and leak
  cpd_group_rot_t               r1;
  logic signed    [  ERR_W-1:0] base_q;
  logic signed    [ FILL_W-1:0] fill_q;
  logic signed    [  ERR_W-1:0] centre_w;
  logic           [PHASE_W-1:0] phase_w;
  stamp_t                       lead_w;
  cpd_group_nco_t               st1_w;
  logic                         defer_w;

  // a step back waits for a rotation whose first byte was at least one sixteenth clear of being due, so
  // that it never makes a byte due that the last pass found not due
  always_comb begin
    centre_w = ERR_W'(group_fill_centre(rot_i.mode)) <<< LEAK_SHIFT;
    phase_w = (PHASE_W'(rot_i.wbits) << TICK_W) - (PHASE_W'(rot_i.st.rd) << BYTE_TICKS_SHIFT);
    lead_w = rot_i.st.t[T_W-1:FRAC] - rot_i.t;
    st1_w = rot_i.st;
    defer_w = 1'b0;
    if (rot_i.data && (rot_i.lbit != rot_i.st.lbit)) begin
      if (rot_i.st.acc >= acc_t'(LEAK_Q)) begin
        if (rot_i.st.room) begin
          st1_w.acc = rot_i.st.acc - acc_t'(LEAK_Q);
          st1_w.t   = rot_i.st.t - (T_W'(1) << FRAC);
        end else begin
          defer_w = 1'b1;
        end
      end else if (rot_i.st.acc <= -acc_t'(LEAK_Q)) begin
        st1_w.acc = rot_i.st.acc + acc_t'(LEAK_Q);
        st1_w.t   = rot_i.st.t + (T_W'(1) << FRAC);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1     <= '0;
      base_q <= '0;
      fill_q <= '0;
    end else begin
      r1 <= rot_i;
      r1.st <= st1_w;
      r1.lbit <= defer_w ? rot_i.st.lbit : rot_i.lbit;
      base_q <= ERR_W'(corr_i) - ERR_W'(rot_i.st.acc) - ERR_W'(rot_i.st.avg) - centre_w;
      fill_q <= FILL_W'($signed(phase_w)) + FILL_W'($signed(lead_w));
    end
  end

  // smoothed error
  cpd_group_rot_t             r2;
  logic signed    [ERR_W-1:0] diff_w;
  logic signed    [ERR_W-1:0] avg_w;
  logic signed    [ERR_W-1:0] err_q;

  always_comb begin
    diff_w = (ERR_W'(fill_q) <<< LEAK_SHIFT) + base_q;
    avg_w  = ERR_W'(r1.st.avg) + (diff_w >>> GROUP_SMOOTH);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2    <= '0;
      err_q <= '0;
    end else begin
      r2    <= r1;
      err_q <= avg_w;
      if (r1.data) r2.st.avg <= GROUP_AVG_W'(avg_w);
    end
  end

  // Loop filter shifts. The integral term is rounded to nearest, because with the tracking shift a floor
  // would step P on every small negative error and on no positive one, and the output would drift late.
  cpd_group_rot_t               r3;
  wide_t                        big_w;
  logic           [SHIFT_W-1:0] kp_w;
  logic           [SHIFT_W-1:0] ki_w;
  wide_t                        prop_q;
  wide_t                        psub_q;

  // no integral term in the pull-in, so the start error does not wind up P
  logic                         pull_w;
  logic           [ GEAR_W-1:0] gear_w;

  // The last frames of acquisition step the gains down one gear at a time. A justification that falls near
  // the end of the fast integral leaves P off by several ppm, and each gear takes most of that back before
  // the next one halves the bandwidth.
  always_comb begin
    big_w  = wide_t'(err_q) <<< GAIN_SHIFT;
    pull_w = (r2.st.acq > group_acq_frames(cfg_i.acq_frames) - 8'(GROUP_PULL_FRAMES));
    gear_w = GEAR_W'((r2.st.acq - 8'd1) >> GEAR_SHIFT);
    if (pull_w) begin
      kp_w = SHIFT_W'(GROUP_PULL_KP);
      ki_w = SHIFT_W'(GROUP_ACQ_KI);
    end else if (r2.st.acq > 8'(GEARED_FRAMES)) begin
      kp_w = SHIFT_W'(GROUP_ACQ_KP);
      ki_w = SHIFT_W'(GROUP_ACQ_KI);
    end else if (r2.st.acq != '0) begin
      kp_w = SHIFT_W'(GROUP_ACQ_KP + GROUP_GEARS) - SHIFT_W'(gear_w);
      ki_w = SHIFT_W'(GROUP_ACQ_KI + 2 * GROUP_GEARS) - SHIFT_W'({gear_w, 1'b0});
    end else begin
      kp_w = SHIFT_W'(cfg_i.kp_shift) + SHIFT_W'(GROUP_KP_BASE);
      ki_w = SHIFT_W'(cfg_i.ki_shift) + SHIFT_W'(GROUP_KI_BASE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r3     <= '0;
      prop_q <= '0;
      psub_q <= '0;
    end else begin
      r3     <= r2;
      prop_q <= big_w >>> kp_w;
      if (pull_w) psub_q <= wide_t'(r2.st.p);
      else psub_q <= wide_t'(r2.st.p) - ((big_w + (wide_t'(1) <<< (ki_w - 1'b1))) >>> ki_w);
    end
  end

  // integral word and the period of this rotation
  cpd_group_rot_t r4;
  wide_t          pesub_w;
  wide_t          pesub_q;

  // the clamp and the subtraction share one cycle, so the three candidates are formed in parallel
  always_comb begin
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
      r4      <= '0;
      pesub_q <= '0;
    end else begin
      r4      <= r3;
      r4.st.p <= r3.data ? p_clamp(psub_q) : r3.st.p;
      pesub_q <= r3.data ? pesub_w : wide_t'(GROUP_P_NOM);
    end
  end

  // rounding offset added once, so the engine reads each stamp straight from the top bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_o <= '0;
      pe_o  <= '0;
      tr_o  <= '0;
    end else begin
      rot_o <= r4;
      pe_o  <= p_clamp(pesub_q);
      tr_o  <= r4.st.t + (T_W'(1) << (FRAC - 1));
    end
  end

`ifndef SYNTHESIS
  cpd_a_period_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_o.valid |-> (pe_o >= GROUP_P_MIN) && (pe_o <= GROUP_P_MAX));
  cpd_a_rotation_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rot_i.valid |=> !rot_i.valid);
  cpd_a_avg_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    r1.valid && r1.data |-> (avg_w == ERR_W'(GROUP_AVG_W'(avg_w))));
`endif

endmodule
