module cpd_vc4_xc_tb
  import cpd_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  cpd_xc_map_t  [        N-1:0] cfg_tx,
    input  cpd_xc_map_t  [        N-1:0] cfg_a,
    input  cpd_xc_map_t  [        N-1:0] cfg_b,
    input  logic                         msp_enable,
    input  logic                         msp_work_east,
    input  logic                         msp_revertive,
    input  logic         [MSP_WTR_W-1:0] msp_wtr,
    input  logic         [          2:0] msp_cmd,
    input  logic         [          1:0] sf,
    input  logic         [          1:0] sd,
    input  logic         [    PTR_W-1:0] ptr_w,
    input  logic         [    PTR_W-1:0] ptr_e,
    input  logic         [    PTR_W-1:0] ptr_a,
    input  logic         [        N-1:0] ais_w,
    input  logic         [        N-1:0] ais_e,
    input  logic         [        N-1:0] ais_a,
    input  logic         [        N-1:0] sq_w,
    input  logic         [        N-1:0] sq_e,
    input  logic         [        N-1:0] sq_a,
    output logic                         fs,
    output logic         [  FRAME_W-1:0] frame,
    output cpd_tx_beat_t                 tx,
    output cpd_tx_beat_t                 a,
    output cpd_tx_beat_t                 b,
    output cpd_xc_from_t                 a_from,
    output cpd_xc_from_t                 b_from,
    output logic                         msp_east,
    output logic                         msp_switch
);

  cpd_tx_time_t tm;
  cpd_tx_beat_t west;
  cpd_tx_beat_t east;
  cpd_tx_beat_t add;
  cpd_cfg_msp_t msp;

  // one VC-4 byte of a source, pointer ptr, data a function of where it sits in its VC-4
  function automatic cpd_tx_beat_t source(int id, logic [PTR_W-1:0] ptr, logic ais, logic squelch,
                                          cpd_tx_time_t t);
    cpd_tx_beat_t x;
    int grp;
    int row;
    int idx;
    int offset;
    int vframe;
    int vrow;
    int vcol;
    x = '0;
    x.pos = t.pos;
    grp = int'(t.pos.col) / int'(N);
    row = int'(t.pos.row);
    if (grp < 9 && row != 3) begin
      x.soh  = 1'b1;
      x.data = 8'((id * 97) ^ (row * 13) ^ int'(t.pos.col));
      return x;
    end
    x.side.squelch = squelch;
    if (ais) begin
      x.hptr = (grp < 9);
      x.data = 8'hFF;
      x.side.au_ais = 1'b1;
      return x;
    end
    if (grp < 9) begin
      x.hptr = 1'b1;
      case (grp)
        0: x.data = {NDF_NORMAL, 2'b10, ptr[9:8]};
        1, 2: x.data = H1_FIXED_Y;
        3: x.data = ptr[7:0];
        4, 5: x.data = H2_FIXED_ONES;
        default: x.data = 8'h00;
      endcase
      return x;
    end
    idx = ((row + 6) % 9) * 261 + (grp - 9);
    offset = idx - 3 * int'(ptr);
    vframe = (row >= 3) ? int'(t.frame) : int'(16'(t.frame - 1'b1));
    if (offset < 0) begin
      offset = offset + 2349;
      vframe = int'(16'(vframe - 1));
    end
    vrow = offset / 261;
    vcol = offset % 261;
    x.pl = 1'b1;
    x.j1 = (offset == 0);
    x.side.vc4_col = vc4_col_t'(vcol);
    x.side.vc4_row = row_t'(vrow);
    x.side.mf_valid = 1'b1;
    x.side.mf = 2'(vframe);
    x.data = 8'((id * 61) ^ (int'(t.pos.slot) * 37) ^ (vrow * 11) ^ (vcol * 3) ^ (vframe * 5) ^
                (vcol >> 3));
    return x;
  endfunction

  cpd_tx_timing u_timing (
      .clk  (clk),
      .rst_n(rst_n),
      .tm_o (tm)
  );

  always_comb begin
    west = source(1, ptr_w, ais_w[tm.pos.slot], sq_w[tm.pos.slot], tm);
    east = source(2, ptr_e, ais_e[tm.pos.slot], sq_e[tm.pos.slot], tm);
    add = source(3, ptr_a, ais_a[tm.pos.slot], sq_a[tm.pos.slot], tm);
    msp = '0;
    msp.enable = msp_enable;
    msp.work_east = msp_work_east;
    msp.revertive = msp_revertive;
    msp.wtr_frames = msp_wtr;
    msp.cmd = cpd_msp_cmd_e'(msp_cmd);
  end

  cpd_vc4_xc u_xc (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_tx_i    (cfg_tx),
      .cfg_a_i     (cfg_a),
      .cfg_b_i     (cfg_b),
      .cfg_msp_i   (msp),
      .tm_i        (tm),
      .west_i      (west),
      .east_i      (east),
      .add_i       (add),
      .sf_i        (sf),
      .sd_i        (sd),
      .break_4c_i  ('{default: '0}),
      .break_16c_i ('{default: '0}),
      .tx_o        (tx),
      .a_o         (a),
      .b_o         (b),
      .a_from_o    (a_from),
      .b_from_o    (b_from),
      .msp_east_o  (msp_east),
      .msp_switch_o(msp_switch)
  );

  assign fs = tm.pos.fs;
  assign frame = tm.frame;

endmodule
