module cpd_hopp_pos
  import cpd_pkg::*;
(
    input  cpd_pos_t       pos_i,
    output logic           soh_o,
    output logic           h1_o,
    output logic           y_o,
    output logic           h2_o,
    output logic           ones_o,
    output logic           h3_o,
    output logic           pay_o,
    output logic           stuff_o,
    output logic           last_o,
    output au_ptr_t        unit_o,
    output logic     [1:0] phase_o
);

  localparam int unsigned SHIFT = $clog2(N);
  localparam int unsigned AU_COL_W = 9;
  localparam au_ptr_t LAST_UNIT = au_ptr_t'(782);

  // three-byte unit at the start of each row, counted from the byte after H3
  function automatic au_ptr_t row_base(row_t row);
    case (row)
      4'd4: return au_ptr_t'(87);
      4'd5: return au_ptr_t'(174);
      4'd6: return au_ptr_t'(261);
      4'd7: return au_ptr_t'(348);
      4'd8: return au_ptr_t'(435);
      4'd0: return au_ptr_t'(522);
      4'd1: return au_ptr_t'(609);
      4'd2: return au_ptr_t'(696);
      default: return au_ptr_t'(0);
    endcase
  endfunction

  logic row3;
  /* verilator lint_off UNUSEDSIGNAL */
  // frame start and slot do not change the decode
  logic unused_pos;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_pos = pos_i.fs ^ ^pos_i.slot;
  col_t                pay_col;
  col_t                h3_col;
  logic [AU_COL_W-1:0] au_col;
  logic [         6:0] col3;
  logic [         1:0] h3_index;

  assign row3 = (pos_i.row == row_t'(3));
  assign pay_col = pos_i.col - col_t'(SOH_COLS);
  assign h3_col = pos_i.col - col_t'(6 * N);
  assign au_col = AU_COL_W'(pay_col >> SHIFT);
  assign h3_index = 2'(h3_col >> SHIFT);

  // x * 171 / 512 equals x / 3 rounded down for every column below 261
  assign col3 = 7'((17'(au_col) * 17'd171) >> 9);

  // overhead columns
  assign soh_o = (pos_i.col < col_t'(SOH_COLS)) && !row3;
  assign h1_o = row3 && (pos_i.col < col_t'(N));
  assign y_o = row3 && (pos_i.col >= col_t'(N)) && (pos_i.col < col_t'(3 * N));
  assign h2_o = row3 && (pos_i.col >= col_t'(3 * N)) && (pos_i.col < col_t'(4 * N));
  assign ones_o = row3 && (pos_i.col >= col_t'(4 * N)) && (pos_i.col < col_t'(6 * N));
  assign h3_o = row3 && (pos_i.col >= col_t'(6 * N)) && (pos_i.col < col_t'(SOH_COLS));

  // payload columns
  assign pay_o = (pos_i.col >= col_t'(SOH_COLS));
  assign stuff_o = pay_o && row3 && (col3 == 7'd0);
  assign last_o = (pos_i.row == row_t'(2)) && (pos_i.col >= col_t'(COLS - N));

  // H3 bytes sit in the last unit of the previous pointer window
  always_comb begin
    if (h3_o) begin
      unit_o  = LAST_UNIT;
      phase_o = h3_index;
    end else begin
      unit_o  = row_base(pos_i.row) + au_ptr_t'(col3);
      phase_o = 2'(au_col - 9'(col3) * 9'd3);
    end
  end

`ifndef SYNTHESIS
  always_comb begin
    if ((pos_i.col < col_t'(COLS)) && (pos_i.row < row_t'(ROWS))) begin
      if (pay_o) assert (phase_o != 2'd3 && unit_o <= LAST_UNIT);
      assert ($onehot0({soh_o, h1_o, y_o, h2_o, ones_o, h3_o, pay_o}));
    end
  end
`endif

endmodule
