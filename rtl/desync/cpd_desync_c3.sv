module cpd_desync_c3
  import cpd_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic           [    FRAME_W-1:0] frame_i,
    input  cpd_trib_mode_e [      TUG3S-1:0] mode_i,
    input  cpd_vc3_beat_t                    beat_i,
    input  logic                             store_re_i,
    input  logic           [C3_STORE_AW-1:0] store_raddr_i,
    output logic           [           63:0] store_rdata_o,
    input  tug3_t                            pub_raddr_i,
    output cpd_c3_pub_t                      pub_rdata_o
);

  localparam int unsigned WORD_W = 64;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned PART_W = BYTE_W - 1;
  localparam int unsigned VALUE_W = PART_W + BYTE_W;
  localparam int unsigned NBITS_W = 4;
  localparam int unsigned LAST_COL = VC3_COLS - 1;
  localparam int unsigned LAST_ROW = ROWS - 1;
  localparam int unsigned SINCE_MAX = (1 << C3_SINCE_W) - 1;

  typedef enum logic [2:0] {
    BYTE_R,
    BYTE_I,
    BYTE_X,
    BYTE_Y,
    BYTE_Z,
    BYTE_C,
    BYTE_A,
    BYTE_B
  } byte_kind_e;

  typedef struct packed {
    logic                  live;
    cpd_trib_mode_e        mode;
    row_t                  row;
    logic [VC3_COL_W-1:0]  col;
    logic [FRAME_W-1:0]    frame;
    logic                  sync;
    logic                  skip;
    logic [2:0]            vote1;
    logic [2:0]            vote2;
    logic [15:0]           wbits;
    logic [PART_W-1:0]     part;
    logic [WORD_W-1:0]     word;
    logic [C3_ADJ_W-1:0]   adj;
    logic [1:0]            cls;
    logic [1:0]            acls;
    logic [C3_SINCE_W-1:0] since;
  } c3_state_t;

  typedef struct packed {
    logic                 valid;
    tug3_t                tug3;
    cpd_trib_mode_e       mode;
    row_t                 row;
    logic [VC3_COL_W-1:0] col;
    byte_t                data;
    byte_kind_e           kind;
    logic                 inc;
    logic                 dec;
    logic                 ndf;
    logic [1:0]           cls;
    logic [1:0]           acls;
    logic [FRAME_W-1:0]   frame;
  } c3_beat_t;

  // byte layouts of ITU-T G.707, 10.1.2.1 (DS3) and 10.1.2.2 (E3), by C-3 column
  function automatic byte_kind_e ds3_kind(input int j);
    if (j == 2) return BYTE_X;
    if (j == 29) return BYTE_Y;
    if (j == 57) return BYTE_Z;
    if ((j == 0) || (j == 1) || (j == 28) || (j == 56)) return BYTE_R;
    return BYTE_I;
  endfunction

  function automatic byte_kind_e e3_kind(input int j, input logic last_row);
    if ((j == 38) || ((j == 80) && !last_row)) return BYTE_C;
    if ((j == 81) && last_row) return BYTE_A;
    if ((j == 82) && last_row) return BYTE_B;
    if ((j == 16) || (j == 17) || (j == 37) || (j == 58) || (j == 59) || (j >= 79)) begin
      return (j >= 81) ? BYTE_I : BYTE_R;
    end
    if (j < 16) return ((j & 3) == 0) ? BYTE_R : BYTE_I;
    if ((j >= 21) && (j < 37)) return (((j - 21) & 3) == 0) ? BYTE_R : BYTE_I;
    if ((j >= 42) && (j < 58)) return (((j - 42) & 3) == 0) ? BYTE_R : BYTE_I;
    if ((j >= 63) && (j < 79)) return (((j - 63) & 3) == 0) ? BYTE_R : BYTE_I;
    return BYTE_I;
  endfunction

  // credit class of a VC-3 column, as it stands in TUG-3 column 85
  function automatic logic [1:0] credit_class(input cpd_trib_mode_e mode,
                                              input int unsigned column);
    byte_kind_e kind;
    if (column == 0) return 2'd0;
    if (mode == TRIB_DS3) begin
      kind = ds3_kind(int'(column) - 1);
      if (kind == BYTE_X) return 2'd2;
      if (kind == BYTE_Z) return 2'd3;
    end else begin
      if (column == 82) return 2'd2;
      if (column == 83) return 2'd3;
      kind = e3_kind(int'(column) - 1, 1'b0);
    end
    return (kind == BYTE_I) ? 2'd1 : 2'd0;
  endfunction

  // input stage
  c3_beat_t             b1;
  c3_beat_t             b0_w;
  cpd_trib_mode_e       mode0_w;
  logic           [6:0] ptr_col_w;
  logic           [6:0] cross_now_w;
  logic           [6:0] cross_w;
  logic                 last_row_w;
  int                   j_w;

  always_comb begin
    mode0_w = mode_i[beat_i.tug3];
    j_w = int'(beat_i.col) - 1;
    last_row_w = (beat_i.row == ROW_W'(2)) || (beat_i.row == ROW_W'(5)) || (beat_i.row == ROW_W'(8));

    // crossing column at the pointer in force, modulo 85 by subtraction, and one further on for an
    // increment, whose crossing column belongs to the pointer before it
    ptr_col_w = 7'(beat_i.ptr);
    for (int k = 1; k < int'(ROWS); k++) begin
      if (beat_i.ptr >= tu3_ptr_t'(k * VC3_COLS))
        ptr_col_w = 7'(beat_i.ptr - tu3_ptr_t'(k * VC3_COLS));
    end
    cross_now_w = (ptr_col_w == 7'(LAST_COL)) ? 7'd0 : 7'(LAST_COL) - ptr_col_w;
    if (beat_i.inc) begin
      cross_w = (cross_now_w == 7'(LAST_COL)) ? 7'd0 : cross_now_w + 1'b1;
    end else begin
      cross_w = cross_now_w;
    end

    b0_w = '0;
    b0_w.valid = beat_i.valid && (mode0_w != TRIB_E1);
    b0_w.tug3 = beat_i.tug3;
    b0_w.mode = mode0_w;
    b0_w.row = beat_i.row;
    b0_w.col = beat_i.col;
    b0_w.data = beat_i.data;
    b0_w.inc = beat_i.inc;
    b0_w.dec = beat_i.dec;
    b0_w.ndf = beat_i.ndf;
    b0_w.cls = credit_class(mode0_w, int'(cross_w));
    b0_w.acls = credit_class(mode0_w, int'(cross_now_w));
    b0_w.frame = frame_i;
    if (beat_i.col == '0) begin
      b0_w.kind = BYTE_R;
    end else if (mode0_w == TRIB_DS3) begin
      b0_w.kind = ds3_kind(j_w);
    end else begin
      b0_w.kind = e3_kind(j_w, last_row_w);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b1 <= '0;
    end else begin
      b1 <= b0_w;
    end
  end

  // destuff and assemble
  c3_state_t               state       [TUG3S];
  c3_state_t               st_w;
  c3_state_t               nx_w;
  logic                    succ_w;
  logic                    restart_w;
  logic                    first_w;
  logic      [        2:0] ones_w;
  logic                    s_data_w;
  logic      [NBITS_W-1:0] nbits_w;
  byte_t                   bits_w;
  logic      [NBITS_W-1:0] total_w;
  logic      [VALUE_W-1:0] value_w;
  byte_t                   done_byte_w;
  logic                    done_w;
  logic      [ WORD_W-1:0] word_base_w;

  always_comb begin
    st_w = state[b1.tug3];
    nx_w = st_w;
    first_w = (b1.row == '0) && (b1.col == '0);
    if (st_w.col == VC3_COL_W'(LAST_COL)) begin
      succ_w = (b1.col == '0) && (b1.row == ((st_w.row == ROW_W'(LAST_ROW)) ? '0 : st_w.row + 1'b1));
    end else begin
      succ_w = (b1.col == st_w.col + 1'b1) && (b1.row == st_w.row);
    end
    restart_w = !st_w.live || (st_w.mode != b1.mode) || !succ_w || b1.ndf ||
        ((b1.frame - st_w.frame) >= FRAME_W'(2));

    if (restart_w) begin
      nx_w.sync  = first_w;
      nx_w.vote1 = '0;
      nx_w.vote2 = '0;
      nx_w.since = '0;
      nx_w.skip  = (st_w.wbits[2:0] != 3'd0);
    end else if (first_w) begin
      nx_w.sync = 1'b1;
    end

    // C bits, the vote restarting at the first C byte of a row (DS3) or subframe (E3)
    ones_w   = 3'(b1.data[7]) + 3'(b1.data[6]);
    s_data_w = 1'b0;
    unique case (b1.kind)
      BYTE_X:  nx_w.vote1 = 3'(b1.data[5]);
      BYTE_Y:  nx_w.vote1 = st_w.vote1 + ones_w;
      BYTE_Z:  s_data_w = (st_w.vote1 + ones_w) <= 3'd2;
      BYTE_C: begin
        if ((b1.col == 7'd39) && ((b1.row == '0) || (b1.row == ROW_W'(3)) || (b1.row == ROW_W'(6)))) begin
          nx_w.vote1 = 3'(b1.data[1]);
          nx_w.vote2 = 3'(b1.data[0]);
        end else begin
          nx_w.vote1 = st_w.vote1 + 3'(b1.data[1]);
          nx_w.vote2 = st_w.vote2 + 3'(b1.data[0]);
        end
      end
      BYTE_A:  s_data_w = st_w.vote1 <= 3'd2;
      BYTE_B:  s_data_w = st_w.vote2 <= 3'd2;
      default: ;
    endcase

    // data bits, first in time in the most significant place
    nbits_w = '0;
    bits_w  = '0;
    unique case (b1.kind)
      BYTE_I: begin
        nbits_w = 4'd8;
        bits_w  = b1.data;
      end
      BYTE_X: begin
        nbits_w = 4'd5;
        bits_w  = {3'd0, b1.data[4:0]};
      end
      BYTE_Z, BYTE_A: begin
        nbits_w = 4'(s_data_w);
        bits_w  = {7'd0, b1.data[0] && s_data_w};
      end
      BYTE_B: begin
        nbits_w = s_data_w ? 4'd8 : 4'd7;
        bits_w  = s_data_w ? b1.data : {1'b0, b1.data[6:0]};
      end
      default: ;
    endcase
    if (!nx_w.sync) begin
      nbits_w = '0;
      bits_w  = '0;
    end

    total_w = 4'(st_w.wbits[2:0]) + nbits_w;
    value_w = (VALUE_W'(st_w.part) << nbits_w) | VALUE_W'(bits_w);
    done_w = total_w >= 4'd8;
    done_byte_w = byte_t'(value_w >> (total_w - 4'd8));
    if (done_w) begin
      nx_w.part = PART_W'(value_w & ((VALUE_W'(1) << (total_w - 4'd8)) - 1'b1));
    end else begin
      nx_w.part = PART_W'(value_w);
    end
    nx_w.wbits  = st_w.wbits + 16'(nbits_w);

    // the first byte of a word clears the rest, because the store has no write mask
    word_base_w = (st_w.wbits[5:3] == 3'd0) ? '0 : st_w.word;
    if (done_w) begin
      nx_w.word = word_base_w;
      nx_w.word[st_w.wbits[5:3]*BYTE_W+:BYTE_W] = done_byte_w;
      if (nx_w.skip) begin
        nx_w.skip = 1'b0;
      end else if (nx_w.since != C3_SINCE_W'(SINCE_MAX)) begin
        nx_w.since = nx_w.since + 1'b1;
      end
    end

    if (b1.inc) begin
      nx_w.adj = st_w.adj + 1'b1;
      nx_w.cls = b1.cls;
    end else if (b1.dec) begin
      nx_w.adj = st_w.adj - 1'b1;
      nx_w.cls = b1.cls;
    end

    nx_w.acls  = b1.acls;
    nx_w.live  = 1'b1;
    nx_w.mode  = b1.mode;
    nx_w.row   = b1.row;
    nx_w.col   = b1.col;
    nx_w.frame = b1.frame;
  end

  logic                   store_we_q;
  logic [C3_STORE_AW-1:0] store_waddr_q;
  logic [     WORD_W-1:0] store_wdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < int'(TUG3S); t++) state[t] <= '0;
      store_we_q    <= 1'b0;
      store_waddr_q <= '0;
      store_wdata_q <= '0;
    end else begin
      if (b1.valid) state[b1.tug3] <= nx_w;
      store_we_q    <= b1.valid && done_w;
      store_waddr_q <= {b1.tug3, st_w.wbits[C3_STORE_WORD_W+5:6]};
      store_wdata_q <= nx_w.word;
    end
  end

  // published entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pub_rdata_o <= '0;
    end else begin
      pub_rdata_o.wbits <= state[pub_raddr_i].wbits;
      pub_rdata_o.adj   <= state[pub_raddr_i].adj;
      pub_rdata_o.cls   <= state[pub_raddr_i].cls;
      pub_rdata_o.acls  <= state[pub_raddr_i].acls;
      pub_rdata_o.since <= state[pub_raddr_i].since;
      pub_rdata_o.frame <= state[pub_raddr_i].frame;
    end
  end

  // C-3 store, 128 bytes per TUG-3
  cpd_ram_1r1w #(
      .WIDTH (WORD_W),
      .DEPTH (TUG3S * C3_STORE_WORDS),
      .ADDR_W(C3_STORE_AW)
  ) u_store (
      .clk    (clk),
      .we_i   (store_we_q),
      .waddr_i(store_waddr_q),
      .wdata_i(store_wdata_q),
      .re_i   (store_re_i),
      .raddr_i(store_raddr_i),
      .rdata_o(store_rdata_o)
  );

`ifndef SYNTHESIS
  cpd_a_beat_position :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_i.valid |-> (int'(beat_i.row) < int'(ROWS)) && (int'(beat_i.col) < int'(VC3_COLS)));
  cpd_a_beat_tug3 :
  assert property (@(posedge clk) disable iff (!rst_n) beat_i.valid |-> (int'(beat_i.tug3) < int'(TUG3S)));
  cpd_a_one_adjustment :
  assert property (@(posedge clk) disable iff (!rst_n) beat_i.valid |-> !(beat_i.inc && beat_i.dec));
  cpd_a_pending_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
    b1.valid |-> ((nx_w.part >> nx_w.wbits[2:0]) == '0));
  cpd_a_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (beat_i.valid && (beat_i.inc || beat_i.dec)) |-> (int'(beat_i.ptr) < int'(TU3_OFFSETS)));
`endif

endmodule
