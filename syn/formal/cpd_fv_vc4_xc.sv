module cpd_fv_vc4_xc
  import cpd_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic [3*N*$bits(cpd_xc_map_t)-1:0] cfg_bits_i,
    input logic [                        5:0] data_bits_i,
    input logic [                        1:0] track_port_i,
    input logic                               pick_i
);

  localparam int unsigned INPUTS = 3;
  localparam int unsigned OUTPUTS = 3;
  localparam int unsigned IN_ADD = 2;
  localparam int unsigned AGE_W = $clog2(3 * N + 4);

  cpd_xc_map_t [2:0][N-1:0] cfg_i;
  byte_t       [2:0]        data_i;

  // two data bits per byte are enough to tell bytes apart, and the other six stay 0
  assign cfg_i = cfg_bits_i;

  always_comb begin
    for (int i = 0; i < 3; i++) data_i[i] = byte_t'(data_bits_i[2*i+:2]);
  end

  // Timing runs over a shortened frame of four rows and ten column groups. The cross-connect reads
  // only the frame start, column 0, the slot, row 3 and whether a group is below 9, and a full frame
  // keeps abc pdr from converging.
  localparam int unsigned FV_ROWS = 4;
  localparam int unsigned FV_COLS = 10 * N;

  cpd_tx_time_t tm;
  row_t         row;
  col_t         col;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row <= '0;
      col <= '0;
    end else if (col == col_t'(FV_COLS - 1)) begin
      col <= '0;
      row <= (row == row_t'(FV_ROWS - 1)) ? '0 : row + 1'b1;
    end else begin
      col <= col + 1'b1;
    end
  end

  always_comb begin
    tm          = '0;
    tm.pos.fs   = (row == '0) && (col == '0);
    tm.pos.row  = row;
    tm.pos.col  = col;
    tm.pos.slot = slot_t'(col % N);
  end

  // inputs carry only their data, every byte a free value
  cpd_tx_beat_t in_beat[INPUTS];

  always_comb begin
    for (int i = 0; i < int'(INPUTS); i++) begin
      in_beat[i]      = '0;
      in_beat[i].pos  = tm.pos;
      in_beat[i].pl   = 1'b1;
      in_beat[i].data = data_i[i];
    end
  end

  cpd_tx_beat_t out_beat   [OUTPUTS];
  logic         msp_east;
  logic         msp_switch;

  cpd_vc4_xc u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_tx_i    (cfg_i[0]),
      .cfg_a_i     (cfg_i[1]),
      .cfg_b_i     (cfg_i[2]),
      .cfg_msp_i   ('0),
      .tm_i        (tm),
      .west_i      (in_beat[0]),
      .east_i      (in_beat[1]),
      .add_i       (in_beat[2]),
      .sf_i        ('0),
      .sd_i        ('0),
      .break_4c_i  ('{default: '0}),
      .break_16c_i ('{default: '0}),
      .tx_o        (out_beat[0]),
      .a_o         (out_beat[1]),
      .b_o         (out_beat[2]),
      .msp_east_o  (msp_east),
      .msp_switch_o(msp_switch)
  );

  // tracked byte, the first one written with pick_i high on the chosen input
  logic              picked;
  logic              tracking;
  byte_t             tracked;
  logic  [      1:0] tracked_port;
  slot_t             tracked_slot;
  logic  [AGE_W-1:0] age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked       <= 1'b0;
      tracked      <= '0;
      tracked_port <= '0;
      tracked_slot <= '0;
      age          <= '0;
    end else if (pick_i && !picked && track_port_i != 2'd3) begin
      picked       <= 1'b1;
      tracked      <= data_i[track_port_i];
      tracked_port <= track_port_i;
      tracked_slot <= tm.pos.slot;
      age          <= '0;
    end else if (picked && age != '1) begin
      age <= age + 1'b1;
    end
  end

  assign tracking = picked && (age != '1);

  // outputs are live from the first frame start that reaches them
  logic out_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_live <= 1'b0;
    end else if (out_beat[0].pos.fs) begin
      out_live <= 1'b1;
    end
  end

  // expected source of every output byte, from the specification of the cross-connect
  logic [OUTPUTS-1:0] due;
  logic [OUTPUTS-1:0] from_tracked;
  logic [OUTPUTS-1:0] checked;

  always_comb begin
    for (int o = 0; o < int'(OUTPUTS); o++) begin
      int unsigned group;
      int unsigned source_port;
      slot_t       dest;
      slot_t       source_slot;
      logic        generated;
      logic        rewritten;
      dest        = out_beat[o].pos.slot;
      group       = int'(out_beat[o].pos.col) / int'(N);
      source_port = int'(IN_ADD);
      source_slot = dest;
      generated   = 1'b0;
      if (out_beat[o].pos.row == row_t'(3) || group >= 9) begin
        unique case (cfg_i[o][dest].src)
          XC_WEST: source_port = 0;
          XC_EAST: source_port = 1;
          XC_ADD:  source_port = 2;
          default: generated = 1'b1;
        endcase
        source_slot = cfg_i[o][dest].slot;
      end
      rewritten = (o == 0) && out_beat[o].side.renew && out_beat[o].hptr && (group == 0);
      due[o] = tracking && (int'(age) == int'(dest) - int'(tracked_slot) + int'(XC_LAT) - 1);
      from_tracked[o] = !generated && (source_port == int'(tracked_port)) && (source_slot == tracked_slot);
      checked[o] = due[o] && from_tracked[o] && (out_live || out_beat[o].pos.fs) && !rewritten;
    end
  end

`ifdef FORMAL
  logic started = 1'b0;
  cpd_xc_map_t [2:0][N-1:0] cfg_first;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!started) cfg_first <= cfg_i;
  end

  // the map is steady and names a line, the add input or nothing
  always_comb begin
    if (!started)
      assume (!rst_n);
      else assume (cfg_i == cfg_first);
    for (int o = 0; o < int'(OUTPUTS); o++) begin
      for (int s = 0; s < int'(N); s++) assume (cfg_i[o][s].src != XC_MSP);
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int o = 0; o < int'(OUTPUTS); o++) begin
        if (checked[o]) assert (out_beat[o].data == tracked);
      end
      assert (out_beat[1].pos == out_beat[0].pos);
      assert (out_beat[2].pos == out_beat[0].pos);
    end
  end

  always_comb begin
    cover (rst_n && checked[0] && out_beat[0].pl && tracked_slot != out_beat[0].pos.slot);
    cover (rst_n && checked[1] && out_beat[1].pos.row == row_t'(3) && out_beat[1].pos.col < col_t'(3 * N));
  end
`else
  for (genvar o = 0; o < int'(OUTPUTS); o++) begin : g_check
    a_tracked_byte :
    assert property (@(posedge clk) disable iff (!rst_n) checked[o] |-> out_beat[o].data == tracked);
  end

  a_positions_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_beat[1].pos == out_beat[0].pos && out_beat[2].pos == out_beat[0].pos);

  c_moved_slot :
  cover property (@(posedge clk) checked[0] && out_beat[0].pl && tracked_slot != out_beat[0].pos.slot);
`endif

endmodule
