module cpd_hopp_tx
  import cpd_pkg::*;
#(
    parameter int unsigned AW = 6,
    parameter int unsigned RAM_AW = AW + $clog2(N),
    parameter int unsigned WORD_W = 10
) (
    input  logic                            clk,
    input  logic                            rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the position of the timing is used
    input  cpd_tx_time_t                    tm_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            line_fail_i,
    input  logic         [     N-1:0][AW:0] wptr_i,
    input  logic         [     N-1:0]       ok_i,
    input  logic         [     N-1:0]       conc_i,
    output logic                            re_o,
    output logic         [RAM_AW-1:0]       raddr_o,
    input  logic         [WORD_W-1:0]       rdata_i,
    output cpd_tx_beat_t                    beat_o,
    output logic         [     N-1:0]       slip_o
);

  localparam bit CONC_EN = (N >= 4);
  localparam int unsigned AUGS = 4;
  localparam int unsigned STAGES = 4;
  localparam au_ptr_t PTR_MAX = au_ptr_t'(782);
  localparam au_ptr_t I_BITS = au_ptr_t'(10'h2AA);
  localparam au_ptr_t D_BITS = au_ptr_t'(10'h155);

  // store fill limits, in bytes of one slot
  localparam int unsigned DEPTH = 1 << AW;
  localparam int unsigned CENTRE = DEPTH / 2;
  localparam int unsigned FILL_SLACK = 8;
  localparam int unsigned UNDER = 1;
  localparam int unsigned OVER = DEPTH - 5;
  localparam int unsigned SLIP_LOW = CENTRE - 16;
  localparam int unsigned SLIP_HIGH = CENTRE + 16;
  localparam int unsigned JUST_LOW = CENTRE - 3;
  localparam int unsigned JUST_HIGH = CENTRE + 3;
  localparam int unsigned SLIP_UNITS = 10;
  localparam int unsigned SLIP_BYTES = 3 * SLIP_UNITS;

  typedef logic [AW:0] wptr_t;

  typedef enum logic [1:0] {
    TX_AIS  = 2'd0,
    TX_FILL = 2'd1,
    TX_HUNT = 2'd2,
    TX_NORM = 2'd3
  } tx_mode_e;

  typedef struct packed {
    tx_mode_e   mode;
    wptr_t      rd;
    au_ptr_t    ptr;
    au_ptr_t    hdr;
    logic       hdr_ndf;
    logic       live;
    logic       inc;
    logic       dec;
    logic       ndf;
    logic [1:0] quiet;
  } tx_slot_t;

  typedef struct packed {
    logic  discard;
    logic  j1;
    byte_t data;
  } word_t;

  typedef struct packed {
    logic    ais;
    logic    pl;
    au_ptr_t ptr;
  } act_t;

  typedef struct packed {
    cpd_pos_t   pos;
    logic       soh;
    logic       h1;
    logic       y;
    logic       h2;
    logic       ones;
    logic       h3;
    logic       pay;
    logic       stuff;
    logic       last;
    au_ptr_t    unit;
    logic [1:0] phase;
  } stage1_t;

  typedef struct packed {
    cpd_pos_t   pos;
    logic       soh;
    logic       hptr;
    logic       pl;
    logic       ais;
    byte_t      data;
    au_ptr_t    unit;
    logic [1:0] phase;
    au_ptr_t    ptr;
    cpd_group_e group;
  } stage2_t;

  typedef struct packed {
    cpd_pos_t   pos;
    logic       soh;
    logic       hptr;
    logic       pl;
    logic       ais;
    byte_t      data;
    au_ptr_t    span;
    logic [1:0] phase;
    cpd_group_e group;
  } stage3_t;

  function automatic slot_t lead_of(logic [N-1:0] conc, int unsigned s);
    slot_t group_base;
    group_base = slot_t'(s & (AUGS - 1));
    if ((s >= AUGS) && !conc[group_base]) return group_base;
    return '0;
  endfunction

  function automatic au_ptr_t ptr_add(au_ptr_t p, au_ptr_t step);
    logic [PTR_W:0] sum;
    sum = {1'b0, p} + {1'b0, step};
    return (sum > (PTR_W + 1)'(PTR_MAX)) ? au_ptr_t'(sum - (PTR_W + 1)'(783)) : au_ptr_t'(sum);
  endfunction

  function automatic au_ptr_t ptr_sub(au_ptr_t p, au_ptr_t step);
    return (p < step) ? au_ptr_t'(p + au_ptr_t'(783) - step) : au_ptr_t'(p - step);
  endfunction

  // stage 1, position decode
  stage1_t s1_q;
  stage1_t s1_d;

  cpd_hopp_pos u_pos (
      .pos_i  (tm_i.pos),
      .soh_o  (s1_d.soh),
      .h1_o   (s1_d.h1),
      .y_o    (s1_d.y),
      .h2_o   (s1_d.h2),
      .ones_o (s1_d.ones),
      .h3_o   (s1_d.h3),
      .pay_o  (s1_d.pay),
      .stuff_o(s1_d.stuff),
      .last_o (s1_d.last),
      .unit_o (s1_d.unit),
      .phase_o(s1_d.phase)
  );

  assign s1_d.pos = tm_i.pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q <= '0;
    end else begin
      s1_q <= s1_d;
    end
  end

  // per-slot state
  tx_slot_t         st_q     [N];
  act_t             act_q    [N];
  logic     [N-1:0] grp_q;
  logic     [N-1:0] rehunt_q;

  // group membership changes only at a column boundary
  logic     [N-1:0] grp_now;
  logic     [N-1:0] regroup;

  always_comb begin
    grp_now = grp_q;
    regroup = '0;
    if (CONC_EN && (s1_q.pos.slot == '0)) begin
      grp_now = conc_i;
      grp_now[0] = 1'b0;
      for (int s = 1; s < int'(N); s++) begin
        if (grp_now[s] != grp_q[s]) begin
          regroup[lead_of(grp_now, s)] = 1'b1;
          regroup[lead_of(grp_q, s)]   = 1'b1;
        end
      end
    end
    if (!CONC_EN) grp_now = '0;
  end

  // group label of every slot, leader included
  cpd_group_e group_of[N];

  always_comb begin
    logic spans;
    spans = 1'b0;
    for (int m = 1; m < int'(N) && m < int'(AUGS); m++) spans = spans || grp_now[m];
    for (int j = 0; j < int'(N); j++) begin
      logic  leads;
      slot_t head;
      leads = 1'b0;
      for (int m = 1; m < int'(N); m++) begin
        if ((m != j) && grp_now[m] && (lead_of(grp_now, m) == slot_t'(j))) leads = 1'b1;
      end
      head = grp_now[j] ? lead_of(grp_now, j) : slot_t'(j);
      if (!CONC_EN || !(grp_now[j] || leads)) begin
        group_of[j] = GROUP_NONE;
      end else if (spans && (head == '0)) begin
        group_of[j] = GROUP_16C;
      end else begin
        group_of[j] = GROUP_4C;
      end
    end
  end

  // stage 2, one slot per cycle
  slot_t             s;
  tx_slot_t          st;
  tx_slot_t          nx;
  word_t             head;
  wptr_t             wr;
  wptr_t             fill0;
  wptr_t             fill1;
  wptr_t             rd1;
  logic              ok;
  logic              grouped;
  slot_t             lead;
  act_t              act;
  logic              vc_pos;
  logic              label_zero;
  logic              consume;
  logic              emit;
  logic              adopt;
  logic              slip;
  logic              ais_out;
  logic              pl_out;
  au_ptr_t           label_ptr;
  byte_t             data_out;
  logic     [AW-1:0] read_ptr;

  if (N == 1) begin : g_head_direct
    // the next visit of the only slot is the next cycle, so the RAM output is the head
    assign head = word_t'(rdata_i);
  end else begin : g_head_reg
    word_t head_q      [N];
    slot_t read_slot_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int i = 0; i < int'(N); i++) head_q[i] <= '0;
        read_slot_q <= '0;
      end else begin
        read_slot_q <= s1_q.pos.slot;
        head_q[read_slot_q] <= word_t'(rdata_i);
      end
    end

    assign head = head_q[s1_q.pos.slot];
  end

  always_comb begin
    s = s1_q.pos.slot;
    st = st_q[s];
    nx = st;
    wr = wptr_i[s];
    ok = ok_i[s] && !line_fail_i && !rehunt_q[s] && !regroup[s];
    grouped = CONC_EN && grp_now[s];
    lead = lead_of(grp_now, int'(s));
    act = act_q[lead];
    fill0 = wr - st.rd;
    vc_pos = (s1_q.pay && !(s1_q.stuff && st.inc)) || (s1_q.h3 && st.dec);
    label_zero = (s1_q.unit == st.ptr) && (s1_q.phase == 2'd0);
    consume = 1'b0;
    emit = 1'b0;
    adopt = 1'b0;
    slip = 1'b0;
    label_ptr = st.ptr;
    rd1 = st.rd;
    fill1 = fill0;

    // read, realign or wait
    case (st.mode)
      TX_FILL: begin
        if (fill0 >= wptr_t'(CENTRE)) begin
          if (fill0 > wptr_t'(CENTRE + FILL_SLACK)) begin
            nx.rd = wr - wptr_t'(CENTRE);
          end else begin
            nx.mode = TX_HUNT;
          end
        end
      end
      TX_HUNT: begin
        if (s1_q.pay) begin
          if (!head.j1) begin
            consume = 1'b1;
          end else if (s1_q.phase == 2'd0) begin
            consume = 1'b1;
            adopt   = 1'b1;
          end
        end
      end
      TX_NORM: begin
        if (vc_pos) begin
          if (head.discard) begin
            consume = 1'b1;
          end else if (head.j1 && !label_zero) begin
            if (s1_q.pay && (s1_q.phase == 2'd0)) begin
              consume = 1'b1;
              adopt   = 1'b1;
            end
          end else begin
            consume = 1'b1;
            emit = 1'b1;
          end
        end
      end
      default: begin
        nx.rd = wr;
        if (ok) nx.mode = TX_FILL;
      end
    endcase

    // a J1 away from the pointer becomes the new pointer
    if (adopt) begin
      nx.mode = TX_NORM;
      nx.ptr = s1_q.unit;
      nx.ndf = 1'b1;
      label_ptr = s1_q.unit;
      emit = 1'b1;
    end

    // a store about to overrun is realigned at once
    if ((st.mode == TX_HUNT) || (st.mode == TX_NORM)) begin
      rd1   = st.rd + wptr_t'(consume);
      fill1 = fill0 - wptr_t'(consume);
      if ((fill1 > wptr_t'(DEPTH)) || (fill1 <= wptr_t'(UNDER)) || (fill1 >= wptr_t'(OVER))) begin
        rd1 = wr - wptr_t'(CENTRE);
        slip = (nx.mode == TX_NORM);
        nx.mode = TX_HUNT;
      end
      nx.rd = rd1;
    end

    // pointer decision once per frame, before H1, where no J1 can be adopted
    if (s1_q.last) begin
      nx.inc = 1'b0;
      nx.dec = 1'b0;
      if (nx.mode != TX_NORM) begin
        nx.quiet = '0;
      end else if ((fill1 >= wptr_t'(SLIP_HIGH)) || (fill1 <= wptr_t'(SLIP_LOW))) begin
        // the slip lands on the window boundary, so the NDF below describes every byte after it
        if (fill1 >= wptr_t'(SLIP_HIGH)) begin
          nx.rd  = rd1 + wptr_t'(SLIP_BYTES);
          nx.ptr = ptr_sub(st.ptr, au_ptr_t'(SLIP_UNITS));
        end else begin
          nx.rd  = rd1 - wptr_t'(SLIP_BYTES);
          nx.ptr = ptr_add(st.ptr, au_ptr_t'(SLIP_UNITS));
        end
        slip = 1'b1;
        nx.hdr = nx.ptr;
        nx.hdr_ndf = 1'b1;
        nx.ndf = 1'b0;
        nx.quiet = '0;
      end else if (nx.ndf) begin
        nx.hdr = nx.ptr;
        nx.hdr_ndf = 1'b1;
        nx.ndf = 1'b0;
        nx.quiet = '0;
      end else if ((st.quiet == 2'd3) && (fill1 < wptr_t'(JUST_LOW))) begin
        nx.hdr = st.ptr ^ I_BITS;
        nx.hdr_ndf = 1'b0;
        nx.inc = 1'b1;
        nx.ptr = ptr_add(st.ptr, au_ptr_t'(1));
        nx.quiet = '0;
      end else if ((st.quiet == 2'd3) && (fill1 > wptr_t'(JUST_HIGH))) begin
        nx.hdr = st.ptr ^ D_BITS;
        nx.hdr_ndf = 1'b0;
        nx.dec = 1'b1;
        nx.ptr = ptr_sub(st.ptr, au_ptr_t'(1));
        nx.quiet = '0;
      end else begin
        nx.hdr = nx.ptr;
        nx.hdr_ndf = 1'b0;
        nx.quiet = st.quiet + ((st.quiet != 2'd3) ? 2'd1 : 2'd0);
      end
      nx.live = (nx.mode == TX_NORM);
    end

    // defects and regrouping restart the slot
    if (!ok) begin
      nx.mode = TX_AIS;
      nx.rd = wr;
      nx.inc = 1'b0;
      nx.dec = 1'b0;
      nx.ndf = 1'b0;
      consume = 1'b0;
      emit = 1'b0;
      slip = 1'b0;
    end
    if (nx.mode != TX_NORM) nx.live = 1'b0;

    ais_out  = !ok || !st.live;
    pl_out   = emit && !ais_out;
    read_ptr = nx.rd[AW-1:0];

    // members repeat their leader's decision on their own bytes
    if (grouped) begin
      nx = st;
      nx.mode = TX_AIS;
      nx.rd = wr;
      nx.live = 1'b0;
      nx.inc = 1'b0;
      nx.dec = 1'b0;
      nx.ndf = 1'b0;
      slip = 1'b0;
      ais_out = act.ais;
      pl_out = act.pl && !act.ais;
      label_ptr = act.ptr;
      read_ptr = st_q[lead].rd[AW-1:0];
    end

    if (s1_q.soh) begin
      data_out = 8'h00;
    end else if (ais_out) begin
      data_out = 8'hFF;
    end else if (s1_q.h1) begin
      data_out = grouped ? H1_CONCAT : {st.hdr_ndf ? NDF_ENABLE : NDF_NORMAL, 2'b10, st.hdr[9:8]};
    end else if (s1_q.h2) begin
      data_out = grouped ? H2_CONCAT : st.hdr[7:0];
    end else if (s1_q.y) begin
      data_out = H1_FIXED_Y;
    end else if (s1_q.ones) begin
      data_out = H2_FIXED_ONES;
    end else begin
      data_out = pl_out ? head.data : FIXED_STUFF;
    end
  end

  assign re_o = 1'b1;
  assign raddr_o = RAM_AW'({s, read_ptr});

  stage2_t s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < int'(N); i++) begin
        st_q[i]  <= '{mode: TX_AIS, default: '0};
        act_q[i] <= '{ais: 1'b1, default: '0};
      end
      grp_q <= '0;
      rehunt_q <= '0;
      slip_o <= '0;
      s2_q <= '0;
    end else begin
      st_q[s] <= nx;
      if (!grouped) act_q[s] <= '{ais: ais_out, pl: pl_out, ptr: label_ptr};
      grp_q <= grp_now;
      rehunt_q <= (rehunt_q | regroup) & ~(N'(1) << s);
      slip_o <= N'(slip) << s;

      s2_q.pos <= s1_q.pos;
      s2_q.soh <= s1_q.soh;
      s2_q.hptr <= s1_q.h1 || s1_q.y || s1_q.h2 || s1_q.ones || s1_q.h3;
      s2_q.pl <= pl_out;
      s2_q.ais <= ais_out;
      s2_q.data <= data_out;
      s2_q.unit <= s1_q.unit;
      s2_q.phase <= s1_q.phase;
      s2_q.ptr <= label_ptr;
      s2_q.group <= s1_q.soh ? GROUP_NONE : group_of[s];
    end
  end

  // stage 3, distance from J1 in three-byte units
  stage3_t s3_q;
  au_ptr_t span;

  always_comb begin
    span = ptr_sub(s2_q.unit, s2_q.ptr);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_q <= '0;
    end else begin
      s3_q.pos <= s2_q.pos;
      s3_q.soh <= s2_q.soh;
      s3_q.hptr <= s2_q.hptr;
      s3_q.pl <= s2_q.pl;
      s3_q.ais <= s2_q.ais;
      s3_q.data <= s2_q.data;
      s3_q.span <= span;
      s3_q.phase <= s2_q.phase;
      s3_q.group <= s2_q.group;
    end
  end

  // stage 4, VC-4 row and column labels
  row_t         label_row;
  au_ptr_t      row_start;
  vc4_col_t     label_col;
  cpd_tx_beat_t s4_d;
  cpd_tx_beat_t s4_q;

  always_comb begin
    label_row = '0;
    row_start = '0;
    for (int r = 1; r < int'(ROWS); r++) begin
      if (s3_q.span >= au_ptr_t'(87 * r)) begin
        label_row = row_t'(r);
        row_start = au_ptr_t'(87 * r);
      end
    end
    label_col = vc4_col_t'(s3_q.span - row_start) * vc4_col_t'(3) + vc4_col_t'(s3_q.phase);

    s4_d = '0;
    s4_d.pos = s3_q.pos;
    s4_d.soh = s3_q.soh;
    s4_d.hptr = s3_q.hptr;
    s4_d.pl = s3_q.pl;
    s4_d.j1 = s3_q.pl && (s3_q.span == '0) && (s3_q.phase == 2'd0);
    s4_d.data = s3_q.data;
    s4_d.side.au_ais = s3_q.ais;
    s4_d.side.group = s3_q.group;
    if (s3_q.pl) begin
      s4_d.side.vc4_col = label_col;
      s4_d.side.vc4_row = label_row;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_q <= '0;
    end else begin
      s4_q <= s4_d;
    end
  end

  cpd_pipe #(
      .T    (cpd_tx_beat_t),
      .DEPTH(HOPP_TX_LAT - STAGES)
  ) u_out_pipe (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (s4_q),
      .q_o  (beat_o)
  );

`ifndef SYNTHESIS
  int unsigned         warm;
  cpd_pos_t            pos_hist    [HOPP_TX_LAT];
  slot_t               own_lead;
  logic        [N-1:0] crosses_aug;

  // AU-4-16c only with a member of slot 0 outside AUG-4 number 0
  always_comb begin
    own_lead = grouped ? lead : s;
    for (int m = 0; m < int'(N); m++) begin
      crosses_aug[m] = grp_now[m] && ((m % AUGS) != 0) && (lead_of(grp_now, m) == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm <= 0;
    end else begin
      if (warm < HOPP_TX_LAT) warm <= warm + 1;
      pos_hist[0] <= tm_i.pos;
      for (int i = 1; i < int'(HOPP_TX_LAT); i++) pos_hist[i] <= pos_hist[i-1];
    end
  end

  a_latency :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (warm == HOPP_TX_LAT) |-> (beat_o.pos == pos_hist[HOPP_TX_LAT-1])
  );
  a_ais_no_payload :
  assert property (@(posedge clk) disable iff (!rst_n) beat_o.side.au_ais |-> !beat_o.pl);
  a_read_behind_write :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (consume && !grouped) |-> ((fill0 != '0) && (fill0 <= wptr_t'(DEPTH)))
  );
  a_no_adopt_at_decision :
  assert property (@(posedge clk) disable iff (!rst_n) s1_q.last |-> !adopt);
  a_leader_not_member :
  assert property (@(posedge clk) disable iff (!rst_n) grouped |-> !grp_now[lead]);
  a_member_label_of_leader :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    grouped |-> (group_of[lead] != GROUP_NONE) && (group_of[s] == group_of[lead])
  );
  a_16c_label_across_augs :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (group_of[s] != GROUP_NONE) |->
      ((group_of[s] == GROUP_16C) == ((own_lead == '0) && (|crosses_aug)))
  );
  a_stage_fits :
  assert property (@(posedge clk) HOPP_TX_LAT >= STAGES);
`endif

endmodule
