module cpd_fv_hopp_store
  import cpd_pkg::*;
(
    input logic         rx_clk,
    input logic         tx_clk,
    input logic         rst_in_n,
    input logic         tx_rst_in_n,
    input cpd_rx_beat_t rx_beat_i,
    input logic         rx_fail_i,
    input cpd_tx_time_t tm_i,
    input logic         ok_i,
    input logic         line_fail_i
);

  typedef enum logic [1:0] {
    MARK_NONE = 2'd0,
    MARK_A    = 2'd1,
    MARK_B    = 2'd2,
    MARK_S    = 2'd3
  } mark_e;

  localparam int unsigned AW = 6;
  localparam int unsigned WORD_W = 10;
  localparam int unsigned STORE_W = 4;
  localparam logic [4:0] SKIP_DISTANCE = 5'd31;
  localparam logic [4:0] REPEAT_LAST = 5'd29;

  typedef logic [AW:0] wptr_t;

  logic                       rx_rst_n;
  logic                       tx_rst_n;
  wptr_t                      wptr_sync;
  wptr_t                      wptr_tx;
  logic                       re;
  logic         [     AW-1:0] raddr;
  logic         [STORE_W-1:0] rdata;
  cpd_tx_beat_t               beat;
  logic         [      N-1:0] slip;

  cpd_rst_sync u_rx_rst (
      .clk      (rx_clk),
      .rst_in_n (rst_in_n),
      .rst_out_n(rx_rst_n)
  );

  cpd_rst_sync u_tx_rst (
      .clk      (tx_clk),
      .rst_in_n (rst_in_n && tx_rst_in_n),
      .rst_out_n(tx_rst_n)
  );

  // receive side, whose pointer interpreter decides which bytes are written and flagged
  wptr_t               wr_q;
  logic                we_q;
  logic  [     AW-1:0] waddr_q;
  logic  [ WORD_W-1:0] wdata_full;
  logic  [STORE_W-1:0] wdata_q;
  logic  [      N-1:0] rx_inc;
  logic  [      N-1:0] rx_dec;
  logic  [      N-1:0] rx_ndf;
  logic  [      N-1:0] rx_ok;
  logic  [      N-1:0] rx_conc;

  cpd_hopp_rx #(
      .AW    (AW),
      .RAM_AW(AW),
      .WORD_W(WORD_W)
  ) u_rx (
      .clk      (rx_clk),
      .rst_n    (rx_rst_n),
      .beat_i   (rx_beat_i),
      .fail_i   (rx_fail_i),
      .ptr_inc_o(rx_inc),
      .ptr_dec_o(rx_dec),
      .ptr_ndf_o(rx_ndf),
      .we_o     (we_q),
      .waddr_o  (waddr_q),
      .wdata_o  (wdata_full),
      .wptr_o   (wr_q),
      .ok_o     (rx_ok),
      .conc_o   (rx_conc)
  );

  assign wdata_q = {wdata_full[9:8], wdata_full[1:0]};

  cpd_ram_1r1w_2clk #(
      .WIDTH(STORE_W),
      .DEPTH(1 << AW)
  ) u_store (
      .wclk   (rx_clk),
      .we_i   (we_q),
      .waddr_i(waddr_q),
      .wdata_i(wdata_q),
      .rclk   (tx_clk),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  cpd_gray_sync #(
      .WIDTH(AW + 1)
  ) u_wptr_sync (
      .src_clk  (rx_clk),
      .src_rst_n(rx_rst_n),
      .src_bin_i(wr_q),
      .src_jump_i(1'b0),
      .dst_clk  (tx_clk),
      .dst_rst_n(tx_rst_n),
      .dst_bin_o(wptr_sync)
  );

  always_ff @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      wptr_tx <= '0;
    end else begin
      wptr_tx <= wptr_sync;
    end
  end

  // the data bits between the mark and the flags are not stored
  cpd_hopp_tx #(
      .AW    (AW),
      .RAM_AW(AW),
      .WORD_W(WORD_W)
  ) u_tx (
      .clk        (tx_clk),
      .rst_n      (tx_rst_n),
      .tm_i       (tm_i),
      .line_fail_i(line_fail_i),
      .wptr_i     (wptr_tx),
      .ok_i       (ok_i),
      .conc_i     (1'b0),
      .re_o       (re),
      .raddr_o    (raddr),
      .rdata_i    ({rdata[3:2], 6'd0, rdata[1:0]}),
      .beat_o     (beat),
      .slip_o     (slip)
  );

`ifdef VERILATOR
  // The first evaluation of a random start can see a clock edge on state that was never reset, so the
  // units' own checks wait until each side's reset has been seen at two of its clock edges.
  logic [1:0] rx_por_edges = '0;
  logic [1:0] tx_por_edges = '0;
  logic       unit_checks_on = 1'b0;

  always @(posedge rx_clk) if (!rx_rst_n && rx_por_edges != 2'd2) rx_por_edges <= rx_por_edges + 1'b1;
  always @(posedge tx_clk) if (!tx_rst_n && tx_por_edges != 2'd2) tx_por_edges <= tx_por_edges + 1'b1;

  initial begin
    $assertoff(0, u_rx);
    $assertoff(0, u_tx);
  end

  always @(posedge tx_clk) begin
    if (!unit_checks_on && rx_por_edges == 2'd2 && tx_por_edges == 2'd2) begin
      $asserton(0, u_rx);
      $asserton(0, u_tx);
      unit_checks_on <= 1'b1;
    end
  end
`endif

  // marks of the written words
  logic  write;
  mark_e write_mark;
  logic  picked;
  wptr_t picked_index;
  wptr_t written;

  mark_e mark_due;

  assign write = we_q;
  assign write_mark = mark_e'(wdata_q[1:0]);
  assign mark_due = (written == wptr_t'(0)) ? MARK_B :
      (written == wptr_t'(SKIP_DISTANCE - 1'b1)) ? MARK_S : MARK_NONE;

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      picked       <= 1'b0;
      picked_index <= '0;
      written      <= '0;
    end else if (write) begin
      if (write_mark == MARK_A) begin
        picked       <= 1'b1;
        picked_index <= wr_q - 1'b1;
      end
      if (picked && (written != '1)) written <= written + 1'b1;
    end
  end

  // transmit decision of this cycle, stage 2 of cpd_hopp_tx
  logic  tx_pl;
  logic  tx_take;
  logic  tx_ais;
  mark_e tx_mark;
  logic  tx_slip;
  logic  tx_down;

  assign tx_pl   = u_tx.pl_out;
  assign tx_take = u_tx.consume && !u_tx.ais_out;
  assign tx_ais  = u_tx.ais_out;
  assign tx_mark = mark_e'(u_tx.head.data[1:0]);
  assign tx_slip = u_tx.slip;
  assign tx_down = line_fail_i || !ok_i;

  // after A is read, the slips counted since, and the words read again after a repeat
  logic       after_a;
  logic [1:0] slips;
  logic       repeating;
  logic [4:0] repeated;
  logic       ais_q;
  logic       slip_q;

  always_ff @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      after_a   <= 1'b0;
      slips     <= '0;
      repeating <= 1'b0;
      repeated  <= '0;
      ais_q     <= 1'b1;
      slip_q    <= 1'b0;
    end else begin
      ais_q  <= tx_ais;
      slip_q <= tx_slip;

      if (tx_take) begin
        if (repeating) begin
          repeated <= repeated + 1'b1;
          if (repeated == REPEAT_LAST) repeating <= 1'b0;
        end else if (after_a && (slips == 2'd1) && (tx_mark == MARK_NONE) && !tx_slip) begin
          repeating <= 1'b1;
          repeated  <= 5'd1;
        end
        after_a <= (tx_mark == MARK_A);
        slips   <= 2'(tx_slip);
      end else if (tx_slip) begin
        slips <= 2'd1;
        if (slips != 2'd0) after_a <= 1'b0;
      end

      if (tx_slip && repeating && !(tx_take && (repeated == REPEAT_LAST))) repeating <= 1'b0;

      if (tx_ais || !u_tx.nx.live) begin
        after_a   <= 1'b0;
        repeating <= 1'b0;
      end
    end
  end

  logic check_b;
  logic check_slip;
  logic check_return;
  logic check_unmarked;
  logic check_gap;
  logic check_shown;

  assign check_b        = tx_take && after_a && (slips == 2'd0);
  assign check_slip     = tx_take && after_a && (slips == 2'd1) && !repeating;
  assign check_return   = tx_take && repeating && (repeated == REPEAT_LAST);
  assign check_unmarked = tx_take && repeating && (repeated != REPEAT_LAST);
  assign check_shown    = tx_take && (tx_mark != MARK_NONE);
  assign check_gap      = tx_ais && !ais_q;

`ifdef FORMAL
  (* gclk *) logic step_clk;
  logic started = 1'b0;
  logic [1:0] rx_count = '0;
  logic [1:0] tx_count = '0;
  logic [1:0] rx_seen = '0;
  logic [1:0] tx_seen = '0;
  logic [1:0] tx_before = '0;
  logic [1:0] rx_before = '0;
  logic [1:0] rx_earlier = '0;
  logic [1:0] tx_since;
  logic [1:0] rx_since;

  always_ff @(posedge step_clk) started <= 1'b1;

  // edges of the other clock since this clock's last edge, and in the interval before
  assign tx_since = tx_count - tx_seen;
  assign rx_since = rx_count - rx_seen;

  always_ff @(posedge rx_clk) begin
    rx_count  <= rx_count + 1'b1;
    tx_seen   <= tx_count;
    tx_before <= tx_since;
  end

  always_ff @(posedge tx_clk) begin
    tx_count  <= tx_count + 1'b1;
    rx_seen    <= rx_count;
    rx_before  <= rx_since;
    rx_earlier <= rx_before;
  end

  // a clock has at most two edges between two edges of the other, and at most three in two
  // intervals, which covers any ratio up to 1.5 and so every plesiochronous offset
  always_comb begin
    assume (tx_since <= 2'd2);
    assume (rx_since <= 2'd2);
    assume (3'(tx_since) + 3'(tx_before) <= 3'd3);
    assume (3'(rx_since) + 3'(rx_before) <= 3'd3);
  end

  // both sides start in reset with no mark in the store, and later only the transmit side resets
  always_comb begin
    if (!started) begin
      assume (!rst_in_n);
      assume (u_store.held == '0);
    end else begin
      assume (rst_in_n);
    end
  end

  // legal positions, one mark A, then B on the next word and S on the 31st word after A
  always_comb begin
    assume (tm_i.pos.row < row_t'(ROWS));
    assume (tm_i.pos.col < col_t'(COLS));
    assume (tm_i.pos.slot == '0);
    assume (rx_beat_i.pos.row < row_t'(ROWS));
    assume (rx_beat_i.pos.col < col_t'(COLS));
    assume (rx_beat_i.pos.slot == '0);
    if (write && (write_mark != MARK_NONE)) assume (!wdata_q[3]);
    if (write && !picked) assume ((write_mark == MARK_NONE) || (write_mark == MARK_A));
    if (write && picked) assume (write_mark == mark_due);
  end

`ifdef CPD_FV_PORT
  // the output port carries each read decision eleven cycles later
  typedef struct packed {
    logic  pl;
    logic  ais;
    mark_e mark;
  } shown_t;

  localparam int unsigned OUT_LAT = HOPP_TX_LAT - 1;
  localparam int unsigned PIPE_DEPTH = HOPP_TX_LAT - 4;

  shown_t shadow[OUT_LAT];
  shown_t stage_shown[OUT_LAT];

  always_ff @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      for (int i = 0; i < int'(OUT_LAT); i++) shadow[i] <= '0;
    end else begin
      shadow[0] <= '{pl: tx_pl, ais: tx_ais, mark: tx_pl ? tx_mark : MARK_NONE};
      for (int i = 1; i < int'(OUT_LAT); i++) shadow[i] <= shadow[i-1];
    end
  end

  always_comb begin
    stage_shown[0] = '{pl: u_tx.s2_q.pl, ais: u_tx.s2_q.ais, mark: mark_e'(u_tx.s2_q.data[1:0])};
    stage_shown[1] = '{pl: u_tx.s3_q.pl, ais: u_tx.s3_q.ais, mark: mark_e'(u_tx.s3_q.data[1:0])};
    stage_shown[2] = '{
        pl: u_tx.s4_q.pl,
        ais: u_tx.s4_q.side.au_ais,
        mark: mark_e'(u_tx.s4_q.data[1:0])
    };
    for (int i = 0; i < int'(PIPE_DEPTH); i++) begin
      stage_shown[3+i] = '{
          pl: u_tx.u_out_pipe.g_stages.stage[i].pl,
          ais: u_tx.u_out_pipe.g_stages.stage[i].side.au_ais,
          mark: mark_e'(u_tx.u_out_pipe.g_stages.stage[i].data[1:0])
      };
    end
  end

  always_comb begin
    assert (beat.pl == shadow[OUT_LAT-1].pl);
    assert (beat.side.au_ais == shadow[OUT_LAT-1].ais);
    if (beat.pl) assert (mark_e'(beat.data[1:0]) == shadow[OUT_LAT-1].mark);
    for (int i = 0; i < int'(OUT_LAT); i++) begin
      assert ((stage_shown[i].pl == shadow[i].pl) && (stage_shown[i].ais == shadow[i].ais));
      if (shadow[i].pl) assert (stage_shown[i].mark == shadow[i].mark);
    end
  end

  always_comb begin
    if (tx_rst_n) begin
      assert (3'(u_tx.s1_q.soh) + 3'(u_tx.s1_q.h1) + 3'(u_tx.s1_q.y) + 3'(u_tx.s1_q.h2) + 3'(u_tx.s1_q.ones) +
                3'(u_tx.s1_q.h3) + 3'(u_tx.s1_q.pay) <= 3'd1);
    end
  end
`else
  // checks are taken at transmit edges, because the inputs may change between them
  logic [5:0] fault;

  always_ff @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      fault <= '0;
    end else begin
      fault[0] <= check_b && (tx_mark != MARK_B);
      fault[1] <= check_slip && (tx_mark != MARK_S) && (tx_mark != MARK_NONE);
      fault[2] <= check_return && (tx_mark != MARK_A);
      fault[3] <= check_unmarked && (tx_mark != MARK_NONE);
      fault[4] <= check_gap && !tx_down && !slip_q;
      fault[5] <= check_shown && !tx_pl;
    end
  end

  always_comb begin
    assert (!fault[0]);
    assert (!fault[1]);
    assert (!fault[2]);
    assert (!fault[3]);
    assert (!fault[4]);
    assert (!fault[5]);
  end

  // helper invariants, proved with the rest, which close the induction step at depth 2
  function automatic wptr_t to_bin(wptr_t gray);
    for (int i = AW; i >= 0; i--) to_bin[i] = (i == AW) ? gray[i] : (to_bin[i+1] ^ gray[i]);
  endfunction

  logic  [1:0] tx_up;
  wptr_t       done;
  wptr_t       stage     [4];
  wptr_t       rd;
  wptr_t       at_a;
  wptr_t       at_b;
  wptr_t       at_s;
  logic        reading;
  mark_e       head_mark;

  always_ff @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) tx_up <= '0;
    else if (tx_up != 2'd3) tx_up <= tx_up + 1'b1;
  end

  assign done     = wr_q - wptr_t'(we_q);
  assign stage[0] = to_bin(u_wptr_sync.src_gray);
  assign stage[1] = to_bin(u_wptr_sync.meta);
  assign stage[2] = to_bin(u_wptr_sync.sync);
  assign stage[3] = wptr_tx;
  assign rd       = u_tx.st_q[0].rd;
  assign reading  = u_tx.st_q[0].mode[1];

  // mark of the word the read pointer points at, which the RAM output holds
  always_comb begin
    head_mark = MARK_NONE;
    if (picked && (written < wptr_t'(96))) begin
      if (rd == at_a) head_mark = MARK_A;
      if ((rd == at_b) && (written != '0)) head_mark = MARK_B;
      if ((rd == at_s) && (written >= wptr_t'(SKIP_DISTANCE))) head_mark = MARK_S;
    end
  end

  assign at_a = picked_index;
  assign at_b = picked_index + wptr_t'(1);
  assign at_s = picked_index + wptr_t'(SKIP_DISTANCE);

  // clock history and write side
  always_comb begin
    assert (rx_before <= 2'd2);
    assert (rx_earlier <= 2'd2);
    assert (3'(rx_before) + 3'(rx_earlier) <= 3'd3);
    assert (tx_before <= 2'd2);
    if (rx_rst_n) begin
      assert (u_rx_rst.stage[0]);
      assert (u_rx.s1_q.slot == '0);
      if (we_q) assert (waddr_q == wr_q[AW-1:0] - 1'b1);
      assert (stage[0] == done);
      if (!picked) assert (written == '0);
      if (picked && (written != '1)) assert (done == picked_index + wptr_t'(1) + written);
    end else begin
      assert ((wr_q == '0) && !we_q && (u_wptr_sync.src_gray == '0));
      assert ((u_wptr_sync.meta == '0) && (u_wptr_sync.sync == '0) && (wptr_tx == '0) && (rd == '0) && !reading);
    end
  end

  // marked words in the store
  always_comb begin
    for (int c = 1; c < 4; c++) begin
      if (u_store.held[c])
        assert ((u_store.mark_word[c][1:0] == 2'(c)) && !u_store.mark_word[c][3]);
    end
    if (u_store.held[1]) begin
      assert (picked && (written < wptr_t'(64)) && (u_store.mark_addr[1] == at_a[AW-1:0]));
    end
    if (u_store.held[2]) begin
      assert (picked && (written != '0) && (written <= wptr_t'(64)));
      assert (u_store.mark_addr[2] == at_b[AW-1:0]);
    end
    if (u_store.held[3]) begin
      assert (picked && (written >= wptr_t'(SKIP_DISTANCE)) && (written <= wptr_t'(SKIP_DISTANCE + 63)));
      assert (u_store.mark_addr[3] == at_s[AW-1:0]);
    end
    if (rx_rst_n && picked) begin
      if (written < wptr_t'(64)) assert (u_store.held[1]);
      if ((written != '0) && (written <= wptr_t'(64))) assert (u_store.held[2]);
      if ((written >= wptr_t'(SKIP_DISTANCE)) && (written <= wptr_t'(SKIP_DISTANCE + 63))) begin
        assert (u_store.held[3]);
      end
    end
  end

  // crossing and read pointer
  always_comb begin
    if (tx_rst_n && (tx_up != 2'd0)) assert (wptr_t'(done - stage[1]) <= wptr_t'(rx_since));
    if (tx_rst_n && (tx_up >= 2'd2)) begin
      assert (wptr_t'(done - stage[2]) <= wptr_t'(rx_since) + wptr_t'(rx_before));
      assert (wptr_t'(done - stage[1]) <= wptr_t'(done - stage[2]));
      assert (wptr_t'(stage[1] - stage[2]) <= wptr_t'(rx_before));
    end
    if (tx_rst_n && (tx_up == 2'd3)) begin
      assert (wptr_t'(done - stage[3]) <= wptr_t'(rx_since) + wptr_t'(rx_before) + wptr_t'(rx_earlier));
      assert (wptr_t'(done - stage[2]) <= wptr_t'(done - stage[3]));
      assert (wptr_t'(stage[2] - stage[3]) <= wptr_t'(rx_earlier));
      if (reading) begin
        assert (wptr_t'(stage[3] - rd) >= wptr_t'(2));
        assert (wptr_t'(stage[3] - rd) <= wptr_t'(60));
        assert (u_store.rdata_q[1:0] == head_mark);
        if (head_mark != MARK_NONE) assert (!u_store.rdata_q[3]);
      end
    end
    if (tx_rst_n) begin
      assert (u_tx.s1_q.pos.slot == '0);
      assert (u_tx.rehunt_q == '0);
      if (reading) assert (tx_up == 2'd3);
      if (tx_up != 2'd3) assert ((wptr_tx == '0) && (rd == '0) && !reading);
      if (tx_up <= 2'd1) assert (u_wptr_sync.sync == '0);
      if (tx_up == 2'd0) begin
        assert ((u_wptr_sync.meta == '0) && ais_q && (u_tx.st_q[0].mode == 2'd0));
        assert (!u_tx.st_q[0].live && !after_a && !repeating);
      end
      if (u_tx.st_q[0].live) assert (u_tx.st_q[0].mode == 2'd3);
      if (!ais_q && !slip_q) assert (u_tx.st_q[0].live);
    end
  end

  // tracked words on the read side
  always_comb begin
    if (tx_rst_n && after_a) begin
      assert ((slips <= 2'd1) && picked && reading && u_tx.st_q[0].live && (written < wptr_t'(96)));
      if (slips == 2'd0) assert (rd == at_b);
      if ((slips == 2'd1) && !repeating) begin
        assert ((rd == at_s) || (rd == picked_index - wptr_t'(REPEAT_LAST)));
      end
    end
    if (tx_rst_n && repeating) begin
      assert ((repeated != 5'd0) && (repeated <= REPEAT_LAST));
      assert (picked && reading && u_tx.st_q[0].live && !after_a && (written < wptr_t'(96)));
      assert (rd == picked_index - wptr_t'(REPEAT_LAST) + wptr_t'(repeated));
    end
  end

  // the checks above need a full store and lie too deep for a cover run, so the testbench counts them
  always_comb begin
    cover (rx_rst_n && tx_rst_n && (u_tx.st_q[0].mode == 2'd1));
    cover (u_store.held[2] && !ok_i);
  end
`endif
`else
  // tallies for the testbench
  int unsigned next_checks;
  int unsigned skip_checks;
  int unsigned repeat_checks;
  int unsigned gap_checks;

  always_ff @(posedge tx_clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      next_checks   <= 0;
      skip_checks   <= 0;
      repeat_checks <= 0;
      gap_checks    <= 0;
    end else begin
      next_checks   <= next_checks + 32'(check_b);
      skip_checks   <= skip_checks + 32'(check_slip && (tx_mark == MARK_S));
      repeat_checks <= repeat_checks + 32'(check_return);
      gap_checks    <= gap_checks + 32'(check_gap);
    end
  end

  // transmit edges since the reset, up to the depth of the output pipeline behind stage 2
  localparam int unsigned OUT_LAT = HOPP_TX_LAT - 1;

  int unsigned tx_age;

  always_ff @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) tx_age <= 0;
    else if (tx_age <= OUT_LAT) tx_age <= tx_age + 1;
  end

  a_marks_legal :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) write |->
    (picked ? (write_mark == mark_due) : (write_mark inside {MARK_NONE, MARK_A})) &&
    ((write_mark == MARK_NONE) || !wdata_q[3]));

  a_next_word :
  assert property (@(posedge tx_clk) disable iff (!tx_rst_n) check_b |-> tx_mark == MARK_B);

  a_slip_distance :
  assert property (@(posedge tx_clk) disable iff (!tx_rst_n) check_slip |-> tx_mark inside {MARK_S, MARK_NONE});

  a_repeat_returns :
  assert property (@(posedge tx_clk) disable iff (!tx_rst_n) check_return |-> tx_mark == MARK_A);

  a_repeat_unmarked :
  assert property (@(posedge tx_clk) disable iff (!tx_rst_n) check_unmarked |-> tx_mark == MARK_NONE);

  a_marked_shown :
  assert property (@(posedge tx_clk) disable iff (!tx_rst_n) check_shown |-> tx_pl);

  a_port_follows :
  assert property (@(posedge tx_clk) disable iff (!tx_rst_n) (tx_age > OUT_LAT) |->
    (beat.pl == $past(
      tx_pl, OUT_LAT
  )) && (beat.side.au_ais == $past(
      tx_ais, OUT_LAT
  )) && (!beat.pl || (mark_e'(beat.data[1:0]) == $past(
      tx_mark, OUT_LAT
  ))));

  a_gap_counted :
  assert property (@(posedge tx_clk) disable iff (!tx_rst_n) check_gap |-> tx_down || slip_q);

  c_skip :
  cover property (@(posedge tx_clk) check_slip && (tx_mark == MARK_S));

  c_repeat :
  cover property (@(posedge tx_clk) check_return);
`endif

endmodule
