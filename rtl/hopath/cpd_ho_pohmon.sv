module cpd_ho_pohmon
  import cpd_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // the transmit fields of the path settings belong to the generator
    input  cpd_cfg_ho_t          cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cpd_tx_beat_t         beat_i,
    output cpd_tx_beat_t         beat_o,
    output cpd_ho_sts_t  [N-1:0] sts_o,
    output logic                 cnt_valid_o,
    output cpd_ho_cnt_t  [N-1:0] cnt_o,
    input  logic                 commit_i,
    input  cpd_reg_req_t         exp_req_i,
    output cpd_reg_rsp_t         exp_rsp_o,
    output logic                 exp_busy_o,
    output cpd_j1_pub_t          j1_o
);

  localparam int unsigned TRACE_BYTES = 64;
  localparam int unsigned ENTRIES = N * TRACE_BYTES;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam logic [2:0] C2_ACCEPT = 3'd4;
  localparam logic [2:0] RDI_ACCEPT = 3'd4;
  localparam logic [1:0] TIM_FRAMES = 2'd2;
  localparam logic [2:0] LOM_SET = 3'd4;
  localparam logic [1:0] LOM_CLEAR = 2'd2;
  localparam logic [7:0] TRACE_CR = 8'h0D;
  localparam logic [7:0] TRACE_LF = 8'h0A;
  localparam logic [7:0] C2_EQUIPPED = 8'h01;

  typedef struct packed {
    logic valid;
    cpd_ho_cnt_t [N-1:0] cnt;
  } cnt_beat_t;

  typedef struct packed {
    logic [7:0] c2_exp;
    logic       tim_en;
    logic       ais_on_tim;
    logic       ais_on_uneq;
    logic       j1_len64;
  } frame_cfg_t;

  frame_cfg_t                 frame_cfg;

  // per-slot state
  logic                       au_ais        [N];
  logic                       h1_ci         [N];
  logic                       concat        [N];
  slot_t                      head          [N];
  logic         [        7:0] bip_acc       [N];
  logic         [        7:0] bip_prev      [N];
  logic         [        7:0] grp_bip       [N];
  logic                       bip_run       [N];
  logic                       bip_ok        [N];
  logic         [        3:0] b3_cnt        [N];
  logic         [        3:0] rei_cnt       [N];
  logic         [        7:0] c2_cand       [N];
  logic         [        2:0] c2_run        [N];
  logic         [        7:0] c2_acc        [N];
  logic                       c2_valid      [N];
  logic                       rdi           [N];
  logic         [        2:0] rdi_run       [N];
  logic         [        5:0] j1_pos        [N];
  logic                       j1_cr         [N];
  logic                       j1_mis        [N];
  logic         [        1:0] tim_bad       [N];
  logic         [        1:0] tim_good      [N];
  logic                       tim           [N];
  logic         [        1:0] h4_prev       [N];
  logic                       h4_prev_valid [N];
  logic         [        1:0] mf_cur        [N];
  logic                       mf_cur_valid  [N];
  logic         [        1:0] mf_next       [N];
  logic                       mf_next_valid [N];
  logic                       vc4_end       [N];
  logic         [        2:0] lom_bad       [N];
  logic         [        1:0] lom_good      [N];
  logic                       lom           [N];
  logic         [       15:0] h4_errors     [N];
  logic                       squelch       [N];
  cpd_ho_sts_t  [      N-1:0] sts_next;

  // stage 0
  slot_t                      in_slot;
  logic         [        5:0] in_mask;
  logic         [        5:0] in_pos;
  logic                       in_j1;
  logic         [        7:0] exp_byte;

  // stage 1
  cpd_tx_beat_t               s1;
  logic         [        5:0] s1_pos;
  slot_t                      slot;
  logic                       member;
  logic                       line_byte;
  logic                       poh;
  logic                       poh_j1;
  logic                       poh_b3;
  logic                       poh_c2;
  logic                       poh_g1;
  logic                       poh_h4;
  logic         [        3:0] b3_err;
  logic         [        4:0] b3_sum;
  logic         [        4:0] rei_sum;
  logic                       j1_mismatch;
  logic                       j1_period_mis;
  logic                       j1_end;
  logic         [        1:0] h4_rx;
  logic                       h4_in_seq;
  logic                       h4_err;
  logic                       lom_next;
  logic                       j1_early;
  cpd_tx_beat_t               s2;
  cpd_tx_beat_t               s2_next;

  // counts
  cnt_beat_t                  cnt_now;
  cnt_beat_t                  cnt_q;
  cnt_beat_t                  cnt_out;

  // host port
  logic                       req_exp;
  logic                       req_cap;
  logic                       req_sts;
  logic                       req_bad;
  logic                       local_go;
  logic                       local_done;
  logic                       local_gap;
  logic                       local_err;
  logic                       local_cap;
  logic         [       31:0] local_data;
  slot_t                      req_slot;
  slot_t                      sts_slot;
  logic                       tbl_ready;
  logic         [        7:0] tbl_rdata;

  // capture
  logic                       cap_we;
  logic         [ENTRY_W-1:0] cap_waddr;
  logic         [        7:0] cap_wdata;
  logic         [ENTRY_W-1:0] cap_clear;
  logic                       cap_clearing;
  logic         [        7:0] cap_rdata;

  function automatic logic [3:0] popcount8(logic [7:0] v);
    logic [3:0] c;
    c = '0;
    for (int i = 0; i < 8; i++) c = c + 4'(v[i]);
    return c;
  endfunction

  function automatic logic [3:0] sat4(logic [4:0] v);
    return v[4] ? 4'hF : v[3:0];
  endfunction

  // Take the settings at the frame start on beat_i, not straight from cfg_i, because the beats lag the timing
  // generator whose frame end flips the active copy. The frame start beat itself is an A1 byte, so stage 0
  // logic that sees the new copy one beat late is never affected.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_cfg <= '0;
    end else if (beat_i.pos.fs) begin
      frame_cfg <= '{
          c2_exp: cfg_i.c2_exp,
          tim_en: cfg_i.tim_en,
          ais_on_tim: cfg_i.ais_on_tim,
          ais_on_uneq: cfg_i.ais_on_uneq,
          j1_len64: cfg_i.j1_len64
      };
    end
  end

  // J1 trace position, worked out before the expected byte is read
  assign in_slot = beat_i.pos.slot;
  assign in_mask = frame_cfg.j1_len64 ? 6'd63 : 6'd15;
  assign in_j1   = beat_i.pl && beat_i.j1 && !concat[in_slot] && !beat_i.side.au_ais;

  always_comb begin
    in_pos = (j1_pos[in_slot] + 1'b1) & in_mask;
    if (frame_cfg.j1_len64) begin
      if (j1_cr[in_slot] && beat_i.data == TRACE_LF) in_pos = 6'd63;
    end else if (beat_i.data[7]) begin
      in_pos = 6'd0;
    end
  end

  cpd_ho_trace_tbl #(
      .ENTRIES(ENTRIES)
  ) u_exp (
      .clk         (clk),
      .rst_n       (rst_n),
      .fs_i        (beat_i.pos.fs),
      .rd_en_i     (in_j1),
      .rd_entry_i  (ENTRY_W'(int'(in_slot) * TRACE_BYTES + int'(in_pos))),
      .rd_data_o   (exp_byte),
      .host_valid_i(exp_req_i.valid && req_exp && !req_bad),
      .host_write_i(exp_req_i.write),
      .host_entry_i(ENTRY_W'(int'(req_slot) * TRACE_BYTES + int'(exp_req_i.index[5:0]))),
      .host_wdata_i(exp_req_i.wdata[7:0]),
      .host_ready_o(tbl_ready),
      .host_rdata_o(tbl_rdata),
      .commit_i    (commit_i),
      .busy_o      (exp_busy_o)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1     <= '0;
      s1_pos <= '0;
    end else begin
      s1     <= beat_i;
      s1_pos <= in_pos;
    end
  end

  // stage 1 decode
  assign slot          = s1.pos.slot;
  assign member        = concat[slot];
  assign line_byte     = s1.pl || s1.hptr || !s1.soh;
  assign poh           = s1.pl && (s1.side.vc4_col == '0) && !member && !s1.side.au_ais;
  assign poh_j1        = poh && s1.j1;
  assign poh_b3        = poh && (s1.side.vc4_row == ROW_W'(1));
  assign poh_c2        = poh && (s1.side.vc4_row == ROW_W'(2));
  assign poh_g1        = poh && (s1.side.vc4_row == ROW_W'(3));
  assign poh_h4        = poh && (s1.side.vc4_row == ROW_W'(5));

  assign b3_err        = popcount8(s1.data ^ grp_bip[slot]);
  assign b3_sum        = {1'b0, b3_cnt[slot]} + {1'b0, b3_err};
  assign rei_sum       = {1'b0, rei_cnt[slot]} + {1'b0, s1.data[7:4]};

  assign j1_mismatch   = (s1.data != exp_byte);
  assign j1_period_mis = j1_mis[slot] || j1_mismatch;
  assign j1_end        = (s1_pos == in_mask);

  // a J1 before the last byte of the previous VC-4 starts a container after a lost one, whose H4 was never
  // seen, so the multiframe phase is unknown until H4 is back in sequence
  assign j1_early      = s1.j1 && !vc4_end[slot];

  assign h4_rx         = s1.data[1:0];
  assign h4_in_seq     = h4_prev_valid[slot] && (h4_rx == h4_prev[slot] + 2'd1);
  assign h4_err        = h4_prev_valid[slot] && !h4_in_seq;

  always_comb begin
    lom_next = lom[slot];
    if (h4_err && (lom_bad[slot] + 3'd1 >= LOM_SET)) lom_next = 1'b1;
    if (h4_in_seq && (lom_good[slot] + 2'd1 >= LOM_CLEAR)) lom_next = 1'b0;
  end

  // per-slot path state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < int'(N); s++) begin
        au_ais[s]        <= 1'b0;
        h1_ci[s]         <= 1'b0;
        concat[s]        <= 1'b0;
        bip_acc[s]       <= '0;
        bip_prev[s]      <= '0;
        bip_run[s]       <= 1'b0;
        bip_ok[s]        <= 1'b0;
        b3_cnt[s]        <= '0;
        rei_cnt[s]       <= '0;
        c2_cand[s]       <= '0;
        c2_run[s]        <= '0;
        c2_acc[s]        <= '0;
        c2_valid[s]      <= 1'b0;
        rdi[s]           <= 1'b0;
        rdi_run[s]       <= '0;
        j1_pos[s]        <= 6'd63;
        j1_cr[s]         <= 1'b0;
        j1_mis[s]        <= 1'b0;
        tim_bad[s]       <= '0;
        tim_good[s]      <= '0;
        tim[s]           <= 1'b0;
        h4_prev[s]       <= '0;
        h4_prev_valid[s] <= 1'b0;
        mf_cur[s]        <= '0;
        mf_cur_valid[s]  <= 1'b0;
        mf_next[s]       <= '0;
        mf_next_valid[s] <= 1'b0;
        vc4_end[s]       <= 1'b0;
        lom_bad[s]       <= '0;
        lom_good[s]      <= '0;
        lom[s]           <= 1'b0;
        h4_errors[s]     <= '0;
      end
    end else begin
      // frame counts restart at each stream frame
      if (s1.pos.fs) begin
        for (int s = 0; s < int'(N); s++) begin
          b3_cnt[s]  <= '0;
          rei_cnt[s] <= '0;
        end
      end

      if (line_byte) au_ais[slot] <= s1.side.au_ais;

      // concatenation indication in H1 and H2
      if (s1.hptr && s1.pos.col < COL_W'(N)) begin
        h1_ci[slot] <= (s1.data[7:4] == NDF_ENABLE) && (s1.data[1:0] == 2'b11);
      end
      if (s1.hptr && s1.pos.col >= COL_W'(3 * N) && s1.pos.col < COL_W'(4 * N)) begin
        concat[slot] <= (slot != '0) && h1_ci[slot] && (s1.data == H2_CONCAT);
      end

      if (s1.side.au_ais && line_byte) begin
        // AU-AIS restarts every detector
        bip_run[slot]       <= 1'b0;
        bip_ok[slot]        <= 1'b0;
        c2_run[slot]        <= '0;
        c2_valid[slot]      <= 1'b0;
        rdi[slot]           <= 1'b0;
        rdi_run[slot]       <= '0;
        j1_mis[slot]        <= 1'b0;
        tim_bad[slot]       <= '0;
        tim_good[slot]      <= '0;
        tim[slot]           <= 1'b0;
        h4_prev_valid[slot] <= 1'b0;
        mf_cur_valid[slot]  <= 1'b0;
        mf_next_valid[slot] <= 1'b0;
        lom_bad[slot]       <= '0;
        lom_good[slot]      <= '0;
        lom[slot]           <= 1'b0;
      end else if (s1.pl) begin
        vc4_end[slot] <= (s1.side.vc4_row == ROW_W'(ROWS - 1)) &&
            (s1.side.vc4_col == vc4_col_t'(VC4_COLS - 1));

        // path parity
        if (s1.j1) begin
          bip_prev[slot]     <= bip_acc[slot];
          bip_acc[slot]      <= s1.data;
          bip_ok[slot]       <= bip_run[slot];
          bip_run[slot]      <= 1'b1;
          mf_cur[slot]       <= mf_next[slot];
          mf_cur_valid[slot] <= mf_next_valid[slot] && !j1_early;
          mf_next[slot]      <= mf_next[slot] + 2'd1;
          if (j1_early) begin
            mf_next_valid[slot] <= 1'b0;
            h4_prev_valid[slot] <= 1'b0;
          end
        end else begin
          bip_acc[slot] <= bip_acc[slot] ^ s1.data;
        end

        // J1 trace
        if (poh_j1) begin
          j1_pos[slot] <= s1_pos;
          j1_cr[slot]  <= (s1.data == TRACE_CR);
          j1_mis[slot] <= j1_end ? 1'b0 : j1_period_mis;
          if (j1_end && j1_period_mis) begin
            tim_good[slot] <= '0;
            if (tim_bad[slot] == TIM_FRAMES) tim[slot] <= 1'b1;
            else tim_bad[slot] <= tim_bad[slot] + 1'b1;
          end else if (j1_end) begin
            tim_bad[slot] <= '0;
            if (tim_good[slot] == TIM_FRAMES) tim[slot] <= 1'b0;
            else tim_good[slot] <= tim_good[slot] + 1'b1;
          end
        end

        // B3
        if (poh_b3 && bip_ok[slot]) b3_cnt[slot] <= sat4(b3_sum);

        // C2 accepted after five equal frames
        if (poh_c2) begin
          if (s1.data == c2_cand[slot]) begin
            if (c2_run[slot] == C2_ACCEPT) begin
              c2_acc[slot]   <= s1.data;
              c2_valid[slot] <= 1'b1;
            end else begin
              c2_run[slot] <= c2_run[slot] + 1'b1;
            end
          end else begin
            c2_cand[slot] <= s1.data;
            c2_run[slot]  <= 3'd1;
          end
        end

        // G1 REI and RDI
        if (poh_g1) begin
          if (s1.data[7:4] <= 4'd8) rei_cnt[slot] <= sat4(rei_sum);
          if (s1.data[3] != rdi[slot]) begin
            if (rdi_run[slot] == RDI_ACCEPT) begin
              rdi[slot]     <= s1.data[3];
              rdi_run[slot] <= '0;
            end else begin
              rdi_run[slot] <= rdi_run[slot] + 1'b1;
            end
          end else begin
            rdi_run[slot] <= '0;
          end
        end

        // H4 sequence, the next frame's phase follows an in-sequence H4 or else the flywheel
        if (poh_h4) begin
          h4_prev[slot]       <= h4_rx;
          h4_prev_valid[slot] <= 1'b1;
          lom[slot]           <= lom_next;
          if (h4_in_seq) begin
            mf_next[slot]       <= h4_rx;
            mf_next_valid[slot] <= !lom_next;
            lom_bad[slot]       <= '0;
            if (lom_good[slot] != LOM_CLEAR) lom_good[slot] <= lom_good[slot] + 1'b1;
          end else begin
            mf_next[slot]       <= mf_cur[slot] + 2'd1;
            mf_next_valid[slot] <= mf_cur_valid[slot] && !lom_next;
          end
          if (h4_err) begin
            h4_errors[slot] <= h4_errors[slot] + 1'b1;
            lom_good[slot]  <= '0;
            if (lom_bad[slot] != LOM_SET) lom_bad[slot] <= lom_bad[slot] + 1'b1;
          end
        end
      end
    end
  end

  // group parity and head of each slot
  // AUG-4 a interleaves slots a, a+4, a+8 and a+12, so a 4c member follows slot s mod 4 and a 16c member slot 0
  function automatic slot_t group_head(logic conc[N], int unsigned s);
    if (!conc[s]) return slot_t'(s);
    if ((s >= 4) && !conc[s%4]) return slot_t'(s % 4);
    return '0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < int'(N); s++) begin
        grp_bip[s] <= '0;
        head[s]    <= slot_t'(s);
        squelch[s] <= 1'b0;
      end
    end else begin
      for (int s = 0; s < int'(N); s++) begin
        logic [7:0] parity;
        slot_t h;
        h = group_head(concat, s);
        parity = '0;
        for (int m = 0; m < int'(N); m++) begin
          if (group_head(concat, m) == slot_t'(s)) parity = parity ^ bip_prev[m];
        end
        grp_bip[s] <= parity;
        head[s] <= h;
        squelch[s] <= (tim[h] && frame_cfg.tim_en && frame_cfg.ais_on_tim) ||
            (c2_valid[h] && c2_acc[h] == C2_UNEQ && frame_cfg.ais_on_uneq) ||
            (c2_valid[h] && c2_acc[h] != C2_UNEQ && c2_acc[h] != C2_EQUIPPED &&
             frame_cfg.c2_exp != C2_EQUIPPED && c2_acc[h] != frame_cfg.c2_exp) || lom[h];
      end
    end
  end

  // status per slot, a concatenated member shows its head
  always_comb begin
    for (int s = 0; s < int'(N); s++) begin
      logic up;
      logic h_tim;
      logic h_valid;
      logic [7:0] h_c2;
      logic h_rdi;
      logic h_lom;
      up = !au_ais[s];
      h_tim = tim[head[s]];
      h_valid = c2_valid[head[s]];
      h_c2 = c2_acc[head[s]];
      h_rdi = rdi[head[s]];
      h_lom = lom[head[s]];
      sts_next[s] = '{
          ais: au_ais[s],
          lop: 1'b0,
          tim: up && h_tim && frame_cfg.tim_en,
          uneq: up && h_valid && (h_c2 == C2_UNEQ),
          plm:
          up
          &&
          h_valid
          && (
          h_c2 != C2_UNEQ
          ) && (
          h_c2 != C2_EQUIPPED
          ) && (
          frame_cfg.c2_exp != C2_EQUIPPED
          ) && (
          h_c2 != frame_cfg.c2_exp
          ),
          rdi: up && h_rdi,
          lom: up && h_lom,
          concat: concat[s]
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_o <= '0;
    end else begin
      sts_o <= sts_next;
    end
  end

  // annotation
  always_comb begin
    s2_next = s1;
    if (s1.pl) begin
      s2_next.side.mf_valid = !member && !s1.side.au_ais &&
          (s1.j1 ? mf_next_valid[slot] && !j1_early : mf_cur_valid[slot]);
      s2_next.side.mf = s1.j1 ? mf_next[slot] : mf_cur[slot];
    end
    if (s1.pl || s1.hptr) begin
      s2_next.side.squelch = s1.side.squelch || squelch[slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2 <= '0;
    end else begin
      s2 <= s2_next;
    end
  end

  cpd_pipe #(
      .T    (cpd_tx_beat_t),
      .DEPTH(POHMON_LAT - 2)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (s2),
      .q_o  (beat_o)
  );

  // per-frame counts, lined up with the output frame start
  always_comb begin
    cnt_now.valid = s1.pos.fs;
    for (int s = 0; s < int'(N); s++) begin
      cnt_now.cnt[s].b3_err = b3_cnt[s];
      cnt_now.cnt[s].g1_rei = rei_cnt[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q <= '0;
    end else begin
      cnt_q <= cnt_now;
    end
  end

  cpd_pipe #(
      .T    (cnt_beat_t),
      .DEPTH(POHMON_LAT - 2)
  ) u_cnt (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (cnt_q),
      .q_o  (cnt_out)
  );

  assign cnt_valid_o = cnt_out.valid;
  assign cnt_o = cnt_out.cnt;

  // checked J1 bytes for the host's accepted traces
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      j1_o <= '0;
    end else begin
      j1_o <= '{
          valid: poh_j1,
          slot: slot,
          pos: s1_pos,
          data: s1.data,
          last: j1_end,
          len64: frame_cfg.j1_len64
      };
    end
  end

  // received trace capture, cleared once after reset
  assign cap_we = poh_j1 || cap_clearing;
  assign cap_waddr = poh_j1 ? ENTRY_W'(int'(slot) * TRACE_BYTES + int'(s1_pos)) : cap_clear;
  assign cap_wdata = poh_j1 ? s1.data : 8'h00;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_clear    <= '0;
      cap_clearing <= 1'b1;
    end else if (cap_clearing && !poh_j1) begin
      cap_clear <= cap_clear + 1'b1;
      if (cap_clear == ENTRY_W'(ENTRIES - 1)) cap_clearing <= 1'b0;
    end
  end

  cpd_ram_1r1w #(
      .WIDTH(8),
      .DEPTH(ENTRIES)
  ) u_capture (
      .clk    (clk),
      .we_i   (cap_we),
      .waddr_i(cap_waddr),
      .wdata_i(cap_wdata),
      .re_i   (local_go && req_cap),
      .raddr_i(ENTRY_W'(int'(req_slot) * TRACE_BYTES + int'(exp_req_i.index[5:0]))),
      .rdata_o(cap_rdata)
  );

  // host requests for the expected trace, the capture and the slot status
  assign req_slot = slot_t'(exp_req_i.index[9:6]);
  assign sts_slot = slot_t'(exp_req_i.index[3:0]);
  assign req_exp  = (exp_req_i.tbl == TBL_J1_EXP) && !exp_req_i.index[11];
  assign req_cap  = (exp_req_i.tbl == TBL_J1_EXP) && exp_req_i.index[11] && !exp_req_i.write;
  assign req_sts  = (exp_req_i.tbl == TBL_HO_STS) && !exp_req_i.write;

  always_comb begin
    req_bad = 1'b1;
    if (exp_req_i.tbl == TBL_J1_EXP) begin
      req_bad = (exp_req_i.index[15:12] != '0) || (int'(exp_req_i.index[9:6]) >= int'(N)) ||
          (exp_req_i.index[11] && exp_req_i.write);
    end else if (req_sts) begin
      req_bad = (exp_req_i.index[15:11] != '0) || (exp_req_i.index[9:4] != '0) ||
          (int'(exp_req_i.index[3:0]) >= int'(N));
    end
  end

  assign local_go = exp_req_i.valid && (req_bad || (req_cap && !cap_clearing) || req_sts) &&
      !local_done && !local_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_done <= 1'b0;
      local_gap  <= 1'b0;
      local_err  <= 1'b0;
      local_cap  <= 1'b0;
      local_data <= '0;
    end else begin
      local_done <= local_go;
      local_gap  <= local_done;
      if (local_go) begin
        local_err  <= req_bad;
        local_cap  <= req_cap && !req_bad;
        local_data <= '0;
        if (req_sts && !req_bad) begin
          local_data <= {h4_errors[sts_slot], c2_acc[sts_slot], sts_o[sts_slot]};
        end
      end
    end
  end

  always_comb begin
    exp_rsp_o = '0;
    if (local_done) begin
      exp_rsp_o.ready = 1'b1;
      exp_rsp_o.err   = local_err;
      exp_rsp_o.rdata = local_cap ? REG_DATA_W'(cap_rdata) : local_data;
    end else if (tbl_ready) begin
      exp_rsp_o.ready = 1'b1;
      exp_rsp_o.rdata = REG_DATA_W'(tbl_rdata);
    end
  end

`ifndef SYNTHESIS
  // the position check starts once the pipeline holds only post-reset beats
  int unsigned since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
    end else if (since_reset < POHMON_LAT) begin
      since_reset <= since_reset + 1;
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset == POHMON_LAT |-> beat_o.pos == $past(
      beat_i.pos, POHMON_LAT
  ));
  a_data_through :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset == POHMON_LAT |-> beat_o.data == $past(
      beat_i.data, POHMON_LAT
  ));
  a_cnt_on_fs :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_valid_o |-> beat_o.pos.fs);
  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !(local_done && tbl_ready));
  a_slot_zero_heads :
  assert property (@(posedge clk) disable iff (!rst_n) !concat[0]);
`endif

endmodule
