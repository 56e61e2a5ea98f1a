module cpd_vc4_xc_group
  import cpd_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // groups exist only in the large build
    input  logic                clk,
    input  logic                rst_n,
    input  cpd_xc_map_t [N-1:0] cfg_tx_i,
    input  cpd_xc_map_t [N-1:0] cfg_a_i,
    input  cpd_xc_map_t [N-1:0] cfg_b_i,
    input  logic                msp_east_i,
    input  logic                fs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [N-1:0] break_4c_o [3],
    output logic        [N-1:0] break_16c_o[3]
);

  localparam int unsigned OUTPUTS = 3;
  localparam int unsigned LINES = 2;
  localparam int unsigned AUGS = 4;
  localparam int unsigned GROUP_SLOTS = 16;

  if (N != GROUP_SLOTS) begin : g_none

    for (genvar o = 0; o < int'(OUTPUTS); o++) begin : g_out
      assign break_4c_o[o]  = '0;
      assign break_16c_o[o] = '0;
    end

  end else begin : g_groups

    localparam int unsigned MEMBERS = GROUP_SLOTS / AUGS;

    typedef enum logic [1:0] {
      LINE_NONE = 2'd0,
      LINE_WEST = 2'd1,
      LINE_EAST = 2'd2
    } line_e;

    typedef struct packed {
      line_e line;
      slot_t slot;
    } take_t;

    function automatic take_t resolve(cpd_xc_map_t m, logic east);
      take_t t;
      t.slot = m.slot;
      case (m.src)
        XC_WEST: t.line = LINE_WEST;
        XC_EAST: t.line = LINE_EAST;
        XC_MSP:  t.line = east ? LINE_EAST : LINE_WEST;
        default: t.line = LINE_NONE;
      endcase
      return t;
    endfunction

    take_t                      take_q      [OUTPUTS][    N];
    logic  [OUTPUTS-1:0][N-1:0] grid_next;
    logic  [OUTPUTS-1:0][N-1:0] whole_next;
    logic  [OUTPUTS-1:0][N-1:0] grid_q;
    logic  [OUTPUTS-1:0][N-1:0] whole_q;
    logic  [OUTPUTS-1:0][N-1:0] break_4c_q;
    logic  [OUTPUTS-1:0][N-1:0] break_16c_q;
    logic                       whole       [OUTPUTS][LINES];
    logic                       rd_fs;

    // stage 1, resolved sources
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int o = 0; o < int'(OUTPUTS); o++) begin
          for (int s = 0; s < int'(N); s++) take_q[o][s] <= '{line: LINE_NONE, slot: '0};
        end
      end else begin
        for (int s = 0; s < int'(N); s++) begin
          take_q[0][s] <= resolve(cfg_tx_i[s], msp_east_i);
          take_q[1][s] <= resolve(cfg_a_i[s], msp_east_i);
          take_q[2][s] <= resolve(cfg_b_i[s], msp_east_i);
        end
      end
    end

    // stage 2, whole lines and AUG-4 grids carried in order
    always_comb begin
      for (int o = 0; o < int'(OUTPUTS); o++) begin
        for (int l = 0; l < int'(LINES); l++) begin
          whole[o][l] = 1'b1;
          for (int s = 0; s < int'(N); s++) begin
            if (take_q[o][s].line != line_e'(l + 1) || take_q[o][s].slot != slot_t'(s))
              whole[o][l] = 1'b0;
          end
        end

        for (int j = 0; j < int'(N); j++) begin
          take_t t;
          int unsigned a;
          int unsigned b;
          t = take_q[o][j];
          a = int'(t.slot) % AUGS;
          b = j % AUGS;
          grid_next[o][j] = 1'b1;
          for (int i = 0; i < int'(MEMBERS); i++) begin
            take_t entry;
            entry = take_q[o][b+AUGS*i];
            if (entry.line != t.line || entry.slot != slot_t'(a + AUGS * i)) grid_next[o][j] = 1'b0;
          end
          whole_next[o][j] = 1'b1;
          if (t.line == LINE_NONE) begin
            grid_next[o][j] = 1'b1;
          end else begin
            whole_next[o][j] = whole[o][int'(t.line)-1];
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grid_q  <= '0;
        whole_q <= '0;
      end else begin
        grid_q  <= grid_next;
        whole_q <= whole_next;
      end
    end

    // held for one output frame, from the read-side frame start of the cross-connect
    cpd_pipe #(
        .T    (logic),
        .DEPTH(N)
    ) u_rd_fs (
        .clk  (clk),
        .rst_n(rst_n),
        .d_i  (fs_i),
        .q_o  (rd_fs)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        break_4c_q  <= '0;
        break_16c_q <= '0;
      end else if (rd_fs) begin
        break_4c_q  <= ~grid_q;
        break_16c_q <= ~whole_q;
      end
    end

    for (genvar o = 0; o < int'(OUTPUTS); o++) begin : g_out
      assign break_4c_o[o]  = break_4c_q[o];
      assign break_16c_o[o] = break_16c_q[o];
    end

`ifndef SYNTHESIS
    a_frame_hold :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        rd_fs
    ) |-> $stable(
        break_4c_q
    ) && $stable(
        break_16c_q
    ));

    for (genvar o = 0; o < int'(OUTPUTS); o++) begin : g_check
      // a map that takes all 16 slots of one line in order carries every group of that line
      a_identity_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
        whole[o][0] || whole[o][1] |-> grid_next[o] == '1 && whole_next[o] == '1);
    end
`endif

  end

endmodule
