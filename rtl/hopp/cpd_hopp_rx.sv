module cpd_hopp_rx
  import cpd_pkg::*;
#(
    parameter int unsigned AW = 6,
    parameter int unsigned RAM_AW = AW + $clog2(N),
    parameter int unsigned WORD_W = 10
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  cpd_rx_beat_t                    beat_i,
    input  logic                            fail_i,
    output logic         [     N-1:0]       ptr_inc_o,
    output logic         [     N-1:0]       ptr_dec_o,
    output logic         [     N-1:0]       ptr_ndf_o,
    output logic                            we_o,
    output logic         [RAM_AW-1:0]       waddr_o,
    output logic         [WORD_W-1:0]       wdata_o,
    output logic         [     N-1:0][AW:0] wptr_o,
    output logic         [     N-1:0]       ok_o,
    output logic         [     N-1:0]       conc_o
);

  localparam bit CONC_EN = (N >= 4);
  localparam au_ptr_t PTR_MAX = au_ptr_t'(782);
  localparam au_ptr_t CONC_VALUE = au_ptr_t'(10'h3FF);
  localparam au_ptr_t I_BITS = au_ptr_t'(10'h2AA);
  localparam au_ptr_t D_BITS = au_ptr_t'(10'h155);

  typedef logic [AW:0] wptr_t;

  typedef enum logic [1:0] {
    RX_NORM = 2'd0,
    RX_AIS  = 2'd1,
    RX_LOP  = 2'd2,
    RX_CONC = 2'd3
  } rx_state_e;

  typedef enum logic [2:0] {
    EV_NORM = 3'd0,
    EV_INC  = 3'd1,
    EV_DEC  = 3'd2,
    EV_NDF  = 3'd3,
    EV_NEW  = 3'd4,
    EV_AIS  = 3'd5,
    EV_CONC = 3'd6,
    EV_INV  = 3'd7
  } ev_e;

  typedef struct packed {
    rx_state_e  state;
    au_ptr_t    off;
    au_ptr_t    new_off;
    logic [1:0] new_cnt;
    logic [1:0] ais_cnt;
    logic [1:0] conc_cnt;
    logic [2:0] inv_cnt;
    logic       inc;
    logic       dec;
    logic       discard;
  } rx_slot_t;

  typedef struct packed {
    logic       valid;
    logic       fs;
    slot_t      slot;
    logic       h2;
    logic       h3;
    logic       pay;
    logic       stuff;
    au_ptr_t    unit;
    logic [1:0] phase;
    byte_t      data;
    ev_e        ev;
    au_ptr_t    value;
  } rx_stage_t;

  function automatic logic near(logic [3:0] bits, logic [3:0] pattern);
    logic [3:0] diff;
    diff = bits ^ pattern;
    return (3'(diff[0]) + 3'(diff[1]) + 3'(diff[2]) + 3'(diff[3])) <= 3'd1;
  endfunction

  function automatic logic majority(au_ptr_t bits);
    logic [2:0] count;
    count = '0;
    for (int i = 0; i < PTR_W; i++) count = count + 3'(bits[i]);
    return count >= 3'd3;
  endfunction

  function automatic slot_t lead_of(logic [N-1:0] conc, int unsigned s);
    slot_t group_base;
    group_base = slot_t'(s & 3);
    if ((s >= 4) && !conc[group_base]) return group_base;
    return '0;
  endfunction

  rx_slot_t           st_q          [N];
  byte_t              h1_q          [N];
  wptr_t              wr_q          [N];
  logic               lead_we_q     [N];
  logic      [AW-1:0] lead_addr_q   [N];
  logic               lead_j1_q     [N];
  logic               lead_discard_q[N];
  logic      [ N-1:0] ok_held_q;
  logic      [ N-1:0] conc_held_q;
  rx_stage_t          s1_q;

  // position decode
  logic               pos_h1;
  logic               pos_h2;
  logic               pos_h3;
  logic               pos_pay;
  logic               pos_stuff;
  au_ptr_t            pos_unit;
  logic      [   1:0] pos_phase;
  /* verilator lint_off UNUSEDSIGNAL */
  // the decoder is shared with the transmit side, which needs these
  logic               pos_soh;
  logic               pos_y;
  logic               pos_ones;
  logic               pos_last;
  // the scrambled copy of the byte has no use here
  byte_t              unused_scr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_scr = beat_i.scr;

  cpd_hopp_pos u_pos (
      .pos_i  (beat_i.pos),
      .soh_o  (pos_soh),
      .h1_o   (pos_h1),
      .y_o    (pos_y),
      .h2_o   (pos_h2),
      .ones_o (pos_ones),
      .h3_o   (pos_h3),
      .pay_o  (pos_pay),
      .stuff_o(pos_stuff),
      .last_o (pos_last),
      .unit_o (pos_unit),
      .phase_o(pos_phase)
  );

  // pointer classification against the active offset
  rx_state_e cur_state;
  au_ptr_t   cur_off;
  byte_t     h1_byte;
  au_ptr_t   value;
  au_ptr_t   flips;
  logic      ndf_on;
  logic      ndf_off;
  logic      in_range;
  logic      i_major;
  logic      d_major;
  ev_e       ev;

  always_comb begin
    cur_state = st_q[beat_i.pos.slot].state;
    cur_off = st_q[beat_i.pos.slot].off;
    h1_byte = h1_q[beat_i.pos.slot];
    value = {h1_byte[1:0], beat_i.data};
    flips = value ^ cur_off;
    ndf_on = near(h1_byte[7:4], NDF_ENABLE);
    ndf_off = near(h1_byte[7:4], NDF_NORMAL);
    in_range = value <= PTR_MAX;
    i_major = majority(flips & I_BITS);
    d_major = majority(flips & D_BITS);

    if ((h1_byte == 8'hFF) && (beat_i.data == 8'hFF)) begin
      ev = EV_AIS;
    end else if (ndf_off && (cur_state == RX_NORM) && (flips == '0)) begin
      ev = EV_NORM;
    end else if (ndf_off && (cur_state == RX_NORM) && i_major && !d_major) begin
      ev = EV_INC;
    end else if (ndf_off && (cur_state == RX_NORM) && d_major && !i_major) begin
      ev = EV_DEC;
    end else if (ndf_on && in_range) begin
      ev = EV_NDF;
    end else if (ndf_off && in_range) begin
      ev = EV_NEW;
    end else if (ndf_on && (value == CONC_VALUE)) begin
      ev = EV_CONC;
    end else begin
      ev = EV_INV;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q <= '0;
    end else begin
      s1_q.valid <= beat_i.valid;
      s1_q.fs <= beat_i.valid && beat_i.pos.fs;
      s1_q.slot <= beat_i.pos.slot;
      s1_q.h2 <= pos_h2;
      s1_q.h3 <= pos_h3;
      s1_q.pay <= pos_pay;
      s1_q.stuff <= pos_stuff;
      s1_q.unit <= pos_unit;
      s1_q.phase <= pos_phase;
      s1_q.data <= beat_i.data;
      s1_q.ev <= ev;
      s1_q.value <= value;
    end
  end

  // interpreter state machine, one slot per cycle
  rx_slot_t         st;
  rx_slot_t         nx;
  ev_e              ev_eff;
  logic             inv_hit;
  logic             run_end;
  logic             to_norm;
  logic             to_ais;
  logic             to_lop;
  logic             to_conc;
  logic             take_inc;
  logic             take_dec;
  logic             take_ndf;
  logic     [N-1:0] conc_now;
  logic     [N-1:0] ok_now;

  // a forming group delivers nothing, members and leader alike, until every member is in CONC
  logic     [N-1:0] showing;
  logic     [N-1:0] forming;
  logic     [N-1:0] leads_forming;

  always_comb begin
    for (int s = 0; s < int'(N); s++) begin
      showing[s] = (st_q[s].conc_cnt != '0) || (st_q[s].state == RX_CONC);
      forming[s] = (st_q[s].conc_cnt != '0) && (st_q[s].state != RX_CONC);
    end
    for (int s = 0; s < int'(N); s++) begin
      leads_forming[s] = 1'b0;
      for (int m = 1; m < int'(N); m++) begin
        if ((m != s) && forming[m] && (lead_of(showing, m) == slot_t'(s))) leads_forming[s] = 1'b1;
      end
      conc_now[s] = (st_q[s].state == RX_CONC) && !fail_i;
      ok_now[s]   = (st_q[s].state == RX_NORM) && !fail_i && !forming[s] && !leads_forming[s];
    end
  end

  always_comb begin
    st = st_q[s1_q.slot];
    nx = st;
    ev_eff = s1_q.ev;
    if ((ev_eff == EV_CONC) && (!CONC_EN || (s1_q.slot == '0))) ev_eff = EV_INV;
    inv_hit  = 1'b0;
    run_end  = 1'b0;
    to_norm  = 1'b0;
    to_ais   = 1'b0;
    to_lop   = 1'b0;
    to_conc  = 1'b0;
    take_inc = 1'b0;
    take_dec = 1'b0;
    take_ndf = 1'b0;

    if (s1_q.valid && s1_q.h2) begin
      nx.inc = 1'b0;
      nx.dec = 1'b0;

      // runs of equal events
      nx.ais_cnt = (ev_eff == EV_AIS) ? st.ais_cnt + ((st.ais_cnt != 2'd3) ? 2'd1 : 2'd0) : 2'd0;
      nx.conc_cnt = (ev_eff == EV_CONC) ? st.conc_cnt + ((st.conc_cnt != 2'd3) ? 2'd1 : 2'd0) : 2'd0;
      if (ev_eff == EV_NEW) begin
        if ((st.new_cnt != 2'd0) && (s1_q.value == st.new_off)) begin
          nx.new_cnt = st.new_cnt + ((st.new_cnt != 2'd3) ? 2'd1 : 2'd0);
        end else begin
          nx.new_off = s1_q.value;
          nx.new_cnt = 2'd1;
        end
      end else begin
        nx.new_cnt = 2'd0;
      end

      case (st.state)
        RX_NORM: begin
          // every frame without the active offset counts, so noise reaches LOP in eight frames
          inv_hit = (ev_eff != EV_NORM) && (ev_eff != EV_AIS);
          run_end = inv_hit && (st.inv_cnt == 3'd7) && (nx.new_cnt != 2'd3);
          if (!run_end) begin
            case (ev_eff)
              EV_INC: begin
                nx.off   = (st.off == PTR_MAX) ? '0 : st.off + 1'b1;
                nx.inc   = 1'b1;
                take_inc = 1'b1;
              end
              EV_DEC: begin
                nx.off   = (st.off == '0) ? PTR_MAX : st.off - 1'b1;
                nx.dec   = 1'b1;
                take_dec = 1'b1;
              end
              EV_NDF: begin
                nx.off   = s1_q.value;
                take_ndf = 1'b1;
              end
              EV_NEW: begin
                if (nx.new_cnt == 2'd3) nx.off = s1_q.value;
              end
              default: ;
            endcase
          end
          to_ais = (nx.ais_cnt == 2'd3);
        end
        RX_AIS: begin
          inv_hit = (ev_eff == EV_NEW) || (ev_eff == EV_INV);
          if (ev_eff == EV_NDF) begin
            nx.off   = s1_q.value;
            take_ndf = 1'b1;
            to_norm  = 1'b1;
          end else if ((ev_eff == EV_NEW) && (nx.new_cnt == 2'd3)) begin
            nx.off  = s1_q.value;
            to_norm = 1'b1;
          end
          to_conc = (nx.conc_cnt == 2'd3);
        end
        RX_LOP: begin
          if ((ev_eff == EV_NEW) && (nx.new_cnt == 2'd3)) begin
            nx.off  = s1_q.value;
            to_norm = 1'b1;
          end
          to_ais  = (nx.ais_cnt == 2'd3);
          to_conc = (nx.conc_cnt == 2'd3);
        end
        default: begin
          inv_hit = (ev_eff != EV_AIS) && (ev_eff != EV_CONC);
          to_ais  = (nx.ais_cnt == 2'd3);
        end
      endcase

      // eight counted frames in a row, a new pointer counts until it is taken
      nx.inv_cnt = inv_hit ? st.inv_cnt + 3'd1 : 3'd0;
      if (inv_hit && (st.inv_cnt == 3'd7) && !to_norm && !((st.state == RX_NORM) && (nx.new_cnt == 2'd3))) begin
        to_lop = 1'b1;
      end

      if (to_norm) begin
        nx.state = RX_NORM;
      end else if (to_ais) begin
        nx.state = RX_AIS;
      end else if (to_conc) begin
        nx.state = RX_CONC;
      end else if (to_lop) begin
        nx.state = RX_LOP;
      end
      if (nx.state != st.state) begin
        nx.ais_cnt  = '0;
        nx.conc_cnt = '0;
        nx.new_cnt  = '0;
        nx.inv_cnt  = '0;
      end

      // an NDF that ends AIS opens the run it may have to close
      if (to_norm && (ev_eff == EV_NDF)) nx.inv_cnt = 3'd1;

      // bytes ahead of a new J1 belong to no VC-4 that is delivered
      nx.discard = (nx.state == RX_NORM) && (nx.off != st.off) && !take_inc && !take_dec;
    end else if (s1_q.valid && s1_q.pay && (s1_q.unit == st.off) && (s1_q.phase == 2'd0)) begin
      nx.discard = 1'b0;
    end
  end

  // store write, members follow their leader's column
  slot_t          lead;
  logic           member;
  logic           own_we;
  logic           own_j1;
  logic           own_discard;
  logic           store_we;
  logic  [AW-1:0] store_addr;
  logic           store_j1;
  logic           store_discard;

  always_comb begin
    lead = lead_of(conc_now, int'(s1_q.slot));
    member = CONC_EN && (st.state == RX_CONC) && (s1_q.slot != '0);
    own_we = s1_q.valid && !fail_i && (st.state == RX_NORM) &&
        ((s1_q.pay && !(s1_q.stuff && st.inc)) || (s1_q.h3 && st.dec));
    own_j1 = (s1_q.unit == st.off) && (s1_q.phase == 2'd0);
    own_discard = st.discard && !own_j1;
    if (member) begin
      store_we      = s1_q.valid && !fail_i && lead_we_q[lead];
      store_addr    = lead_addr_q[lead];
      store_j1      = lead_j1_q[lead];
      store_discard = lead_discard_q[lead];
    end else begin
      store_we      = own_we;
      store_addr    = wr_q[s1_q.slot][AW-1:0];
      store_j1      = own_j1;
      store_discard = own_discard;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < int'(N); s++) begin
        st_q[s] <= '{state: RX_LOP, default: '0};
        h1_q[s] <= '0;
        wr_q[s] <= '0;
        lead_we_q[s] <= 1'b0;
        lead_addr_q[s] <= '0;
        lead_j1_q[s] <= 1'b0;
        lead_discard_q[s] <= 1'b0;
      end
      we_o <= 1'b0;
      waddr_o <= '0;
      wdata_o <= '0;
      ptr_inc_o <= '0;
      ptr_dec_o <= '0;
      ptr_ndf_o <= '0;
    end else begin
      ptr_inc_o <= '0;
      ptr_dec_o <= '0;
      ptr_ndf_o <= '0;

      if (beat_i.valid && pos_h1) h1_q[beat_i.pos.slot] <= beat_i.data;

      if (fail_i) begin
        for (int s = 0; s < int'(N); s++) begin
          st_q[s] <= '{state: RX_AIS, off: st_q[s].off, new_off: st_q[s].new_off, default: '0};
        end
      end else if (s1_q.valid) begin
        st_q[s1_q.slot] <= nx;
        ptr_inc_o[s1_q.slot] <= take_inc;
        ptr_dec_o[s1_q.slot] <= take_dec;
        ptr_ndf_o[s1_q.slot] <= take_ndf;
      end

      if (s1_q.valid) begin
        lead_we_q[s1_q.slot] <= own_we;
        lead_addr_q[s1_q.slot] <= wr_q[s1_q.slot][AW-1:0];
        lead_j1_q[s1_q.slot] <= own_j1;
        lead_discard_q[s1_q.slot] <= own_discard;
      end
      if (store_we) wr_q[s1_q.slot] <= wr_q[s1_q.slot] + 1'b1;

      we_o <= store_we;
      waddr_o <= RAM_AW'({s1_q.slot, store_addr});
      wdata_o <= {store_discard, store_j1, s1_q.data};
    end
  end

  // slot reports fall at once and rise only after a whole frame of writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ok_held_q <= '0;
      conc_held_q <= '0;
      ok_o <= '0;
      conc_o <= '0;
    end else begin
      for (int s = 0; s < int'(N); s++) begin
        if (!ok_now[s]) begin
          ok_held_q[s] <= 1'b0;
          ok_o[s] <= 1'b0;
        end else if (s1_q.fs) begin
          ok_held_q[s] <= 1'b1;
          ok_o[s] <= ok_held_q[s];
        end
        if (!conc_now[s]) begin
          conc_held_q[s] <= 1'b0;
          conc_o[s] <= 1'b0;
        end else if (s1_q.fs) begin
          conc_held_q[s] <= 1'b1;
          conc_o[s] <= conc_held_q[s];
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < int'(N); s++) wptr_o[s] = wr_q[s];
  end

`ifndef SYNTHESIS
  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ptr_inc_o | ptr_dec_o | ptr_ndf_o));
  a_no_write_in_fail :
  assert property (@(posedge clk) disable iff (!rst_n) fail_i |=> !we_o);
  a_member_has_leader :
  assert property (@(posedge clk) disable iff (!rst_n) !conc_now[0]);
  a_discard_not_j1 :
  assert property (@(posedge clk) disable iff (!rst_n) we_o |-> !(wdata_o[WORD_W-1] && wdata_o[WORD_W-2]));
`endif

endmodule
