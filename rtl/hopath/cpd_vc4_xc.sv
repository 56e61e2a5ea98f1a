module cpd_vc4_xc
  import cpd_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  cpd_xc_map_t  [N-1:0] cfg_tx_i,
    input  cpd_xc_map_t  [N-1:0] cfg_a_i,
    input  cpd_xc_map_t  [N-1:0] cfg_b_i,
    input  cpd_cfg_msp_t         cfg_msp_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the position of the timing is needed here
    input  cpd_tx_time_t         tm_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cpd_tx_beat_t         west_i,
    input  cpd_tx_beat_t         east_i,
    input  cpd_tx_beat_t         add_i,
    input  logic         [  1:0] sf_i,
    input  logic         [  1:0] sd_i,
    input  logic         [N-1:0] break_4c_i  [3],
    input  logic         [N-1:0] break_16c_i [3],
    output cpd_tx_beat_t         tx_o,
    output cpd_tx_beat_t         a_o,
    output cpd_tx_beat_t         b_o,
    output cpd_xc_from_t         a_from_o,
    output cpd_xc_from_t         b_from_o,
    output logic                 msp_east_o,
    output logic                 msp_switch_o
);

  localparam int unsigned INPUTS = 3;
  localparam int unsigned OUTPUTS = 3;
  localparam int unsigned OUT_TX = 0;
  localparam int unsigned GROUP_W = 9;
  localparam logic [PTR_W-1:0] UNEQ_PTR = PTR_W'(ADD_AU4_PTR);
  localparam logic [1:0] SS_AU4 = 2'b10;

  typedef enum logic [1:0] {
    IN_WEST = 2'd0,
    IN_EAST = 2'd1,
    IN_ADD  = 2'd2,
    IN_UNEQ = 2'd3
  } xc_in_e;

  typedef struct packed {
    xc_in_e in;
    slot_t  slot;
  } xc_src_t;

  // a buffered byte is a beat without its position, which sits in the top bits of the beat
  typedef struct packed {
    logic      soh;
    logic      hptr;
    logic      pl;
    logic      j1;
    byte_t     data;
    cpd_side_t side;
  } xc_byte_t;

  localparam int unsigned BYTE_BITS = $bits(xc_byte_t);

  typedef struct packed {
    cpd_pos_t           pos;
    logic               bank;
    logic [GROUP_W-1:0] group;
  } xc_rd_t;

  function automatic xc_src_t resolve(cpd_xc_map_t m, logic east);
    xc_src_t r;
    r.slot = m.slot;
    unique case (m.src)
      XC_WEST: r.in = IN_WEST;
      XC_EAST: r.in = IN_EAST;
      XC_ADD:  r.in = IN_ADD;
      XC_MSP:  r.in = east ? IN_EAST : IN_WEST;
      default: r.in = IN_UNEQ;
    endcase
    if (int'(m.slot) >= int'(N)) r.in = IN_UNEQ;
    if (r.in == IN_UNEQ) r.slot = '0;
    return r;
  endfunction

  // column-group ping-pong buffers
  xc_byte_t                   buffer   [ INPUTS] [2] [N];
  logic                       wbank_q;
  logic                       wbank;
  logic         [GROUP_W-1:0] group_q;
  logic         [GROUP_W-1:0] group;
  xc_rd_t                     wr_side;
  xc_rd_t                     rd;

  // source tables, applied at the frame start of the read side
  xc_src_t                    src      [OUTPUTS] [N];
  xc_src_t                    src_next [OUTPUTS] [N];
  logic                       renew    [OUTPUTS] [N];
  logic                       live;
  logic                       first;

  // stage 1
  cpd_pos_t                   r1_pos;
  logic         [GROUP_W-1:0] r1_group;
  xc_byte_t                   r1_byte  [OUTPUTS];
  logic                       r1_uneq  [OUTPUTS];
  logic                       r1_renew [OUTPUTS];
  cpd_xc_from_t               r1_from  [OUTPUTS];
  xc_byte_t                   r1_soh;
  logic                       r1_live;

  cpd_tx_beat_t               out_next [OUTPUTS];
  cpd_tx_beat_t               out_q    [OUTPUTS];
  cpd_xc_from_t               from_q   [OUTPUTS];

  // MSP selector
  cpd_msp_sel u_msp (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg_i   (cfg_msp_i),
      .fs_i    (tm_i.pos.fs),
      .sf_i    (sf_i),
      .sd_i    (sd_i),
      .east_o  (msp_east_o),
      .switch_o(msp_switch_o)
  );

  // write side, bank flips after each column group
  assign wbank = tm_i.pos.fs ? 1'b0 : wbank_q;
  assign group = (tm_i.pos.col == '0) ? '0 : group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbank_q <= 1'b0;
      group_q <= '0;
    end else begin
      wbank_q <= wbank ^ (tm_i.pos.slot == slot_t'(N - 1));
      group_q <= group + GROUP_W'(tm_i.pos.slot == slot_t'(N - 1));
    end
  end

  always_ff @(posedge clk) begin
    buffer[IN_WEST][wbank][tm_i.pos.slot] <= xc_byte_t'(west_i[BYTE_BITS-1:0]);
    buffer[IN_EAST][wbank][tm_i.pos.slot] <= xc_byte_t'(east_i[BYTE_BITS-1:0]);
    buffer[IN_ADD][wbank][tm_i.pos.slot]  <= xc_byte_t'(add_i[BYTE_BITS-1:0]);
  end

  // read side runs N cycles behind
  assign wr_side.pos   = tm_i.pos;
  assign wr_side.bank  = wbank;
  assign wr_side.group = group;

  cpd_pipe #(
      .T    (xc_rd_t),
      .DEPTH(N)
  ) u_rd (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (wr_side),
      .q_o  (rd)
  );

  always_comb begin
    for (int s = 0; s < int'(N); s++) begin
      src_next[0][s] = resolve(cfg_tx_i[s], msp_east_o);
      src_next[1][s] = resolve(cfg_a_i[s], msp_east_o);
      src_next[2][s] = resolve(cfg_b_i[s], msp_east_o);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live  <= 1'b0;
      first <= 1'b1;
      for (int o = 0; o < int'(OUTPUTS); o++) begin
        for (int s = 0; s < int'(N); s++) begin
          src[o][s]   <= '{in: IN_UNEQ, slot: '0};
          renew[o][s] <= 1'b0;
        end
      end
    end else if (rd.pos.fs) begin
      live  <= 1'b1;
      first <= 1'b0;
      for (int o = 0; o < int'(OUTPUTS); o++) begin
        for (int s = 0; s < int'(N); s++) begin
          src[o][s]   <= src_next[o][s];
          renew[o][s] <= first || (src_next[o][s] != src[o][s]);
        end
      end
    end
  end

  // read the source byte of every output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_pos   <= '0;
      r1_group <= '0;
      r1_soh   <= '0;
      r1_live  <= 1'b0;
      for (int o = 0; o < int'(OUTPUTS); o++) begin
        r1_byte[o]  <= '0;
        r1_uneq[o]  <= 1'b0;
        r1_renew[o] <= 1'b0;
        r1_from[o]  <= '0;
      end
    end else begin
      r1_pos   <= rd.pos;
      r1_group <= rd.group;
      r1_soh   <= buffer[IN_ADD][rd.bank][rd.pos.slot];
      r1_live  <= live || rd.pos.fs;
      for (int o = 0; o < int'(OUTPUTS); o++) begin
        xc_src_t e;
        e = rd.pos.fs ? src_next[o][rd.pos.slot] : src[o][rd.pos.slot];
        r1_byte[o] <= buffer[(e.in==IN_UNEQ)?IN_ADD : e.in][rd.bank][e.slot];
        r1_uneq[o] <= (e.in == IN_UNEQ);
        r1_from[o] <= '{
            line: (e.in == IN_WEST) || (e.in == IN_EAST),
            east: (e.in == IN_EAST),
            slot: e.slot
        };
        r1_renew[o] <= rd.pos.fs ? (first || src_next[o][rd.pos.slot] != src[o][rd.pos.slot])
                                 : renew[o][rd.pos.slot];
      end
    end
  end

  // section overhead from the add input, unequipped slots made here, NDF after a change
  always_comb begin
    logic               soh_pos;
    logic [        3:0] ndf;
    logic [GROUP_W-1:0] vc4_col;
    soh_pos = (r1_pos.row != ROW_W'(3)) && (r1_group < GROUP_W'(9));
    vc4_col = r1_group - GROUP_W'(9);
    for (int o = 0; o < int'(OUTPUTS); o++) begin
      ndf = (o == int'(OUT_TX) && r1_renew[o]) ? NDF_ENABLE : NDF_NORMAL;
      out_next[o] = '0;
      out_next[o].pos = r1_pos;
      if (r1_live && soh_pos) begin
        out_next[o].soh  = r1_soh.soh;
        out_next[o].hptr = r1_soh.hptr;
        out_next[o].pl   = r1_soh.pl;
        out_next[o].j1   = r1_soh.j1;
        out_next[o].data = r1_soh.data;
        out_next[o].side = r1_soh.side;
      end else if (r1_live && r1_uneq[o]) begin
        out_next[o].side.renew   = r1_renew[o];
        out_next[o].side.squelch = 1'b1;
        if (r1_group < GROUP_W'(9)) begin
          out_next[o].hptr = 1'b1;
          if (r1_group == GROUP_W'(0)) out_next[o].data = {ndf, SS_AU4, UNEQ_PTR[9:8]};
          else if (r1_group < GROUP_W'(3)) out_next[o].data = H1_FIXED_Y;
          else if (r1_group == GROUP_W'(3)) out_next[o].data = UNEQ_PTR[7:0];
          else if (r1_group < GROUP_W'(6)) out_next[o].data = H2_FIXED_ONES;
        end else begin
          out_next[o].pl           = 1'b1;
          out_next[o].j1           = (r1_pos.row == '0) && (vc4_col == '0);
          out_next[o].side.vc4_col = vc4_col_t'(vc4_col);
          out_next[o].side.vc4_row = r1_pos.row;
        end
      end else if (r1_live) begin
        out_next[o].soh        = r1_byte[o].soh;
        out_next[o].hptr       = r1_byte[o].hptr;
        out_next[o].pl         = r1_byte[o].pl;
        out_next[o].j1         = r1_byte[o].j1;
        out_next[o].data       = r1_byte[o].data;
        out_next[o].side       = r1_byte[o].side;
        out_next[o].side.renew = r1_renew[o];
        // a new source starts with NDF unless the slot carries AIS or a concatenation indication
        if (o == int'(OUT_TX) && r1_renew[o] && r1_byte[o].hptr && r1_group == GROUP_W'(0) &&
            r1_byte[o].data != 8'hFF &&
            !(r1_byte[o].data[7:4] == NDF_ENABLE && r1_byte[o].data[1:0] == 2'b11)) begin
          out_next[o].data[7:4] = NDF_ENABLE;
        end
        // a byte of a concatenated group that this map breaks up
        if ((r1_byte[o].side.group == GROUP_4C && break_4c_i[o][r1_pos.slot]) ||
            (r1_byte[o].side.group == GROUP_16C && break_16c_i[o][r1_pos.slot])) begin
          out_next[o].pl = 1'b0;
          out_next[o].j1 = 1'b0;
          out_next[o].data = 8'hFF;
          out_next[o].side = '0;
          out_next[o].side.au_ais = 1'b1;
          out_next[o].side.renew = r1_renew[o];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int o = 0; o < int'(OUTPUTS); o++) begin
        out_q[o]  <= '0;
        from_q[o] <= '0;
      end
    end else begin
      for (int o = 0; o < int'(OUTPUTS); o++) begin
        out_q[o]  <= out_next[o];
        from_q[o] <= r1_from[o];
      end
    end
  end

  assign tx_o = out_q[0];
  assign a_o = out_q[1];
  assign b_o = out_q[2];
  assign a_from_o = from_q[1];
  assign b_from_o = from_q[2];

`ifndef SYNTHESIS
  // the position check starts once the pipeline holds only post-reset beats
  int unsigned since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
    end else if (since_reset < XC_LAT) begin
      since_reset <= since_reset + 1;
    end
  end

  /* verilator lint_off TICKCOUNT */
  // a simulation-only delay line of XC_LAT positions
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset == XC_LAT |-> tx_o.pos == $past(
      tm_i.pos, XC_LAT
  ));
  /* verilator lint_on TICKCOUNT */
  a_inputs_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    west_i.pos == tm_i.pos && east_i.pos == tm_i.pos && add_i.pos == tm_i.pos);
  a_copies_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) a_o.pos == tx_o.pos && b_o.pos == tx_o.pos);
  // the read side always drains the bank that is not being filled
  a_banks_apart :
  assert property (@(posedge clk) disable iff (!rst_n) live |-> rd.bank != wbank);
`endif

endmodule
