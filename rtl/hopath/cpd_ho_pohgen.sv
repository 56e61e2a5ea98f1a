module cpd_ho_pohgen
  import cpd_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // the receive fields of the path settings belong to the monitors
    input  cpd_cfg_ho_t          cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cpd_xc_map_t  [N-1:0] cfg_xc_a_i,
    input  logic                 msp_east_i,
    input  cpd_ho_sts_t  [N-1:0] ho_sts_i     [2],
    input  logic                 cnt_valid_i  [2],
    input  cpd_ho_cnt_t  [N-1:0] cnt_i        [2],
    input  logic                 commit_i,
    output logic                 commit_busy_o,
    input  cpd_reg_req_t         reg_req_i,
    output cpd_reg_rsp_t         reg_rsp_o,
    output cpd_reg_req_t         exp_req_o    [2],
    input  cpd_reg_rsp_t         exp_rsp_i    [2],
    input  logic                 exp_busy_i   [2],
    input  cpd_tx_beat_t         beat_i,
    output cpd_tx_beat_t         beat_o
);

  localparam int unsigned TRACE_BYTES = 64;
  localparam int unsigned ENTRIES = N * TRACE_BYTES;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned PEND_W = 5;
  localparam logic [3:0] REI_MAX = 4'd8;
  localparam logic [PTR_W-1:0] ADD_PTR = PTR_W'(ADD_AU4_PTR);
  localparam logic [1:0] SS_AU4 = 2'b10;

  typedef struct packed {
    logic  valid;
    logic  line;
    slot_t slot;
  } rei_src_t;

  function automatic rei_src_t resolve(cpd_xc_map_t m, logic east);
    rei_src_t r;
    r.valid = 1'b1;
    r.line  = 1'b0;
    r.slot  = m.slot;
    unique case (m.src)
      XC_WEST: r.line = 1'b0;
      XC_EAST: r.line = 1'b1;
      XC_MSP:  r.line = east;
      default: r.valid = 1'b0;
    endcase
    if (int'(m.slot) >= int'(N)) r.valid = 1'b0;
    if (!r.valid) begin
      r.line = 1'b0;
      r.slot = '0;
    end
    return r;
  endfunction

  // trace position and frame phase
  logic         [        5:0]             trace_pos;
  logic         [        1:0]             own_mf;
  logic                                   ndf_first;
  logic                                   trace_rd;
  logic         [ENTRY_W-1:0]             trace_rd_entry;
  logic         [        7:0]             trace_byte;

  // pipeline
  cpd_tx_beat_t                           s1;
  cpd_tx_beat_t                           s2;
  cpd_tx_beat_t                           s2_next;

  // path parity
  logic         [      N-1:0][       7:0] bip_acc;
  logic         [      N-1:0][       7:0] bip_prev;

  // remote error indication
  cpd_ho_cnt_t  [      N-1:0]             cnt_hold       [2];
  logic         [        1:0]             cnt_tag        [2];
  rei_src_t     [      N-1:0]             rei_last;
  logic         [      N-1:0][       1:0] rei_tag;
  logic         [      N-1:0][PEND_W-1:0] rei_pending;

  // G1 of the current slot
  rei_src_t                               g1_src;
  logic                                   g1_same;
  logic         [ PEND_W-1:0]             g1_add;
  logic         [ PEND_W-1:0]             g1_total;
  logic         [        3:0]             g1_rei;
  logic                                   g1_rdi;
  /* verilator lint_off UNUSEDSIGNAL */
  // RDI follows server failure, TIM and UNEQ only
  cpd_ho_sts_t                            g1_sts;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   g1_byte;

  // host port
  logic                                   req_tx;
  logic                                   req_line;
  logic                                   req_fwd;
  logic                                   req_bad;
  logic                                   err_done;
  logic                                   err_gap;
  logic                                   tbl_ready;
  logic         [        7:0]             tbl_rdata;
  logic                                   tbl_busy;

  logic         [        5:0]             trace_mask;
  logic                                   poh;
  slot_t                                  s1_slot;

  assign trace_mask = cfg_i.j1_len64 ? 6'd63 : 6'd15;

  // trace read one cycle ahead of the J1 byte
  assign trace_rd = beat_i.pl && beat_i.j1;
  assign trace_rd_entry = ENTRY_W'(int'(beat_i.pos.slot) * TRACE_BYTES + int'(trace_pos));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_pos <= 6'd63;
      own_mf    <= 2'd3;
    end else if (beat_i.pos.fs) begin
      trace_pos <= (trace_pos + 1'b1) & trace_mask;
      own_mf    <= own_mf + 1'b1;
    end
  end

  cpd_ho_trace_tbl #(
      .ENTRIES(ENTRIES)
  ) u_trace (
      .clk(clk),
      .rst_n(rst_n),
      .fs_i(beat_i.pos.fs),
      .rd_en_i(trace_rd),
      .rd_entry_i(trace_rd_entry),
      .rd_data_o(trace_byte),
      .host_valid_i(reg_req_i.valid && req_tx && !req_bad),
      .host_write_i(reg_req_i.write),
      .host_entry_i(ENTRY_W'(int'(reg_req_i.index[9:6]) * TRACE_BYTES + int'(reg_req_i.index[5:0]))),
      .host_wdata_i(reg_req_i.wdata[7:0]),
      .host_ready_o(tbl_ready),
      .host_rdata_o(tbl_rdata),
      .commit_i(commit_i),
      .busy_o(tbl_busy)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1 <= '0;
    end else begin
      s1 <= beat_i;
    end
  end

  // counts from the monitors
  for (genvar l = 0; l < 2; l++) begin : g_cnt
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cnt_hold[l] <= '0;
        cnt_tag[l]  <= '0;
      end else if (cnt_valid_i[l]) begin
        cnt_hold[l] <= cnt_i[l];
        cnt_tag[l]  <= cnt_tag[l] + 1'b1;
      end
    end
  end

  // G1 for the add slot in stage 1
  assign s1_slot = s1.pos.slot;
  assign poh = s1.pl && (s1.side.vc4_col == '0);
  assign g1_byte = poh && (s1.side.vc4_row == ROW_W'(3));

  always_comb begin
    g1_src  = resolve(cfg_xc_a_i[s1_slot], msp_east_i);
    g1_same = (g1_src == rei_last[s1_slot]);
    g1_sts  = ho_sts_i[g1_src.line][g1_src.slot];
    g1_add  = '0;
    if (g1_src.valid && g1_same && (cnt_tag[g1_src.line] != rei_tag[s1_slot])) begin
      g1_add = PEND_W'(cnt_hold[g1_src.line][g1_src.slot].b3_err);
    end
    g1_total = g1_same ? rei_pending[s1_slot] + g1_add : '0;
    g1_rei   = (g1_total > PEND_W'(REI_MAX)) ? REI_MAX : g1_total[3:0];
    g1_rdi   = g1_src.valid && (g1_sts.ais || g1_sts.lop || g1_sts.uneq || g1_sts.tim);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rei_last    <= '0;
      rei_tag     <= '0;
      rei_pending <= '0;
    end else if (g1_byte) begin
      rei_last[s1_slot]    <= g1_src;
      rei_tag[s1_slot]     <= cnt_tag[g1_src.line];
      rei_pending[s1_slot] <= g1_total - PEND_W'(g1_rei);
    end
  end

  // overhead insertion
  always_comb begin
    s2_next = s1;
    if (poh) begin
      unique case (int'(s1.side.vc4_row))
        0: s2_next.data = trace_byte;
        1: s2_next.data = bip_prev[s1_slot] ^ {8{cfg_i.b3_inv[s1_slot]}};
        2: s2_next.data = cfg_i.c2_tx;
        3: s2_next.data = {g1_rei, g1_rdi, 3'b000};
        5: s2_next.data = {6'b111111, (s1.side.mf_valid ? s1.side.mf : own_mf) + 2'd1};
        default: s2_next.data = 8'h00;
      endcase
    end else if (s1.hptr) begin
      if (s1.pos.col < COL_W'(N)) begin
        s2_next.data = {ndf_first ? NDF_ENABLE : NDF_NORMAL, SS_AU4, ADD_PTR[9:8]};
      end else if (s1.pos.col < COL_W'(3 * N)) begin
        s2_next.data = H1_FIXED_Y;
      end else if (s1.pos.col < COL_W'(4 * N)) begin
        s2_next.data = ADD_PTR[7:0];
      end else if (s1.pos.col < COL_W'(6 * N)) begin
        s2_next.data = H2_FIXED_ONES;
      end else begin
        s2_next.data = 8'h00;
      end
    end
  end

  // NDF in the first frame after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ndf_first <= 1'b1;
    end else if (s1.hptr && s1.pos.col == COL_W'(4 * N - 1)) begin
      ndf_first <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2 <= '0;
    end else begin
      s2 <= s2_next;
    end
  end

  // B3 over the bytes as sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bip_acc  <= '0;
      bip_prev <= '0;
    end else if (s2.pl) begin
      if (s2.j1) begin
        bip_prev[s2.pos.slot] <= bip_acc[s2.pos.slot];
        bip_acc[s2.pos.slot]  <= s2.data;
      end else begin
        bip_acc[s2.pos.slot] <= bip_acc[s2.pos.slot] ^ s2.data;
      end
    end
  end

  cpd_pipe #(
      .T    (cpd_tx_beat_t),
      .DEPTH(POHGEN_LAT - 2)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (s2),
      .q_o  (beat_o)
  );

  // host requests, own trace here, expected traces and status in the monitors
  assign req_tx = (reg_req_i.tbl == TBL_J1_TX);
  assign req_fwd = (reg_req_i.tbl == TBL_J1_EXP) || (reg_req_i.tbl == TBL_HO_STS);
  assign req_line = reg_req_i.index[10];
  assign req_bad  = req_tx ? ((reg_req_i.index[15:10] != '0) || (int'(reg_req_i.index[9:6]) >= int'(N)))
                           : !req_fwd;

  for (genvar l = 0; l < 2; l++) begin : g_fwd
    always_comb begin
      exp_req_o[l] = reg_req_i;
      exp_req_o[l].valid = reg_req_i.valid && req_fwd && (req_line == 1'(l));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_done <= 1'b0;
      err_gap  <= 1'b0;
    end else begin
      err_done <= reg_req_i.valid && req_bad && !err_done && !err_gap;
      err_gap  <= err_done;
    end
  end

  always_comb begin
    reg_rsp_o = '0;
    if (err_done) begin
      reg_rsp_o.ready = 1'b1;
      reg_rsp_o.err   = 1'b1;
    end else if (tbl_ready) begin
      reg_rsp_o.ready = 1'b1;
      reg_rsp_o.rdata = REG_DATA_W'(tbl_rdata);
    end else begin
      for (int l = 0; l < 2; l++) begin
        if (exp_rsp_i[l].ready) reg_rsp_o = exp_rsp_i[l];
      end
    end
  end

  assign commit_busy_o = tbl_busy || exp_busy_i[0] || exp_busy_i[1];

`ifndef SYNTHESIS
  // the position check starts once the pipeline holds only post-reset beats
  int unsigned since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
    end else if (since_reset < POHGEN_LAT) begin
      since_reset <= since_reset + 1;
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset == POHGEN_LAT |-> beat_o.pos == $past(
      beat_i.pos, POHGEN_LAT
  ));
  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {err_done, tbl_ready, exp_rsp_i[0].ready, exp_rsp_i[1].ready}
  ));
  a_rei_range :
  assert property (@(posedge clk) disable iff (!rst_n) g1_byte |-> g1_rei <= REI_MAX);
  a_ready_while_valid :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_o.ready |-> $past(reg_req_i.valid));
`endif

endmodule
