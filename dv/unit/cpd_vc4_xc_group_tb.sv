module cpd_vc4_xc_group_tb
  import cpd_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                fs,
    input  logic                msp_east,
    input  cpd_xc_map_t [N-1:0] cfg_tx,
    input  cpd_xc_map_t [N-1:0] cfg_a,
    input  cpd_xc_map_t [N-1:0] cfg_b,
    output logic        [N-1:0] break_4c_tx,
    output logic        [N-1:0] break_4c_a,
    output logic        [N-1:0] break_4c_b,
    output logic        [N-1:0] break_16c_tx,
    output logic        [N-1:0] break_16c_a,
    output logic        [N-1:0] break_16c_b
);

  logic [N-1:0] break_4c [3];
  logic [N-1:0] break_16c[3];

  cpd_vc4_xc_group u_group (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_tx_i   (cfg_tx),
      .cfg_a_i    (cfg_a),
      .cfg_b_i    (cfg_b),
      .msp_east_i (msp_east),
      .fs_i       (fs),
      .break_4c_o (break_4c),
      .break_16c_o(break_16c)
  );

  assign break_4c_tx  = break_4c[0];
  assign break_4c_a   = break_4c[1];
  assign break_4c_b   = break_4c[2];
  assign break_16c_tx = break_16c[0];
  assign break_16c_a  = break_16c[1];
  assign break_16c_b  = break_16c[2];

endmodule
