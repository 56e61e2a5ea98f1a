module cpd_host_rxsec
  import cpd_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            rpt_valid_i[2],
    input  cpd_rx_report_t                  rpt_i      [2],
    input  cpd_j2_acc_t                     j2_i       [2],
    input  logic                            j2_lane_i,
    input  logic           [REG_ADDR_W-1:0] addr_i,
    input  logic                            write_i,
    input  logic                            rd_i,
    output logic                            hit_o,
    output logic           [REG_DATA_W-1:0] rdata_o,
    output logic           [           1:0] k_change_o,
    output logic           [           1:0] ow_change_o,
    output logic                            j2_change_o
);

  localparam int unsigned LINES = 2;

  typedef logic [15:0][7:0] trace_t;

  // values of the last report of each line
  logic   [ 7:0] rx_k1    [LINES];
  logic   [ 7:0] rx_k2    [LINES];
  logic   [ 3:0] rx_s1    [LINES];
  logic   [23:0] rx_ow    [LINES];
  trace_t        rx_j0    [LINES];
  trace_t        j0_buf   [LINES];
  trace_t        j2_buf;
  trace_t        j2_now;
  logic          j2_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ow_change_o <= '0;
      for (int l = 0; l < int'(LINES); l++) begin
        rx_k1[l] <= '0;
        rx_k2[l] <= '0;
        rx_s1[l] <= '0;
        rx_ow[l] <= '0;
        rx_j0[l] <= '0;
      end
    end else begin
      ow_change_o <= '0;
      for (int l = 0; l < int'(LINES); l++) begin
        if (rpt_valid_i[l]) begin
          rx_k1[l] <= rpt_i[l].k1;
          rx_k2[l] <= rpt_i[l].k2;
          rx_s1[l] <= rpt_i[l].s1;
          rx_j0[l] <= rpt_i[l].j0;
          if (rpt_i[l].ow_valid) begin
            rx_ow[l] <= {rpt_i[l].e2, rpt_i[l].f1, rpt_i[l].e1};
            ow_change_o[l] <= (rx_ow[l] != {rpt_i[l].e2, rpt_i[l].f1, rpt_i[l].e1});
          end
        end
      end
    end
  end

  // a report that changes RX_K raises the event even when its receiver saw no change, as after a receive reset
  always_comb begin
    for (int l = 0; l < int'(LINES); l++) begin
      k_change_o[l] = rpt_valid_i[l] && ({rpt_i[l].k2, rpt_i[l].k1} != {rx_k2[l], rx_k1[l]});
    end
  end

  // J2 of the selected lane
  assign j2_now   = j2_i[j2_lane_i].trace;
  assign j2_valid = j2_i[j2_lane_i].valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      j2_change_o <= 1'b0;
    end else begin
      j2_change_o <= j2_i[j2_lane_i].change;
    end
  end

  // register decode
  logic       is_line;
  logic       is_j2;
  logic       is_j2_sts;
  logic       line;
  logic [1:0] word;
  logic [5:0] offset;

  always_comb begin
    line = addr_i[6];
    offset = addr_i[5:0];
    word = addr_i[3:2];
    is_line   = (addr_i >= 16'h0A00) && (addr_i <= 16'h0A7C) &&
        ((offset <= 6'h08) || (offset >= 6'h10 && offset <= 6'h1C));
    is_j2 = (addr_i >= 16'h0A80) && (addr_i <= 16'h0A8C);
    is_j2_sts = (addr_i == 16'h0A90);

    hit_o = (is_line || is_j2 || is_j2_sts) && !write_i;
    rdata_o = '0;
    if (is_line) begin
      case (offset)
        6'h00:   rdata_o = {16'b0, rx_k2[line], rx_k1[line]};
        6'h04:   rdata_o = {28'b0, rx_s1[line]};
        6'h08:   rdata_o = {8'b0, rx_ow[line]};
        6'h10:   rdata_o = rx_j0[line][3:0];
        default: rdata_o = j0_buf[line][word*4+:4];
      endcase
    end else if (is_j2) begin
      rdata_o = (word == '0) ? j2_now[3:0] : j2_buf[word*4+:4];
    end else if (is_j2_sts) begin
      rdata_o = {31'b0, j2_valid};
    end
  end

  // a read of word 0 fixes the trace that words 1 to 3 return
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      j2_buf <= '0;
      for (int l = 0; l < int'(LINES); l++) j0_buf[l] <= '0;
    end else if (rd_i && hit_o && (word == '0)) begin
      if (is_line && offset == 6'h10) j0_buf[line] <= rx_j0[line];
      if (is_j2) j2_buf <= j2_now;
    end
  end

`ifndef SYNTHESIS
  logic [1:0] ow_report_q;

  always_ff @(posedge clk) begin
    for (int l = 0; l < int'(LINES); l++) begin
      ow_report_q[l] <= rpt_valid_i[l] && rpt_i[l].ow_valid;
    end
  end

  a_ow_change_needs_report :
  assert property (@(posedge clk) disable iff (!rst_n) (ow_change_o & ~ow_report_q) == '0);
`endif

endmodule
