module cpd_host_cfg
  import cpd_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic     [REG_ADDR_W-1:0] addr_i,
    input  logic                      we_i,
    input  logic     [REG_DATA_W-1:0] wdata_i,
    input  logic                      flip_i,
    output logic                      wr_hit_o,
    output logic                      rd_hit_o,
    output logic     [REG_DATA_W-1:0] rdata_o,
    output cpd_cfg_t                  active_o
);

  localparam logic [REG_ADDR_W-1:0] ACTIVE_OFFSET = 16'h0400;
  localparam logic [REG_ADDR_W-1:0] CFG_FIRST = 16'h0100;
  localparam logic [REG_ADDR_W-1:0] CFG_LAST = 16'h02FC;

  typedef logic [REG_ADDR_W-1:0] addr_t;
  typedef logic [REG_DATA_W-1:0] data_t;

  cpd_cfg_t shadow;
  cpd_cfg_t active;
  logic     wr_valid;
  cpd_cfg_t wr_next;
  logic     rd_valid;
  data_t    rd_data;
  addr_t    rd_addr;
  cpd_cfg_t rd_src;

  // the shared decode produces both directions, each side keeps one
  /* verilator lint_off UNUSEDSIGNAL */
  data_t    wr_unused;
  cpd_cfg_t rd_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  // one decode serves both directions; the write side returns the updated struct
  function automatic void cfg_access(input cpd_cfg_t c, input addr_t a, input data_t wd,
                                     output logic valid, output data_t rd, output cpd_cfg_t nc);
    int unsigned line;
    int unsigned word;
    int unsigned slot;
    valid = 1'b1;
    rd = '0;
    nc = c;
    line = int'(a[5]);
    word = int'(a[3:2]);
    slot = int'(a[5:2]);
    if (a == 16'h0100) begin
      rd = {
        c.framer.los_bits, c.framer.lof_clr, c.framer.lof_set, c.framer.if_good, c.framer.oof_bad
      };
      {nc.framer.los_bits, nc.framer.lof_clr, nc.framer.lof_set, nc.framer.if_good,
       nc.framer.oof_bad} = wd;
    end else if (a == 16'h0104) begin
      rd = {6'b0, c.rxsoh.b2_deg_thr, 6'b0, c.rxsoh.b2_exc_thr};
      nc.rxsoh.b2_exc_thr = wd[9:0];
      nc.rxsoh.b2_deg_thr = wd[25:16];
    end else if (a == 16'h0108) begin
      rd = {23'b0, c.rxsoh.j0_tim_en, 4'b0, c.rxsoh.b2_window};
      nc.rxsoh.b2_window = wd[3:0];
      nc.rxsoh.j0_tim_en = wd[8];
    end else if (a >= 16'h0110 && a <= 16'h012C) begin
      rd = c.rxline[line].j0_exp[word*4+:4];
      nc.rxline[line].j0_exp[word*4+:4] = wd;
    end else if (a >= 16'h0140 && a <= 16'h01BC) begin
      line = int'(a[7]);
      case (a[5:0])
        6'h00: begin
          rd = {
            20'b0,
            c.txport[line].s1,
            3'b0,
            c.txport[line].b2_inv,
            c.txport[line].b1_inv,
            c.txport[line].auto_ms_rdi,
            c.txport[line].force_ms_rdi,
            c.txport[line].force_ms_ais
          };
          nc.txport[line].force_ms_ais = wd[0];
          nc.txport[line].force_ms_rdi = wd[1];
          nc.txport[line].auto_ms_rdi = wd[2];
          nc.txport[line].b1_inv = wd[3];
          nc.txport[line].b2_inv = wd[4];
          nc.txport[line].s1 = wd[11:8];
        end
        6'h04: begin
          rd = {16'b0, c.txport[line].k2, c.txport[line].k1};
          nc.txport[line].k1 = wd[7:0];
          nc.txport[line].k2 = wd[15:8];
        end
        6'h08: begin
          rd = {8'b0, c.txport[line].e2, c.txport[line].f1, c.txport[line].e1};
          nc.txport[line].e1 = wd[7:0];
          nc.txport[line].f1 = wd[15:8];
          nc.txport[line].e2 = wd[23:16];
        end
        6'h10, 6'h14, 6'h18, 6'h1C: begin
          rd = c.txport[line].j0[word*4+:4];
          nc.txport[line].j0[word*4+:4] = wd;
        end
        default: valid = 1'b0;
      endcase
    end else if (a == 16'h01C0) begin
      rd = {
        12'b0,
        c.ho.j1_len64,
        c.ho.ais_on_uneq,
        c.ho.ais_on_tim,
        c.ho.tim_en,
        c.ho.c2_exp,
        c.ho.c2_tx
      };
      nc.ho.c2_tx = wd[7:0];
      nc.ho.c2_exp = wd[15:8];
      nc.ho.tim_en = wd[16];
      nc.ho.ais_on_tim = wd[17];
      nc.ho.ais_on_uneq = wd[18];
      nc.ho.j1_len64 = wd[19];
    end else if (a == 16'h01C4) begin
      rd = REG_DATA_W'(c.ho.b3_inv);
      nc.ho.b3_inv = wd[N-1:0];
    end else if (a == 16'h01D0) begin
      rd = {25'b0, c.msp.cmd, 1'b0, c.msp.revertive, c.msp.work_east, c.msp.enable};
      nc.msp.enable = wd[0];
      nc.msp.work_east = wd[1];
      nc.msp.revertive = wd[2];
      nc.msp.cmd = cpd_msp_cmd_e'(wd[6:4]);
    end else if (a == 16'h01E4) begin
      rd = REG_DATA_W'(c.msp.wtr_frames);
      nc.msp.wtr_frames = wd[MSP_WTR_W-1:0];
    end else if (a == 16'h01D4) begin
      rd = {
        8'b0,
        c.lo.deg_thr,
        c.lo.exc_thr,
        1'b0,
        c.lo.ais_on_uneq,
        c.lo.ais_on_tim,
        c.lo.tim_en,
        1'b0,
        c.lo.v5_label_exp
      };
      nc.lo.v5_label_exp = wd[2:0];
      nc.lo.tim_en = wd[4];
      nc.lo.ais_on_tim = wd[5];
      nc.lo.ais_on_uneq = wd[6];
      nc.lo.exc_thr = wd[15:8];
      nc.lo.deg_thr = wd[23:16];
    end else if (a == 16'h01D8) begin
      rd = {21'b0, c.sncp.tim_sf, c.sncp.sd_enable, c.sncp.revertive, 8'b0};
      nc.sncp.revertive = wd[8];
      nc.sncp.sd_enable = wd[9];
      nc.sncp.tim_sf = wd[10];
    end else if (a == 16'h01E8) begin
      rd = REG_DATA_W'(c.sncp.holdoff_frames);
      nc.sncp.holdoff_frames = wd[SNCP_HOLDOFF_W-1:0];
    end else if (a == 16'h01EC) begin
      rd = REG_DATA_W'(c.sncp.wtr_frames);
      nc.sncp.wtr_frames = wd[SNCP_WTR_W-1:0];
    end else if (a == 16'h01DC) begin
      rd = {
        c.desync.acq_ki_shift,
        c.desync.acq_kp_shift,
        c.desync.ki_shift,
        c.desync.kp_shift,
        c.desync.acq_frames,
        5'b0,
        c.desync.leak_rate
      };
      nc.desync.leak_rate = wd[2:0];
      nc.desync.acq_frames = wd[15:8];
      nc.desync.kp_shift = wd[19:16];
      nc.desync.ki_shift = wd[23:20];
      nc.desync.acq_kp_shift = wd[27:24];
      nc.desync.acq_ki_shift = wd[31:28];
    end else if (a == 16'h01E0) begin
      rd = {24'b0, c.mapper.loss_visits};
      nc.mapper.loss_visits = wd[7:0];
    end else if (a == 16'h01F0) begin
      rd = {
        15'b0,
        c.lo.j2_sel.lane,
        4'b0,
        c.lo.j2_sel.slot,
        1'b0,
        c.lo.j2_sel.k,
        c.lo.j2_sel.l,
        c.lo.j2_sel.m
      };
      nc.lo.j2_sel.m = wd[1:0];
      nc.lo.j2_sel.l = wd[4:2];
      nc.lo.j2_sel.k = wd[6:5];
      nc.lo.j2_sel.slot = wd[11:8];
      nc.lo.j2_sel.lane = wd[16];
    end else if (a == 16'h01F4) begin
      rd = {31'b0, c.vc3.j1_len64};
      nc.vc3.j1_len64 = wd[0];
    end else if (a >= 16'h0200 && a <= 16'h02BC && slot < N) begin
      case (a[7:6])
        2'b00: begin
          rd = {20'b0, 4'(c.xc_tx[slot].slot), 5'b0, c.xc_tx[slot].src};
          nc.xc_tx[slot].src = cpd_xc_src_e'(wd[2:0]);
          nc.xc_tx[slot].slot = slot_t'(wd[11:8]);
        end
        2'b01: begin
          rd = {20'b0, 4'(c.xc_a[slot].slot), 5'b0, c.xc_a[slot].src};
          nc.xc_a[slot].src = cpd_xc_src_e'(wd[2:0]);
          nc.xc_a[slot].slot = slot_t'(wd[11:8]);
        end
        default: begin
          rd = {20'b0, 4'(c.xc_b[slot].slot), 5'b0, c.xc_b[slot].src};
          nc.xc_b[slot].src = cpd_xc_src_e'(wd[2:0]);
          nc.xc_b[slot].slot = slot_t'(wd[11:8]);
        end
      endcase
    end else begin
      valid = 1'b0;
    end
  endfunction

  // write side works on the shadow copy
  always_comb begin
    cfg_access(shadow, addr_i, wdata_i, wr_valid, wr_unused, wr_next);
  end

  // read side, the active copy answers at offset 0x0400
  always_comb begin
    if (addr_i >= CFG_FIRST + ACTIVE_OFFSET && addr_i <= CFG_LAST + ACTIVE_OFFSET) begin
      rd_addr = addr_i - ACTIVE_OFFSET;
      rd_src  = active;
    end else begin
      rd_addr = addr_i;
      rd_src  = shadow;
    end
    cfg_access(rd_src, rd_addr, '0, rd_valid, rd_data, rd_unused);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow <= CFG_RESET;
      active <= CFG_RESET;
    end else begin
      if (we_i && wr_valid) begin
        shadow <= wr_next;
      end
      if (flip_i) begin
        active <= shadow;
      end
    end
  end

  assign wr_hit_o = wr_valid && (addr_i >= CFG_FIRST) && (addr_i <= CFG_LAST);
  assign rd_hit_o = rd_valid && (rd_addr >= CFG_FIRST) && (rd_addr <= CFG_LAST);
  assign rdata_o  = rd_data;
  assign active_o = active;

`ifndef SYNTHESIS
  a_no_write_and_flip :
  assert property (@(posedge clk) disable iff (!rst_n) !(we_i && flip_i));
  a_active_only_on_flip :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(flip_i) |-> $stable(active));
`endif

endmodule
