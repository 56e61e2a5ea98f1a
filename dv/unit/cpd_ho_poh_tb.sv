module cpd_ho_poh_tb
  import cpd_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic        [      7:0] c2_tx,
    input  logic        [      7:0] c2_exp,
    input  logic                    tim_en,
    input  logic                    ais_on_tim,
    input  logic                    ais_on_uneq,
    input  logic                    j1_len64,
    input  logic        [    N-1:0] b3_inv,
    input  cpd_xc_map_t [    N-1:0] xc_a,
    input  logic                    msp_east,
    input  logic                    commit,
    output logic                    commit_busy,
    input  logic                    req_valid,
    input  logic                    req_write,
    input  logic        [TBL_W-1:0] req_tbl,
    input  logic        [     15:0] req_index,
    input  logic        [     31:0] req_wdata,
    output logic                    rsp_ready,
    output logic                    rsp_err,
    output logic        [     31:0] rsp_rdata,
    input  logic                    inj_we,
    input  logic        [      2:0] inj_idx,
    input  logic        [     46:0] inj_word,
    output logic                    out_fs,
    output logic        [     15:0] cur_frame,
    output logic        [     15:0] snap_frame,
    output logic        [N*9*8-1:0] poh_snap,
    output logic        [ N*16-1:0] ptr_snap,
    output logic        [  N*4-1:0] ann_snap,
    output logic        [  N*4-1:0] ann_end_snap,
    output cpd_ho_sts_t [    N-1:0] sts0,
    output cpd_ho_sts_t [    N-1:0] sts1,
    output cpd_ho_cnt_t [    N-1:0] cnt0_snap,
    output cpd_ho_cnt_t [    N-1:0] cnt1_snap,
    output logic        [     15:0] cnt0_frames,
    output logic                    mon_fs,
    output logic                    mon_pl,
    output logic        [     15:0] mon_slot,
    output logic                    mon_squelch
);

  typedef struct packed {
    logic             valid;
    logic [1:0]       lines;
    logic [15:0]      frame;
    logic [ROW_W-1:0] row;
    logic [15:0]      col;
    logic [7:0]       mask;
  } inj_t;

  cpd_tx_time_t             tm;
  cpd_tx_beat_t             src;
  cpd_tx_beat_t             gen_out;
  cpd_tx_beat_t             mon_in      [2];
  cpd_tx_beat_t             mon_out     [2];
  cpd_cfg_ho_t              cfg;
  cpd_ho_sts_t  [    N-1:0] sts         [2];
  logic                     cnt_valid   [2];
  cpd_ho_cnt_t  [    N-1:0] cnt         [2];
  cpd_reg_req_t             req;
  cpd_reg_rsp_t             rsp;
  cpd_reg_req_t             exp_req     [2];
  cpd_reg_rsp_t             exp_rsp     [2];
  logic                     exp_busy    [2];
  inj_t                     inj         [8];
  logic         [     15:0] frame;
  logic         [N*9*8-1:0] poh_cap;
  logic         [ N*16-1:0] ptr_cap;
  logic         [  N*4-1:0] ann_cap;
  logic         [  N*4-1:0] ann_end_cap;

  cpd_tx_timing u_timing (
      .clk  (clk),
      .rst_n(rst_n),
      .tm_o (tm)
  );

  // add stream as the mapper would hand it over, pointer 522
  always_comb begin
    int grp;
    int c;
    int r;
    grp = int'(tm.pos.col) / int'(N);
    c = int'(tm.pos.col);
    r = int'(tm.pos.row);
    src = '0;
    src.pos = tm.pos;
    if (grp < 9) begin
      src.soh  = (r != 3);
      src.hptr = (r == 3);
    end else begin
      src.pl = 1'b1;
      src.j1 = (r == 0) && (grp == 9);
      src.side.vc4_col = vc4_col_t'(grp - 9);
      src.side.vc4_row = tm.pos.row;
      src.side.mf_valid = 1'b1;
      src.side.mf = tm.mf;
      src.data = (grp == 9) ? 8'hA5 : 8'(((c * 7) ^ (r * 29) ^ (int'(tm.frame) * 53) ^ (c >> 4)));
    end
  end

  always_comb begin
    cfg = '0;
    cfg.c2_tx = c2_tx;
    cfg.c2_exp = c2_exp;
    cfg.tim_en = tim_en;
    cfg.ais_on_tim = ais_on_tim;
    cfg.ais_on_uneq = ais_on_uneq;
    cfg.j1_len64 = j1_len64;
    cfg.b3_inv = b3_inv;
    req.valid = req_valid;
    req.write = req_write;
    req.tbl = req_tbl;
    req.index = req_index;
    req.wdata = req_wdata;
  end

  assign rsp_ready = rsp.ready;
  assign rsp_err   = rsp.err;
  assign rsp_rdata = rsp.rdata;

  cpd_ho_pohgen u_gen (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_i        (cfg),
      .cfg_xc_a_i   (xc_a),
      .msp_east_i   (msp_east),
      .ho_sts_i     (sts),
      .cnt_valid_i  (cnt_valid),
      .cnt_i        (cnt),
      .commit_i     (commit),
      .commit_busy_o(commit_busy),
      .reg_req_i    (req),
      .reg_rsp_o    (rsp),
      .exp_req_o    (exp_req),
      .exp_rsp_i    (exp_rsp),
      .exp_busy_i   (exp_busy),
      .beat_i       (src),
      .beat_o       (gen_out)
  );

  // error injection between the generator and each monitor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 8; i++) inj[i] <= '0;
    end else if (inj_we) begin
      inj[inj_idx] <= inj_t'(inj_word);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame <= 16'hFFFF;
    end else if (gen_out.pos.fs) begin
      frame <= frame + 1'b1;
    end
  end

  for (genvar l = 0; l < 2; l++) begin : g_mon
    always_comb begin
      logic [15:0] cur;
      cur = gen_out.pos.fs ? frame + 1'b1 : frame;
      mon_in[l] = gen_out;
      for (int i = 0; i < 8; i++) begin
        if (inj[i].valid && inj[i].lines[l] && (inj[i].frame == cur || inj[i].frame == 16'hFFFF) && inj[i].row == gen_out.pos.row &&
            inj[i].col == 16'(gen_out.pos.col)) begin
          mon_in[l].data = mon_in[l].data ^ inj[i].mask;
        end
      end
    end

    cpd_ho_pohmon u_mon (
        .clk        (clk),
        .rst_n      (rst_n),
        .cfg_i      (cfg),
        .beat_i     (mon_in[l]),
        .beat_o     (mon_out[l]),
        .sts_o      (sts[l]),
        .cnt_valid_o(cnt_valid[l]),
        .cnt_o      (cnt[l]),
        .commit_i   (commit),
        .exp_req_i  (exp_req[l]),
        .exp_rsp_o  (exp_rsp[l]),
        .exp_busy_o (exp_busy[l])
    );
  end

  assign sts0 = sts[0];
  assign sts1 = sts[1];
  assign out_fs = gen_out.pos.fs;
  assign mon_fs = mon_out[0].pos.fs;
  assign mon_pl = mon_out[0].pl || mon_out[0].hptr;
  assign mon_slot = 16'(mon_out[0].pos.slot);
  assign mon_squelch = mon_out[0].side.squelch;
  assign cur_frame = frame;

  // per-frame snapshots for the testbench
  always_ff @(posedge clk) begin
    if (gen_out.pl && gen_out.side.vc4_col == '0 && gen_out.side.vc4_row < ROW_W'(9)) begin
      poh_cap[(int'(gen_out.pos.slot)*9+int'(gen_out.side.vc4_row))*8+:8] <= gen_out.data;
    end
    if (gen_out.hptr && gen_out.pos.col < COL_W'(N)) begin
      ptr_cap[int'(gen_out.pos.slot)*16+:8] <= gen_out.data;
    end
    if (gen_out.hptr && gen_out.pos.col >= COL_W'(3 * N) && gen_out.pos.col < COL_W'(4 * N)) begin
      ptr_cap[int'(gen_out.pos.slot)*16+8+:8] <= gen_out.data;
    end
  end

  always_ff @(posedge clk) begin
    if (mon_out[0].pl && mon_out[0].j1) begin
      ann_cap[int'(mon_out[0].pos.slot)*4+:4] <= {
        mon_out[0].side.squelch, mon_out[0].side.mf_valid, mon_out[0].side.mf
      };
    end
    if (mon_out[0].pl && mon_out[0].side.vc4_col == '0 && mon_out[0].side.vc4_row == ROW_W'(8)) begin
      ann_end_cap[int'(mon_out[0].pos.slot)*4+:4] <= {
        mon_out[0].side.squelch, mon_out[0].side.mf_valid, mon_out[0].side.mf
      };
    end
  end

  always_ff @(posedge clk) begin
    if (gen_out.pos.fs) begin
      poh_snap   <= poh_cap;
      ptr_snap   <= ptr_cap;
      snap_frame <= frame;
    end
    if (mon_out[0].pos.fs) begin
      ann_snap     <= ann_cap;
      ann_end_snap <= ann_end_cap;
    end
    if (cnt_valid[0]) cnt0_snap <= cnt[0];
    if (cnt_valid[1]) cnt1_snap <= cnt[1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt0_frames <= '0;
    end else if (cnt_valid[0]) begin
      cnt0_frames <= cnt0_frames + 1'b1;
    end
  end

endmodule
