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

  logic          [ WORD_W-1:0] stream         [     DEPTH];
  word_t                       word;
  byte_t                       expected       [1 << EXP_W];
  int unsigned                 length;
  int                          capture;
  cpd_cfg_lo_t                 cfg;
  tug3_t                       trace_sel;
  int unsigned                 trace_read;
  int unsigned                 read_end;

  cpd_tx_beat_t                beat;
  cpd_vc3_beat_t               vc3;
  logic                        vc3_fs;
  cpd_vc3_beat_t               vc3_out;
  cpd_tu3_sts_t  [  TUG3S-1:0] sts;
  cpd_tu3_sts_t  [  TUG3S-1:0] host_sts;
  cpd_tu3_sts_t  [  TUG3S-1:0] sts_last;
  cpd_tu3_sts_t  [  TUG3S-1:0] host_sts_last;
  logic          [  TUG3S-1:0] ptr_inc;
  logic          [  TUG3S-1:0] ptr_dec;
  logic          [  TUG3S-1:0] ptr_ndf;
  logic                        exp_re;
  logic          [  EXP_W-1:0] exp_addr;
  byte_t                       exp_byte;
  logic                        cnt_valid;
  tug3_t                       cnt_tug3;
  logic                        cnt_b3;
  logic          [        3:0] cnt_b3_err;
  logic                        cnt_rei;
  logic          [        3:0] cnt_rei_val;
  logic          [  TUG3S-1:0] tim;
  logic          [  TUG3S-1:0] uneq;
  logic          [  TUG3S-1:0] plm;
  logic          [  TUG3S-1:0] rdi;
  logic          [  TUG3S-1:0] exc;
  logic          [  TUG3S-1:0] deg;
  logic          [  TUG3S-1:0] squelch;
  logic          [  TUG3S-1:0] exc_last;
  logic          [  TUG3S-1:0] deg_last;
  logic          [  TUG3S-1:0] tim_last;
  logic          [  TUG3S-1:0] uneq_last;
  logic          [  TUG3S-1:0] plm_last;
  logic          [  TUG3S-1:0] rdi_last;
  tug3_t                       sts_addr;
  tug3_t                       sts_addr_q;
  byte_t                       c2;
  logic                        c2_valid;
  logic          [TRACE_W-1:0] trace_idx;
  logic          [TRACE_W-1:0] trace_idx_q;
  logic                        trace_ready;
  logic                        trace_ready_q;
  byte_t                       trace_byte;
  logic                        trace_valid;
  logic                        trace_long;
  logic                        trace_change;

  // reset held from time zero, since input ports start with random values, and again where the stream
  // asks for it
  logic                        rst_n;
  logic                        rst_n_q;
  logic                        rst_n_qq;
  logic                        started = 1'b0;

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
    cfg = '0;
    if ($value$plusargs("tim_en=%d", value)) cfg.tim_en = value[0];
    if ($value$plusargs("ais_on_tim=%d", value)) cfg.ais_on_tim = value[0];
    if ($value$plusargs("ais_on_uneq=%d", value)) cfg.ais_on_uneq = value[0];
    if ($value$plusargs("exc_thr=%d", value)) cfg.exc_thr = 8'(value);
    if ($value$plusargs("deg_thr=%d", value)) cfg.deg_thr = 8'(value);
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

  cpd_lo_tu3 u_tu3 (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat_i       (beat),
      .ho_squelch_i (word.squelch),
      .line_source_i(word.line),
      .arm_i        (word.arm),
      .vc3_o        (vc3),
      .fs_o         (vc3_fs),
      .sts_o        (sts),
      .host_sts_o   (host_sts),
      .ptr_inc_o    (ptr_inc),
      .ptr_dec_o    (ptr_dec),
      .ptr_ndf_o    (ptr_ndf)
  );

  always_ff @(posedge clk) begin
    exp_byte <= exp_re ? expected[exp_addr] : 8'hXX;
  end

  cpd_lo_vc3_mon u_mon (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_i         (cfg),
      .j1_len64_i    (word.len64),
      .vc3_i         (vc3),
      .fs_i          (vc3_fs),
      .frame_i       (word.frame),
      .tu3_sts_i     (sts),
      .exp_re_o      (exp_re),
      .exp_addr_o    (exp_addr),
      .exp_i         (exp_byte),
      .vc3_o         (vc3_out),
      .cnt_valid_o   (cnt_valid),
      .cnt_tug3_o    (cnt_tug3),
      .cnt_b3_o      (cnt_b3),
      .cnt_b3_err_o  (cnt_b3_err),
      .cnt_rei_o     (cnt_rei),
      .cnt_rei_val_o (cnt_rei_val),
      .tim_o         (tim),
      .uneq_o        (uneq),
      .plm_o         (plm),
      .rdi_o         (rdi),
      .exc_o         (exc),
      .deg_o         (deg),
      .squelch_o     (squelch),
      .sts_addr_i    (sts_addr),
      .c2_o          (c2),
      .c2_valid_o    (c2_valid),
      .trace_sel_i   (trace_sel),
      .trace_idx_i   (trace_idx),
      .trace_ready_o (trace_ready),
      .trace_byte_o  (trace_byte),
      .trace_valid_o (trace_valid),
      .trace_long_o  (trace_long),
      .trace_change_o(trace_change)
  );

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
      for (int t = 0; t < int'(TUG3S); t++) begin
        if (ptr_inc[t]) $fwrite(capture, "E %0d %0d inc\n", played, t);
        if (ptr_dec[t]) $fwrite(capture, "E %0d %0d dec\n", played, t);
        if (ptr_ndf[t]) $fwrite(capture, "E %0d %0d ndf\n", played, t);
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
