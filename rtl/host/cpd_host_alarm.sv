module cpd_host_alarm
  import cpd_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  cpd_status_t                     status_i,
    input  logic                            rpt_valid_i  [2],
    input  cpd_rx_report_t                  rpt_i        [2],
    input  logic           [           1:0] k_change_i,
    input  logic           [           1:0] ow_change_i,
    input  logic                            j2_change_i,
    input  logic                            commit_done_i,
    input  logic           [REG_ADDR_W-1:0] addr_i,
    input  logic                            write_i,
    input  logic                            we_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // no register of this window is wider than 22 bits
    input  logic           [REG_DATA_W-1:0] wdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            hit_o,
    output logic           [REG_DATA_W-1:0] rdata_o,
    output logic                            irq_o
);

  localparam int unsigned LINES = 2;
  localparam int unsigned GROUPS = 5;
  localparam int unsigned LINE_BITS = 22;
  localparam int unsigned HO_BITS = 9;
  localparam int unsigned GLOBAL_BITS = 19;
  localparam int unsigned GROUP_HO = 2;
  localparam int unsigned GROUP_GLOBAL = 4;
  localparam int unsigned K_EVENT = 16;
  localparam logic [LINE_BITS-1:0] LINE_USED = 22'h3F_03FF;
  localparam logic [GLOBAL_BITS-1:0] GLOBAL_USED = 19'h7_FF01;

  typedef logic [LINE_BITS-1:0] line_bits_t;
  typedef logic [HO_BITS-1:0] ho_bits_t;
  typedef logic [GLOBAL_BITS-1:0] global_bits_t;
  typedef logic [REG_ADDR_W-1:0] addr_t;

  // level and pulse vectors in register bit order
  line_bits_t                       line_level     [LINES];
  line_bits_t                       line_pulse     [LINES];
  ho_bits_t                         ho_level       [LINES] [N];
  ho_bits_t                         ho_pulse       [LINES] [N];
  global_bits_t                     global_level;
  global_bits_t                     global_pulse;

  line_bits_t                       line_level_q   [LINES];
  line_bits_t                       line_pulse_q   [LINES];
  line_bits_t                       line_prev      [LINES];
  ho_bits_t                         ho_level_q     [LINES] [N];
  ho_bits_t                         ho_pulse_q     [LINES] [N];
  ho_bits_t                         ho_prev        [LINES] [N];
  global_bits_t                     global_level_q;
  global_bits_t                     global_pulse_q;
  global_bits_t                     global_prev;

  line_bits_t                       line_evt       [LINES];
  line_bits_t                       line_mask      [LINES];
  ho_bits_t                         ho_evt         [LINES] [N];
  ho_bits_t                         ho_mask        [LINES];
  global_bits_t                     global_evt;
  global_bits_t                     global_mask;
  logic         [GROUPS-1:0]        irq_enable;
  logic         [GROUPS-1:0]        summary;
  logic         [ LINES-1:0][N-1:0] ho_pending;

  always_comb begin
    for (int l = 0; l < int'(LINES); l++) begin
      line_level[l] = '0;
      line_level[l][0] = status_i.line[l].los;
      line_level[l][1] = status_i.line[l].oof;
      line_level[l][2] = status_i.line[l].lof;
      line_level[l][3] = status_i.line[l].ms_ais;
      line_level[l][4] = status_i.line[l].ms_rdi;
      line_level[l][5] = status_i.line[l].b2_exc;
      line_level[l][6] = status_i.line[l].b2_deg;
      line_level[l][7] = status_i.line[l].j0_tim;
      line_level[l][8] = status_i.rx_reset[l];
      line_level[l][9] = status_i.clk_dead[l];
      line_pulse[l] = '0;
      line_pulse[l][K_EVENT] = (rpt_valid_i[l] && rpt_i[l].k_change) || k_change_i[l];
      line_pulse[l][17] = rpt_valid_i[l] && rpt_i[l].s1_change;
      line_pulse[l][18] = rpt_valid_i[l] && rpt_i[l].j0_change;
      line_pulse[l][19] = status_i.dcc_ovf[l][0];
      line_pulse[l][20] = status_i.dcc_ovf[l][1];
      line_pulse[l][21] = ow_change_i[l];
      for (int s = 0; s < int'(N); s++) begin
        ho_level[l][s] = '0;
        ho_level[l][s][0] = status_i.ho[l][s].ais;
        ho_level[l][s][1] = status_i.ho[l][s].lop;
        ho_level[l][s][2] = status_i.ho[l][s].tim;
        ho_level[l][s][3] = status_i.ho[l][s].uneq;
        ho_level[l][s][4] = status_i.ho[l][s].plm;
        ho_level[l][s][5] = status_i.ho[l][s].rdi;
        ho_level[l][s][6] = status_i.ho[l][s].lom;
        ho_level[l][s][7] = status_i.ho[l][s].concat;
        ho_pulse[l][s] = '0;
        ho_pulse[l][s][8] = status_i.hopp_slip[l][s];
      end
    end
    global_level = '0;
    global_level[0] = status_i.msp_east;
    global_pulse = '0;
    global_pulse[8] = status_i.msp_switch;
    global_pulse[9] = status_i.sncp_switch;
    global_pulse[10] = status_i.trib_seq_err;
    global_pulse[11] = status_i.lo_change[0];
    global_pulse[12] = status_i.lo_change[1];
    global_pulse[13] = status_i.desync_slip;
    global_pulse[14] = status_i.mapper_slip;
    global_pulse[15] = commit_done_i;
    global_pulse[16] = j2_change_i;
    global_pulse[17] = status_i.vc3_change[0];
    global_pulse[18] = status_i.vc3_change[1];
  end

  // register decode
  logic        is_summary;
  logic        is_enable;
  logic        is_line;
  logic        is_global;
  logic        is_ho_summary;
  logic        is_ho_mask;
  logic        is_ho_sts;
  logic        is_ho_evt;
  logic        sel_line;
  logic  [1:0] sel_reg;
  logic        sel_ho_line;
  logic  [3:0] sel_slot;
  logic        slot_ok;
  slot_t       slot_index;

  always_comb begin
    addr_t a;
    a = addr_i;
    sel_line = a[5];
    sel_reg = a[3:2];
    sel_ho_line = a[6];
    sel_slot = a[5:2];
    slot_ok = int'(sel_slot) < int'(N);
    slot_index = slot_t'(sel_slot);
    is_summary = (a == 16'h0800);
    is_enable = (a == 16'h0804);
    is_line = (a >= 16'h0810) && (a <= 16'h0828) && (a[3:2] != 2'b11);
    is_global = (a >= 16'h0830) && (a <= 16'h0838);
    is_ho_summary = (a == 16'h0840);
    is_ho_mask = (a == 16'h0844) || (a == 16'h0848);
    is_ho_sts = (a >= 16'h0900) && (a <= 16'h097C) && slot_ok;
    is_ho_evt = (a >= 16'h0980) && (a <= 16'h09FC) && slot_ok;
    if (is_ho_mask) sel_ho_line = a[3];

    hit_o   = 1'b0;
    rdata_o = '0;
    if (is_summary) begin
      hit_o   = !write_i;
      rdata_o = REG_DATA_W'(summary);
    end else if (is_enable) begin
      hit_o   = 1'b1;
      rdata_o = REG_DATA_W'(irq_enable);
    end else if (is_line) begin
      hit_o = (sel_reg != 2'd0) || !write_i;
      case (sel_reg)
        2'd0: rdata_o = REG_DATA_W'(line_level_q[sel_line]);
        2'd1: rdata_o = REG_DATA_W'(line_evt[sel_line]);
        default: rdata_o = REG_DATA_W'(line_mask[sel_line]);
      endcase
    end else if (is_global) begin
      hit_o = (sel_reg != 2'd0) || !write_i;
      case (sel_reg)
        2'd0: rdata_o = REG_DATA_W'(global_level_q);
        2'd1: rdata_o = REG_DATA_W'(global_evt);
        default: rdata_o = REG_DATA_W'(global_mask);
      endcase
    end else if (is_ho_summary) begin
      hit_o   = !write_i;
      rdata_o = {16'(ho_pending[1]), 16'(ho_pending[0])};
    end else if (is_ho_mask) begin
      hit_o   = 1'b1;
      rdata_o = REG_DATA_W'(ho_mask[sel_ho_line]);
    end else if (is_ho_sts) begin
      hit_o   = !write_i;
      rdata_o = REG_DATA_W'(ho_level_q[sel_ho_line][slot_index]);
    end else if (is_ho_evt) begin
      hit_o   = 1'b1;
      rdata_o = REG_DATA_W'(ho_evt[sel_ho_line][slot_index]);
    end
  end

  // sampled sources
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_level_q <= '0;
      global_pulse_q <= '0;
      global_prev    <= '0;
      for (int l = 0; l < int'(LINES); l++) begin
        line_level_q[l] <= '0;
        line_pulse_q[l] <= '0;
        line_prev[l]    <= '0;
        for (int s = 0; s < int'(N); s++) begin
          ho_level_q[l][s] <= '0;
          ho_pulse_q[l][s] <= '0;
          ho_prev[l][s]    <= '0;
        end
      end
    end else begin
      global_level_q <= global_level;
      global_pulse_q <= global_pulse;
      global_prev    <= global_level_q;
      for (int l = 0; l < int'(LINES); l++) begin
        line_level_q[l] <= line_level[l];
        line_pulse_q[l] <= line_pulse[l];
        line_prev[l]    <= line_level_q[l];
        for (int s = 0; s < int'(N); s++) begin
          ho_level_q[l][s] <= ho_level[l][s];
          ho_pulse_q[l][s] <= ho_pulse[l][s];
          ho_prev[l][s]    <= ho_level_q[l][s];
        end
      end
    end
  end

  // events, a new change wins over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_evt  <= '0;
      global_mask <= '0;
      irq_enable  <= '0;
      for (int l = 0; l < int'(LINES); l++) begin
        line_evt[l]  <= '0;
        line_mask[l] <= '0;
        ho_mask[l]   <= '0;
        for (int s = 0; s < int'(N); s++) ho_evt[l][s] <= '0;
      end
    end else begin
      global_bits_t global_clear;
      line_bits_t   line_clear   [LINES];
      ho_bits_t     ho_clear     [LINES] [N];
      global_clear = '0;
      for (int l = 0; l < int'(LINES); l++) begin
        line_clear[l] = '0;
        for (int s = 0; s < int'(N); s++) ho_clear[l][s] = '0;
      end

      if (we_i && hit_o) begin
        if (is_enable) irq_enable <= wdata_i[GROUPS-1:0];
        if (is_line && sel_reg == 2'd1) line_clear[sel_line] = wdata_i[LINE_BITS-1:0];
        if (is_line && sel_reg == 2'd2) line_mask[sel_line] <= wdata_i[LINE_BITS-1:0] & LINE_USED;
        if (is_global && sel_reg == 2'd1) global_clear = wdata_i[GLOBAL_BITS-1:0];
        if (is_global && sel_reg == 2'd2) global_mask <= wdata_i[GLOBAL_BITS-1:0] & GLOBAL_USED;
        if (is_ho_mask) ho_mask[sel_ho_line] <= wdata_i[HO_BITS-1:0];
        if (is_ho_evt) ho_clear[sel_ho_line][slot_index] = wdata_i[HO_BITS-1:0];
      end

      global_evt <= (global_evt & ~global_clear) | (global_level_q ^ global_prev) | global_pulse_q;
      for (int l = 0; l < int'(LINES); l++) begin
        line_evt[l] <= (line_evt[l] & ~line_clear[l]) | (line_level_q[l] ^ line_prev[l]) |
            line_pulse_q[l];
        for (int s = 0; s < int'(N); s++) begin
          ho_evt[l][s] <= (ho_evt[l][s] & ~ho_clear[l][s]) | (ho_level_q[l][s] ^ ho_prev[l][s]) |
              ho_pulse_q[l][s];
        end
      end
    end
  end

  // summaries and the interrupt
  always_comb begin
    for (int l = 0; l < int'(LINES); l++) begin
      summary[l] = |(line_evt[l] & line_mask[l]);
      for (int s = 0; s < int'(N); s++) begin
        ho_pending[l][s] = |(ho_evt[l][s] & ho_mask[l]);
      end
      summary[GROUP_HO+l] = |ho_pending[l];
    end
    summary[GROUP_GLOBAL] = |(global_evt & global_mask);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_o <= 1'b0;
    end else begin
      irq_o <= |(summary & irq_enable);
    end
  end

`ifndef SYNTHESIS
  typedef struct packed {
    byte_t k2;
    byte_t k1;
  } rx_k_t;

  rx_k_t rx_k_seen_q[LINES];
  rx_k_t rx_k_prev_q[LINES];

  // RX_K as the reports leave it, kept apart from the event logic
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < int'(LINES); l++) begin
        rx_k_seen_q[l] <= '0;
        rx_k_prev_q[l] <= '0;
      end
    end else begin
      for (int l = 0; l < int'(LINES); l++) begin
        if (rpt_valid_i[l]) rx_k_seen_q[l] <= '{k2: rpt_i[l].k2, k1: rpt_i[l].k1};
        rx_k_prev_q[l] <= rx_k_seen_q[l];
      end
    end
  end

  for (genvar l = 0; l < int'(LINES); l++) begin : g_k_check
    a_rx_k_change_sets_event :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rx_k_seen_q[l] != rx_k_prev_q[l]) |=> line_evt[l][K_EVENT]);
  end

  a_irq_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) irq_o |-> $past(|(summary & irq_enable)));
  a_pulse_sets_event :
  assert property (@(posedge clk) disable iff (!rst_n) global_pulse_q[15] |=> global_evt[15]);
`endif

endmodule
