module cpd_lo_tu3_tb
  import cpd_pkg::*;
#(
    parameter int unsigned DEPTH = 1 << 20
) (
    input  logic        clk,
    input  logic        rst_in_n,
    input  logic        play,
    output logic        done,
    output int unsigned played
);

  localparam int unsigned TRACE_W = 6;
  localparam int unsigned EXP_W = TUG3_W + TRACE_W;
  localparam int unsigned BLOCK_W = 7;
  localparam int unsigned TAIL = 80;
  localparam int unsigned FLIPS = 8;

  // each stream word carries the beat and the lane's other inputs of that cycle
  typedef struct packed {
    logic               rst;
    logic [BLOCK_W-1:0] frame;
    logic               len64;
    logic [N-1:0]       squelch;
    logic [N-1:0]       line;
    logic [TUG3S-1:0]   arm;
    cpd_tx_beat_t       beat;
  } word_t;

  localparam int unsigned WORD_W = $bits(word_t);

  logic            [ WORD_W-1:0]      stream         [     DEPTH];
  word_t                              word;
  byte_t                              expected       [1 << EXP_W];
  int unsigned                        length;
  int                                 capture;
  cpd_cfg_lo_t                        cfg;
  cpd_cfg_lo_t                        cfg_reset;
  cpd_cfg_lo_t                        flip_cfg       [     FLIPS];
  int unsigned                        flip_at        [     FLIPS];
  int unsigned                        flips;
  tug3_t                              trace_sel;
  int unsigned                        trace_read;
  int unsigned                        read_end;

  cpd_tx_beat_t                       beat;
  cpd_vc3_beat_t                      vc3;
  logic                               vc3_fs;
  cpd_vc3_beat_t                      vc3_out;
  logic                               upd_valid;
  tug3_t                              upd_tug3;
  cpd_tu3_sts_t                       upd_sts;
  cpd_tu3_sts_t                       upd_host;
  logic                               upd_inc;
  logic                               upd_dec;
  logic                               upd_ndf;
  logic                               upd_tu3;
  logic                               upd_ais;
  logic            [        1:0]      upd_gen;
  logic            [      N-1:0]      slot_ais;
  logic            [      N-1:0][1:0] slot_gen;
  cpd_tu3_sts_t    [  TUG3S-1:0]      sts;
  cpd_tu3_sts_t    [  TUG3S-1:0]      host_sts;
  cpd_tu3_sts_t    [  TUG3S-1:0]      sts_now;
  cpd_tu3_sts_t    [  TUG3S-1:0]      host_now;
  cpd_tu3_sts_t    [  TUG3S-1:0]      sts_last;
  cpd_tu3_sts_t    [  TUG3S-1:0]      host_sts_last;
  cpd_tu3_sts_t    [  TUG3S-1:0]      upd_last_sts;
  cpd_tu3_sts_t    [  TUG3S-1:0]      upd_last_host;
  logic            [  TUG3S-1:0]      upd_seen;
  logic            [  TUG3S-1:0]      pend;
  logic                               exp_re;
  logic            [  EXP_W-1:0]      exp_addr;
  byte_t                              exp_byte;
  logic                               cnt_valid;
  tug3_t                              cnt_tug3;
  logic                               cnt_b3;
  logic            [        3:0]      cnt_b3_err;
  logic                               cnt_rei;
  logic            [        3:0]      cnt_rei_val;
  /* verilator lint_off UNUSEDSIGNAL */
  cpd_vc3_cnt_ev_t                    frame_cnt;
  logic                               pub_tu3;
  logic            [       15:0]      pub_b3_total;
  logic            [       15:0]      pub_rei_total;
  logic            [       31:0]      host_word0;
  logic            [       31:0]      host_word1;
  cpd_vc3_def_t                       def_unused;
  cpd_vc3_pub_t                       pub_unused;
  logic                               change_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               pub_next_valid;
  tug3_t                              pub_next_tug3;
  logic                               pub_we;
  tug3_t                              pub_tug3;
  logic            [        1:0]      pub_gen;
  cpd_tu3_sts_t                       pub_sts;
  cpd_tu3_sts_t                       pub_host;
  logic                               pub_tim;
  logic                               pub_uneq;
  logic                               pub_plm;
  logic                               pub_rdi;
  logic                               pub_exc;
  logic                               pub_deg;
  byte_t                              pub_c2;
  logic                               pub_c2_valid;
  tu3_ptr_t                           pub_ptr;
  logic            [  TUG3S-1:0]      lvl_tim;
  logic            [  TUG3S-1:0]      lvl_uneq;
  logic            [  TUG3S-1:0]      lvl_plm;
  logic            [  TUG3S-1:0]      lvl_rdi;
  logic            [  TUG3S-1:0]      tim;
  logic            [  TUG3S-1:0]      uneq;
  logic            [  TUG3S-1:0]      plm;
  logic            [  TUG3S-1:0]      rdi;
  logic            [  TUG3S-1:0]      exc;
  logic            [  TUG3S-1:0]      deg;
  logic            [  TUG3S-1:0]      exc_last;
  logic            [  TUG3S-1:0]      deg_last;
  logic            [  TUG3S-1:0]      tim_last;
  logic            [  TUG3S-1:0]      uneq_last;
  logic            [  TUG3S-1:0]      plm_last;
  logic            [  TUG3S-1:0]      rdi_last;
  tug3_t                              sts_addr;
  tug3_t                              sts_addr_q;
  byte_t                              c2;
  logic                               c2_valid;
  logic            [TRACE_W-1:0]      trace_idx;
  logic            [TRACE_W-1:0]      trace_idx_q;
  logic                               trace_ready;
  logic                               trace_ready_q;
  byte_t                              trace_byte;
  logic                               trace_valid;
  logic                               trace_long;
  logic                               trace_change;

  // reset held from time zero, since input ports start with random values, and again where the stream
  // asks for it
  logic                               rst_n;
  logic                               rst_n_q;
  logic                               rst_n_qq;
  logic                               started = 1'b0;

  assign rst_n = rst_in_n && started && !(play && played < length && word.rst);

  always @(posedge rst_in_n) started = 1'b1;

  initial begin
    string path;
    int    value;
    length = 0;
    if ($value$plusargs("beats=%s", path)) begin
      int fd;
      logic [WORD_W-1:0] value_word;
      fd = $fopen(path, "r");
      while ($fscanf(
          fd, "%h\n", value_word
      ) == 1) begin
        stream[length] = value_word;
        length++;
      end
      $fclose(fd);
    end
    for (int i = 0; i < (1 << EXP_W); i++) expected[i] = '0;
    if ($value$plusargs("expected=%s", path)) begin
      int fd;
      int unsigned i;
      byte_t b;
      fd = $fopen(path, "r");
      i  = 0;
      while ($fscanf(
          fd, "%h\n", b
      ) == 1) begin
        expected[i] = b;
        i++;
      end
      $fclose(fd);
    end
    cfg_reset = '0;
    if ($value$plusargs("tim_en=%d", value)) cfg_reset.tim_en = value[0];
    if ($value$plusargs("ais_on_tim=%d", value)) cfg_reset.ais_on_tim = value[0];
    if ($value$plusargs("ais_on_uneq=%d", value)) cfg_reset.ais_on_uneq = value[0];
    if ($value$plusargs("exc_thr=%d", value)) cfg_reset.exc_thr = 8'(value);
    if ($value$plusargs("deg_thr=%d", value)) cfg_reset.deg_thr = 8'(value);

    // settings changed at a given beat, one line each: beat, tim_en, ais_on_tim, ais_on_uneq, exc_thr, deg_thr
    flips = 0;
    if ($value$plusargs("flips=%s", path)) begin
      int fd;
      int at;
      int tim_en;
      int ais_on_tim;
      int ais_on_uneq;
      int exc_thr;
      int deg_thr;
      fd = $fopen(path, "r");
      while (flips < FLIPS && $fscanf(
          fd, "%d %d %d %d %d %d\n", at, tim_en, ais_on_tim, ais_on_uneq, exc_thr, deg_thr
      ) == 6) begin
        flip_at[flips] = at;
        flip_cfg[flips] = cfg_reset;
        flip_cfg[flips].tim_en = tim_en[0];
        flip_cfg[flips].ais_on_tim = ais_on_tim[0];
        flip_cfg[flips].ais_on_uneq = ais_on_uneq[0];
        flip_cfg[flips].exc_thr = 8'(exc_thr);
        flip_cfg[flips].deg_thr = 8'(deg_thr);
        flips++;
      end
      $fclose(fd);
    end
    trace_sel = '0;
    if ($value$plusargs("trace_sel=%d", value)) trace_sel = tug3_t'(value);
    trace_read = 0;
    if ($value$plusargs("trace_read=%d", value)) trace_read = value;
    capture = 0;
    if ($value$plusargs("capture=%s", path)) capture = $fopen(path, "w");
  end

  always_ff @(posedge clk) begin
    if (!play) played <= 0;
    else if (played < length + TAIL) played <= played + 1;
  end

  assign done = play && (played == length + TAIL);
  assign read_end = (trace_read != 0) ? trace_read : length + TAIL;
  assign word = (play && played < length) ? word_t'(stream[played]) : '0;
  assign beat = word.beat;

  // the flips are listed in beat order
  always_comb begin
    cfg = cfg_reset;
    for (int k = 0; k < int'(FLIPS); k++) begin
      if (k < int'(flips) && play && played >= flip_at[k]) cfg = flip_cfg[k];
    end
  end

  cpd_lo_tu3 u_tu3 (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat_i       (beat),
      .ho_squelch_i (word.squelch),
      .line_source_i(word.line),
      .tu3_i        ('1),
      .arm_i        (word.arm),
      .vc3_o        (vc3),
      .fs_o         (vc3_fs),
      .upd_valid_o  (upd_valid),
      .upd_tug3_o   (upd_tug3),
      .upd_sts_o    (upd_sts),
      .upd_host_o   (upd_host),
      .upd_inc_o    (upd_inc),
      .upd_dec_o    (upd_dec),
      .upd_ndf_o    (upd_ndf),
      .upd_tu3_o    (upd_tu3),
      .upd_ais_o    (upd_ais),
      .upd_gen_o    (upd_gen),
      .slot_ais_o   (slot_ais),
      .slot_gen_o   (slot_gen)
  );

  always_ff @(posedge clk) begin
    exp_byte <= exp_re ? expected[exp_addr] : 8'hXX;
  end

  cpd_lo_vc3_mon u_mon (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_i           (cfg),
      .j1_len64_i      (word.len64),
      .vc3_i           (vc3),
      .fs_i            (vc3_fs),
      .frame_i         (word.frame),
      .upd_valid_i     (upd_valid),
      .upd_tug3_i      (upd_tug3),
      .upd_sts_i       (upd_sts),
      .upd_host_i      (upd_host),
      .upd_inc_i       (upd_inc),
      .upd_dec_i       (upd_dec),
      .upd_ndf_i       (upd_ndf),
      .upd_tu3_i       (upd_tu3),
      .upd_gen_i       (upd_gen),
      .exp_re_o        (exp_re),
      .exp_addr_o      (exp_addr),
      .exp_i           (exp_byte),
      .vc3_o           (vc3_out),
      .cnt_valid_o     (cnt_valid),
      .cnt_tug3_o      (cnt_tug3),
      .cnt_b3_o        (cnt_b3),
      .cnt_b3_err_o    (cnt_b3_err),
      .cnt_rei_o       (cnt_rei),
      .cnt_rei_val_o   (cnt_rei_val),
      .frame_cnt_o     (frame_cnt),
      .pub_next_valid_o(pub_next_valid),
      .pub_next_tug3_o (pub_next_tug3),
      .pub_we_o        (pub_we),
      .pub_tug3_o      (pub_tug3),
      .pub_tu3_o       (pub_tu3),
      .pub_gen_o       (pub_gen),
      .pub_sts_o       (pub_sts),
      .pub_host_o      (pub_host),
      .pub_tim_o       (pub_tim),
      .pub_uneq_o      (pub_uneq),
      .pub_plm_o       (pub_plm),
      .pub_rdi_o       (pub_rdi),
      .pub_exc_o       (pub_exc),
      .pub_deg_o       (pub_deg),
      .pub_c2_o        (pub_c2),
      .pub_c2_valid_o  (pub_c2_valid),
      .pub_ptr_o       (pub_ptr),
      .pub_b3_total_o  (pub_b3_total),
      .pub_rei_total_o (pub_rei_total),
      .trace_sel_i     (trace_sel),
      .trace_idx_i     (trace_idx),
      .trace_ready_o   (trace_ready),
      .trace_byte_o    (trace_byte),
      .trace_valid_o   (trace_valid),
      .trace_long_o    (trace_long),
      .trace_change_o  (trace_change)
  );

  // the lane's publication, of which the bench reads the accepted C2
  cpd_lo_vc3_pub u_pub (
      .clk            (clk),
      .rst_n          (rst_n),
      .tim_en_i       (cfg.tim_en),
      .next_valid_i   (pub_next_valid),
      .next_tug3_i    (pub_next_tug3),
      .we_i           (pub_we),
      .tug3_i         (pub_tug3),
      .gen_i          (pub_gen),
      .sts_i          (pub_sts),
      .host_i         (pub_host),
      .tim_i          (pub_tim),
      .uneq_i         (pub_uneq),
      .plm_i          (pub_plm),
      .rdi_i          (pub_rdi),
      .exc_i          (pub_exc),
      .deg_i          (pub_deg),
      .c2_i           (pub_c2),
      .c2_valid_i     (pub_c2_valid),
      .ptr_i          (pub_ptr),
      .b3_total_i     (pub_b3_total),
      .rei_total_i    (pub_rei_total),
      .slot_ais_i     (slot_ais),
      .slot_gen_i     (slot_gen),
      .hit_i          ('0),
      .tu3_i          ('1),
      .sts_idx_i      (sts_addr),
      .sts_o          (def_unused),
      .pub_idx_i      (sts_addr),
      .pub_o          (pub_unused),
      .host_idx_i     (sts_addr),
      .host_word0_o   (host_word0),
      .host_word1_o   (host_word1),
      .host_c2_o      (c2),
      .host_c2_valid_o(c2_valid),
      .change_o       (change_unused)
  );

  // Per-TUG-3 views rebuilt from the update streams as the lane's publication composes them: slot AIS shows
  // as TU-3 AIS until the TUG-3's next update, and the monitor's defects are hidden under TU-3 AIS and LOP.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upd_seen <= '0;
      pend     <= '0;
      lvl_tim  <= '0;
      lvl_uneq <= '0;
      lvl_plm  <= '0;
      lvl_rdi  <= '0;
      exc      <= '0;
      deg      <= '0;
    end else begin
      if (upd_valid) begin
        upd_seen[upd_tug3]      <= 1'b1;
        upd_last_sts[upd_tug3]  <= upd_sts;
        upd_last_host[upd_tug3] <= upd_host;
      end
      for (int t = 0; t < int'(TUG3S); t++) begin
        if (slot_ais[t/3]) pend[t] <= 1'b1;
        else if (upd_valid && upd_ais && int'(upd_tug3) == t) pend[t] <= 1'b0;
      end
      if (pub_we) begin
        lvl_tim[pub_tug3]  <= pub_tim;
        lvl_uneq[pub_tug3] <= pub_uneq;
        lvl_plm[pub_tug3]  <= pub_plm;
        lvl_rdi[pub_tug3]  <= pub_rdi;
        exc[pub_tug3]      <= pub_exc;
        deg[pub_tug3]      <= pub_deg;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < int'(TUG3S); t++) begin
      sts_now[t]  = upd_seen[t] ? upd_last_sts[t] : '{ais: 1'b0, lop: 1'b1};
      host_now[t] = upd_seen[t] ? upd_last_host[t] : '{ais: 1'b0, lop: 1'b1};
      if (slot_ais[t/3] || pend[t]) begin
        sts_now[t]  = '{ais: 1'b1, lop: 1'b0};
        host_now[t] = '{ais: 1'b1, lop: 1'b0};
      end
    end
  end

  // the views are registered, as the lane's lookups are
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts      <= '0;
      host_sts <= '0;
    end else begin
      sts      <= sts_now;
      host_sts <= host_now;
    end
  end

  always_comb begin
    for (int t = 0; t < int'(TUG3S); t++) begin
      logic shown;
      shown   = !sts[t].ais && !sts[t].lop;
      tim[t]  = shown && lvl_tim[t] && cfg.tim_en;
      uneq[t] = shown && lvl_uneq[t];
      plm[t]  = shown && lvl_plm[t];
      rdi[t]  = shown && lvl_rdi[t];
    end
  end

  // both read ports swept, the trace whenever its port is free
  always_ff @(posedge clk) begin
    if (!play) begin
      sts_addr  <= '0;
      trace_idx <= '0;
    end else begin
      sts_addr <= (int'(sts_addr) == int'(TUG3S) - 1) ? '0 : sts_addr + 1'b1;
      if (trace_ready) trace_idx <= trace_idx + 1'b1;
    end
    sts_addr_q    <= sts_addr;
    trace_idx_q   <= trace_idx;
    trace_ready_q <= trace_ready;
  end

  // capture of everything the test compares
  always_ff @(posedge clk) begin
    if (capture != 0 && play && rst_n && $time > 0) begin
      if (vc3.valid) begin
        $fwrite(capture, "V %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", played, vc3.tug3, vc3.row,
                vc3.col, vc3.data, vc3.inc, vc3.dec, vc3.ndf, vc3.ptr);
      end
      if (vc3_out.valid) begin
        $fwrite(capture, "M %0d %0d %0d %0d %0d\n", played, vc3_out.tug3, vc3_out.row, vc3_out.col,
                vc3_out.data);
      end
      if (upd_valid && upd_inc) $fwrite(capture, "E %0d %0d inc\n", played, upd_tug3);
      if (upd_valid && upd_dec) $fwrite(capture, "E %0d %0d dec\n", played, upd_tug3);
      if (upd_valid && upd_ndf) $fwrite(capture, "E %0d %0d ndf\n", played, upd_tug3);
      for (int t = 0; t < int'(TUG3S); t++) begin
        if ({sts[t], host_sts[t]} != {sts_last[t], host_sts_last[t]}) begin
          $fwrite(capture, "S %0d %0d %0d %0d %0d %0d\n", played, t, sts[t].ais, sts[t].lop,
                  host_sts[t].ais, host_sts[t].lop);
        end
        if ({tim[t], uneq[t], plm[t], rdi[t]} != {tim_last[t], uneq_last[t], plm_last[t], rdi_last[t]}) begin
          $fwrite(capture, "D %0d %0d %0d %0d %0d %0d\n", played, t, tim[t], uneq[t], plm[t],
                  rdi[t]);
        end
        if ({exc[t], deg[t]} != {exc_last[t], deg_last[t]}) begin
          $fwrite(capture, "B %0d %0d %0d %0d\n", played, t, exc[t], deg[t]);
        end
      end
      if (cnt_valid) begin
        $fwrite(capture, "C %0d %0d %0d %0d %0d %0d\n", played, cnt_tug3, cnt_b3, cnt_b3_err,
                cnt_rei, cnt_rei_val);
      end
      if (trace_change) $fwrite(capture, "T %0d\n", played);
      if (trace_ready_q && played + 96 >= read_end && played + 8 < read_end) begin
        $fwrite(capture, "X %0d %0d %0d %0d\n", trace_idx_q, trace_byte, trace_valid, trace_long);
      end
      // the first read after a reset in mid-stream, addressed in the cycle the reset ends
      if (rst_n_q && !rst_n_qq) begin
        $fwrite(capture, "R %0d %0d %0d %0d %0d %0d\n", played, sts_addr_q, c2, c2_valid,
                trace_byte, trace_valid);
      end
      if (played + int'(TUG3S) + 8 >= length + TAIL && played + 8 < length + TAIL) begin
        $fwrite(capture, "L %0d %0d %0d\n", sts_addr_q, c2, c2_valid);
      end
    end
    rst_n_q       <= rst_n;
    rst_n_qq      <= rst_n_q;
    sts_last      <= sts;
    host_sts_last <= host_sts;
    exc_last      <= exc;
    deg_last      <= deg;
    tim_last      <= tim;
    uneq_last     <= uneq;
    plm_last      <= plm;
    rdi_last      <= rdi;
  end

  final begin
    if (capture != 0) $fclose(capture);
  end

endmodule
