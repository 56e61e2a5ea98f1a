module cpd_lo_vc3_mon
  import cpd_pkg::*;
#(
    localparam int unsigned TRACE_W = 6,
    localparam int unsigned EXP_W   = TUG3_W + TRACE_W,
    localparam int unsigned BLOCK_W = 7
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // the VC-12 label and J2 selection do not apply to a VC-3
    input cpd_cfg_lo_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic j1_len64_i,

    // VC-3 bytes, frame starts and interpreter states
    input cpd_vc3_beat_t               vc3_i,
    input logic                        fs_i,
    input logic          [BLOCK_W-1:0] frame_i,
    input cpd_tu3_sts_t  [  TUG3S-1:0] tu3_sts_i,

    // expected J1 trace, answered one cycle after the address
    output logic              exp_re_o,
    output logic  [EXP_W-1:0] exp_addr_o,
    input  byte_t             exp_i,

    // VC-3 bytes, none while consequent TU-AIS holds
    output cpd_vc3_beat_t vc3_o,

    // B3 errors at each B3 byte and REI at each G1 byte
    output logic        cnt_valid_o,
    output tug3_t       cnt_tug3_o,
    output logic        cnt_b3_o,
    output logic  [3:0] cnt_b3_err_o,
    output logic        cnt_rei_o,
    output logic  [3:0] cnt_rei_val_o,

    // path defects
    output logic [TUG3S-1:0] tim_o,
    output logic [TUG3S-1:0] uneq_o,
    output logic [TUG3S-1:0] plm_o,
    output logic [TUG3S-1:0] rdi_o,
    output logic [TUG3S-1:0] exc_o,
    output logic [TUG3S-1:0] deg_o,
    output logic [TUG3S-1:0] squelch_o,

    // accepted C2 of one VC-3, one cycle after the address
    input  tug3_t sts_addr_i,
    output byte_t c2_o,
    output logic  c2_valid_o,

    // accepted J1 trace of one VC-3, the byte one cycle after a cycle with ready set
    input  tug3_t               trace_sel_i,
    input  logic  [TRACE_W-1:0] trace_idx_i,
    output logic                trace_ready_o,
    output byte_t               trace_byte_o,
    output logic                trace_valid_o,
    output logic                trace_long_o,
    output logic                trace_change_o
);

  localparam logic [2:0] FILTER = 3'd5;
  localparam logic [1:0] TIM_FRAMES = 2'd2;
  localparam logic [7:0] C2_EQUIPPED = 8'h01;
  localparam logic [3:0] REI_MAX = 4'd8;
  localparam logic [TRACE_W-1:0] SHORT_LAST = TRACE_W'(15);
  localparam logic [TRACE_W-1:0] LONG_LAST = TRACE_W'(63);
  localparam byte_t CR = 8'h0D;
  localparam byte_t LF = 8'h0A;

  typedef struct packed {
    logic       valid;
    tug3_t      tug3;
    logic       b3;
    logic [3:0] b3_err;
    logic       rei;
    logic [3:0] rei_val;
  } count_t;

  typedef struct packed {
    logic tim;
    logic uneq;
    logic plm;
    logic rdi;
    logic exc;
    logic deg;
    logic squelch;
  } defect_t;

  typedef struct packed {
    logic                 seen;
    row_t                 next_row;
    logic [VC3_COL_W-1:0] next_col;
    byte_t                bip;
    byte_t                bip_prev;
    logic                 bip_run;
    logic                 bip_ok;
    byte_t                c2_cand;
    logic [2:0]           c2_count;
    byte_t                c2;
    logic                 c2_valid;
    logic                 rdi_cand;
    logic [2:0]           rdi_count;
    logic                 rdi;
    logic [TRACE_W-1:0]   j1_idx;
    logic                 j1_cr;
    logic                 j1_mis;
    logic [1:0]           tim_bad;
    logic [1:0]           tim_good;
    logic                 tim;
  } entry_t;

  function automatic logic [2:0] filter_count(logic same, logic [2:0] count);
    if (!same) return 3'd1;
    else if (count == FILTER) return count;
    else return count + 1'b1;
  endfunction

  function automatic logic label_mismatch(byte_t c2);
    return (c2 != C2_UNEQ) && (c2 != C2_EQUIPPED) && (c2 != C2_ASYNC_C3);
  endfunction

  entry_t                      entry_q  [TUG3S];

  // input register, J1 trace index and expected byte lookup
  cpd_vc3_beat_t               in_q;
  logic                        in_block;
  logic                        in_j1;
  logic          [TRACE_W-1:0] in_idx;
  logic          [TRACE_W-1:0] in_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_q     <= '0;
      in_block <= 1'b0;
    end else begin
      in_q     <= vc3_i;
      in_block <= fs_i && (frame_i == '0);
    end
  end

  // a 16-byte trace starts at its marker, a 64-byte trace ends at CR LF
  always_comb begin
    in_j1   = in_q.valid && (in_q.row == '0) && (in_q.col == '0);
    in_last = j1_len64_i ? LONG_LAST : SHORT_LAST;
    if (!j1_len64_i && in_q.data[7]) in_idx = '0;
    else if (j1_len64_i && entry_q[in_q.tug3].j1_cr && (in_q.data == LF)) in_idx = LONG_LAST;
    else in_idx = (entry_q[in_q.tug3].j1_idx + 1'b1) & in_last;
  end

  assign exp_re_o   = in_j1;
  assign exp_addr_o = {in_q.tug3, in_idx};

  cpd_vc3_beat_t               mon_q;
  logic                        mon_block;
  logic                        mon_j1;
  logic          [TRACE_W-1:0] mon_idx;
  logic          [TRACE_W-1:0] mon_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_q     <= '0;
      mon_block <= 1'b0;
      mon_j1    <= 1'b0;
      mon_idx   <= '0;
      mon_last  <= '0;
    end else begin
      mon_q     <= in_q;
      mon_block <= in_block;
      mon_j1    <= in_j1;
      mon_idx   <= in_idx;
      mon_last  <= in_last;
    end
  end

  // byte checks, one VC-3 per cycle
  entry_t       cur;
  entry_t       nxt;
  logic         cont;
  logic         poh;
  logic         poh_b3;
  logic         poh_c2;
  logic         poh_g1;
  logic   [3:0] b3_err;
  logic         b3_checked;
  logic   [3:0] rei;
  logic         period_mis;
  logic         squelch_now;

  assign cur = entry_q[mon_q.tug3];

  always_comb begin
    nxt = cur;
    cont = cur.seen && !mon_q.ndf && (mon_q.row == cur.next_row) && (mon_q.col == cur.next_col);
    poh = mon_q.col == '0;
    poh_b3 = poh && (mon_q.row == ROW_W'(1));
    poh_c2 = poh && (mon_q.row == ROW_W'(2));
    poh_g1 = poh && (mon_q.row == ROW_W'(3));
    b3_err = 4'($countones(mon_q.data ^ cur.bip_prev));
    b3_checked = 1'b0;
    rei = (mon_q.data[7:4] <= REI_MAX) ? mon_q.data[7:4] : '0;
    period_mis = cur.j1_mis || (mon_q.data != exp_i);

    nxt.seen = 1'b1;
    if (mon_q.col == VC3_COL_W'(VC3_COLS - 1)) begin
      nxt.next_col = '0;
      nxt.next_row = (mon_q.row == ROW_W'(ROWS - 1)) ? '0 : mon_q.row + 1'b1;
    end else begin
      nxt.next_col = mon_q.col + 1'b1;
      nxt.next_row = mon_q.row;
    end
    if (!cont) begin
      nxt.bip_run = 1'b0;
      nxt.bip_ok  = 1'b0;
    end

    // B3 over every byte from one J1 to the next
    if (mon_j1) begin
      nxt.bip_prev = cur.bip;
      nxt.bip_ok   = nxt.bip_run;
      nxt.bip_run  = 1'b1;
      nxt.bip      = mon_q.data;
    end else begin
      nxt.bip = cur.bip ^ mon_q.data;
    end
    if (poh_b3) b3_checked = nxt.bip_ok;

    // signal label and RDI, each taken after five equal frames
    if (poh_c2) begin
      nxt.c2_count = filter_count(mon_q.data == cur.c2_cand, cur.c2_count);
      nxt.c2_cand  = mon_q.data;
      if (nxt.c2_count == FILTER) begin
        nxt.c2       = mon_q.data;
        nxt.c2_valid = 1'b1;
      end
    end
    if (poh_g1) begin
      nxt.rdi_count = filter_count(mon_q.data[3] == cur.rdi_cand, cur.rdi_count);
      nxt.rdi_cand  = mon_q.data[3];
      if (nxt.rdi_count == FILTER) nxt.rdi = mon_q.data[3];
    end

    // J1 trace, compared byte by byte, a period ends on its last byte
    if (mon_j1) begin
      nxt.j1_idx = mon_idx;
      nxt.j1_cr  = mon_q.data == CR;
      nxt.j1_mis = (mon_idx == mon_last) ? 1'b0 : period_mis;
      if ((mon_idx == mon_last) && period_mis) begin
        nxt.tim_good = '0;
        if (cur.tim_bad == TIM_FRAMES) nxt.tim = 1'b1;
        else nxt.tim_bad = cur.tim_bad + 1'b1;
      end else if (mon_idx == mon_last) begin
        nxt.tim_bad = '0;
        if (cur.tim_good == TIM_FRAMES) nxt.tim = 1'b0;
        else nxt.tim_good = cur.tim_good + 1'b1;
      end
    end

    squelch_now = (nxt.tim && cfg_i.tim_en && cfg_i.ais_on_tim) ||
        (nxt.c2_valid && (nxt.c2 == C2_UNEQ) && cfg_i.ais_on_uneq);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < int'(TUG3S); t++) entry_q[t] <= '0;
    end else begin
      for (int t = 0; t < int'(TUG3S); t++) begin
        if (mon_q.valid && (mon_q.tug3 == tug3_t'(t))) begin
          entry_q[t] <= nxt;
        end
      end
    end
  end

  // output beat and counts
  count_t count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vc3_o   <= '0;
      count_q <= '0;
    end else begin
      vc3_o <= mon_q;
      vc3_o.valid <= mon_q.valid && !squelch_now;
      count_q <= '{
          valid: mon_q.valid && (poh_b3 || poh_g1),
          tug3: mon_q.tug3,
          b3: poh_b3 && b3_checked,
          b3_err: b3_checked ? b3_err : '0,
          rei: poh_g1,
          rei_val: poh_g1 ? rei : '0
      };
    end
  end

  assign cnt_valid_o   = count_q.valid;
  assign cnt_tug3_o    = count_q.tug3;
  assign cnt_b3_o      = count_q.b3;
  assign cnt_b3_err_o  = count_q.b3_err;
  assign cnt_rei_o     = count_q.rei;
  assign cnt_rei_val_o = count_q.rei_val;

  // B3 error sums over blocks of 128 transmit frames
  logic [TUG3S-1:0][7:0] block_sum;
  logic [TUG3S-1:0]      exc_q;
  logic [TUG3S-1:0]      deg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_sum <= '0;
      exc_q     <= '0;
      deg_q     <= '0;
    end else begin
      for (int t = 0; t < int'(TUG3S); t++) begin
        logic [8:0] sum;
        sum = {1'b0, block_sum[t]} + 9'(b3_err);
        if (mon_block) begin
          exc_q[t] <= (cfg_i.exc_thr != '0) && (block_sum[t] >= cfg_i.exc_thr);
          deg_q[t] <= (cfg_i.deg_thr != '0) && (block_sum[t] >= cfg_i.deg_thr);
          block_sum[t] <= '0;
        end else if (mon_q.valid && (mon_q.tug3 == tug3_t'(t)) && poh_b3 && b3_checked) begin
          block_sum[t] <= sum[8] ? 8'hFF : sum[7:0];
        end
      end
    end
  end

  // defect levels, TIM, UNEQ, PLM and RDI hidden under TU-AIS and TU-LOP
  defect_t [TUG3S-1:0] defect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      defect_q <= '0;
    end else begin
      for (int t = 0; t < int'(TUG3S); t++) begin
        logic shown;
        shown = !tu3_sts_i[t].ais && !tu3_sts_i[t].lop;
        defect_q[t] <= '{
            tim: shown && entry_q[t].tim && cfg_i.tim_en,
            uneq: shown && entry_q[t].c2_valid && (entry_q[t].c2 == C2_UNEQ),
            plm: shown && entry_q[t].c2_valid && label_mismatch(entry_q[t].c2),
            rdi: shown && entry_q[t].rdi,
            exc: exc_q[t],
            deg: deg_q[t],
            squelch:
            (
            entry_q[t].tim && cfg_i.tim_en && cfg_i.ais_on_tim
            ) || (
            entry_q[t].c2_valid && (entry_q[t].c2 == C2_UNEQ) && cfg_i.ais_on_uneq
            )
        };
      end
    end
  end

  always_comb begin
    for (int t = 0; t < int'(TUG3S); t++) begin
      tim_o[t]     = defect_q[t].tim;
      uneq_o[t]    = defect_q[t].uneq;
      plm_o[t]     = defect_q[t].plm;
      rdi_o[t]     = defect_q[t].rdi;
      exc_o[t]     = defect_q[t].exc;
      deg_o[t]     = defect_q[t].deg;
      squelch_o[t] = defect_q[t].squelch;
    end
  end

  // accepted label read port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c2_o       <= '0;
      c2_valid_o <= 1'b0;
    end else begin
      c2_o       <= entry_q[sts_addr_i].c2;
      c2_valid_o <= (int'(sts_addr_i) < int'(TUG3S)) && entry_q[sts_addr_i].c2_valid;
    end
  end

  // accepted traces of every VC-3
  logic [TUG3S-1:0] trace_hold;

  always_comb begin
    for (int t = 0; t < int'(TUG3S); t++) trace_hold[t] = tu3_sts_i[t].ais || tu3_sts_i[t].lop;
  end

  cpd_lo_vc3_j1 u_j1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .j1_len64_i  (j1_len64_i),
      .beat_valid_i(mon_q.valid),
      .beat_tug3_i (mon_q.tug3),
      .beat_cont_i (cont),
      .j1_i        (mon_j1),
      .j1_idx_i    (mon_idx),
      .j1_last_i   (mon_idx == mon_last),
      .j1_data_i   (mon_q.data),
      .hold_i      (trace_hold),
      .rd_tug3_i   (trace_sel_i),
      .rd_idx_i    (trace_idx_i),
      .rd_ready_o  (trace_ready_o),
      .rd_byte_o   (trace_byte_o),
      .rd_valid_o  (trace_valid_o),
      .rd_long_o   (trace_long_o),
      .rd_change_o (trace_change_o)
  );

`ifndef SYNTHESIS
  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    vc3_i.valid |-> (int'(vc3_i.tug3) < int'(TUG3S)));
  a_position_range :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    vc3_i.valid |-> (vc3_i.row < row_t'(ROWS)) && (vc3_i.col < VC3_COL_W'(VC3_COLS)));
  a_rei_range :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cnt_valid_o |-> cnt_rei_val_o <= REI_MAX);
  a_b3_range :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cnt_valid_o |-> cnt_b3_err_o <= 4'd8);
  // the trace index is read a cycle before the J1 of the same VC-3 is written back
  a_j1_apart :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    in_j1 && mon_j1 |-> in_q.tug3 != mon_q.tug3);
  a_no_beat_in_squelch :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    mon_q.valid && squelch_now |=> !vc3_o.valid);
`endif

endmodule
