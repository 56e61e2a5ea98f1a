module cpd_tb_top
  import cpd_pkg::*;
();

  timeunit 1ps; timeprecision 1ps;

  localparam logic [31:0] FB = FRAME_CYCLES;
  localparam logic [31:0] IN_W = 48;
  localparam logic [31:0] EG_W = 40;
  localparam logic [31:0] LOOP_DEPTH = 8192;
  localparam int LOOP_AW = $clog2(LOOP_DEPTH);
  localparam logic [63:0] NOMINAL_HALF_FS = 64'd25720165 / 64'(N);

  // clocks
  logic tx_clk = 1'b0;
  logic rx_w_gen = 1'b0;
  logic rx_e_gen = 1'b0;
  logic rx_w_clk;
  logic rx_e_clk;
  logic clocks_go = 1'b0;
  logic [63:0] tx_half_fs = NOMINAL_HALF_FS;
  logic [63:0] rx_w_half_fs = NOMINAL_HALF_FS;
  logic [63:0] rx_e_half_fs = NOMINAL_HALF_FS;
  logic [63:0] rx_w_start_fs = 0;
  logic [63:0] rx_e_start_fs = 0;

  // resets and modes
  logic tx_rst_n = 1'b1;
  logic rx_w_rst_n = 1'b1;
  logic rx_e_rst_n = 1'b1;
  logic loop_en = 1'b0;
  logic [31:0] loop_delay = 64;
  logic [2:0] loop_shift = '0;

  // host port
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [REG_ADDR_W-1:0] paddr = '0;
  logic [REG_DATA_W-1:0] pwdata = '0;
  logic [3:0] pstrb = 4'hF;
  logic [2:0] pprot = '0;
  logic [REG_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // line and tributary ports
  logic [7:0] rx_w_data;
  logic [7:0] rx_e_data;
  logic [7:0] tx_w_data;
  logic [7:0] tx_e_data;
  logic [E1_W-1:0] trib_in_slot;
  logic trib_in_valid;
  logic [7:0] trib_in_data;
  logic [STAMP_W-1:0] trib_in_stamp;
  logic [E1_W-1:0] trib_out_slot;
  logic trib_out_valid;
  logic [7:0] trib_out_data;
  logic [STAMP_W-1:0] trib_out_stamp;
  logic [TTB_W-1:0] trib_time;
  logic [TTB_W-1:0] trib_time_e3;
  logic [TTB_W-1:0] trib_time_ds3;
  logic [3:0] dcc_valid;
  logic [3:0][7:0] dcc_data;
  logic [3:0] dcc_ready = 4'hF;
  logic [3:0][31:0] dcc_count = '0;

  // clock generators, edges placed on a femtosecond grid so the average frequency is exact
  logic [63:0] tx_edge_fs;
  logic [63:0] rx_w_edge_fs;
  logic [63:0] rx_e_edge_fs;

  initial begin
    wait (clocks_go);
    tx_edge_fs = $time * 1000;
    forever begin
      tx_edge_fs += tx_half_fs;
      #((tx_edge_fs / 1000) - $time);
      tx_clk = ~tx_clk;
    end
  end

  initial begin
    wait (clocks_go);
    rx_w_edge_fs = $time * 1000 + rx_w_start_fs;
    forever begin
      rx_w_edge_fs += loop_en ? tx_half_fs : rx_w_half_fs;
      #((rx_w_edge_fs / 1000) - $time);
      rx_w_gen = ~rx_w_gen;
    end
  end

  initial begin
    wait (clocks_go);
    rx_e_edge_fs = $time * 1000 + rx_e_start_fs;
    forever begin
      rx_e_edge_fs += loop_en ? tx_half_fs : rx_e_half_fs;
      #((rx_e_edge_fs / 1000) - $time);
      rx_e_gen = ~rx_e_gen;
    end
  end

  assign rx_w_clk = rx_w_gen;
  assign rx_e_clk = rx_e_gen;

  // cycle count and watchdog
  logic [63:0] cycle = 0;
  logic [63:0] max_cycles = 0;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 0;
  end

  // power-on window: simulation starts from random flop state without the level-sensitive clear that an
  // asynchronous reset gives in silicon, so design assertions are enabled only after every domain has seen
  // its reset input low across four of its own clock edges
  logic [2:0] tx_por_edges = '0;
  logic [2:0] rx_w_por_edges = '0;
  logic [2:0] rx_e_por_edges = '0;
  logic       por_done = 1'b0;

  always @(posedge tx_clk) if (!tx_rst_n && tx_por_edges != 3'd4) tx_por_edges <= tx_por_edges + 1'b1;
  always @(posedge rx_w_clk) if (!rx_w_rst_n && rx_w_por_edges != 3'd4) rx_w_por_edges <= rx_w_por_edges + 1'b1;
  always @(posedge rx_e_clk) if (!rx_e_rst_n && rx_e_por_edges != 3'd4) rx_e_por_edges <= rx_e_por_edges + 1'b1;

  initial begin
    $assertoff(0, u_dut);
    wait (tx_por_edges == 3'd4 && rx_w_por_edges == 3'd4 && rx_e_por_edges == 3'd4);
    por_done = 1'b1;
    // diagnosis only, no test passes this
    if (!$test$plusargs("design_asserts_off")) $asserton(0, u_dut);
  end

  always @(posedge tx_clk) begin
    cycle <= cycle + 1;
    if (max_cycles != 0 && cycle >= max_cycles) $fatal(1, "watchdog: %0d transmit cycles", cycle);
  end

  // line playback, one frame buffer per port queued by the testbench
  logic [FB*8-1:0] rx_w_next;
  logic [FB*8-1:0] rx_e_next;
  logic [31:0] rx_w_next_seq = 0;
  logic [31:0] rx_e_next_seq = 0;
  logic [31:0] rx_w_taken_seq = 0;
  logic [31:0] rx_e_taken_seq = 0;
  logic [31:0] rx_w_underrun = 0;
  logic [31:0] rx_e_underrun = 0;
  logic [FB*8-1:0] rx_w_cur;
  logic [FB*8-1:0] rx_e_cur;
  logic [31:0] rx_w_index = FB;
  logic [31:0] rx_e_index = FB;
  logic [7:0] rx_w_play = '0;
  logic [7:0] rx_e_play = '0;

  always @(posedge rx_w_clk) begin
    if (rx_w_index == FB) begin
      if (rx_w_next_seq != rx_w_taken_seq) begin
        rx_w_cur = rx_w_next;
        rx_w_taken_seq <= rx_w_taken_seq + 1;
        rx_w_index = 0;
      end else if (rx_w_taken_seq != 0) begin
        rx_w_underrun <= rx_w_underrun + 1;
      end
    end
    if (rx_w_index < FB) begin
      rx_w_play <= rx_w_cur[rx_w_index*8+:8];
      rx_w_index = rx_w_index + 1;
    end else begin
      rx_w_play <= '0;
    end
  end

  always @(posedge rx_e_clk) begin
    if (rx_e_index == FB) begin
      if (rx_e_next_seq != rx_e_taken_seq) begin
        rx_e_cur = rx_e_next;
        rx_e_taken_seq <= rx_e_taken_seq + 1;
        rx_e_index = 0;
      end else if (rx_e_taken_seq != 0) begin
        rx_e_underrun <= rx_e_underrun + 1;
      end
    end
    if (rx_e_index < FB) begin
      rx_e_play <= rx_e_cur[rx_e_index*8+:8];
      rx_e_index = rx_e_index + 1;
    end else begin
      rx_e_play <= '0;
    end
  end

  // transmit frame position, locked to the first framing word seen on tx_w_data
  localparam logic [31:0] WORD_LAST = 3 * N + 2;

  logic [39:0] tx_word_last = '0;
  logic [47:0] tx_word;
  logic tx_word_seen;
  logic tx_locked = 1'b0;
  logic [31:0] tx_pos = 0;
  logic [31:0] tx_frame = 0;
  logic [31:0] tx_word_stray = 0;
  logic [31:0] tx_word_missing = 0;

  assign tx_word = {tx_word_last, tx_w_data};
  assign tx_word_seen = tx_word == 48'hF6F6F6_282828;

  always @(posedge tx_clk) begin
    tx_word_last <= tx_word[39:0];
    if (!tx_locked) begin
      if (tx_word_seen) begin
        tx_locked <= 1'b1;
        tx_pos <= WORD_LAST + 1;
      end
    end else begin
      if (tx_word_seen && tx_pos != WORD_LAST) tx_word_stray <= tx_word_stray + 1;
      if (!tx_word_seen && tx_pos == WORD_LAST) tx_word_missing <= tx_word_missing + 1;
      tx_pos <= tx_pos == FB - 1 ? 0 : tx_pos + 1;
      if (tx_pos == FB - 1) tx_frame <= tx_frame + 1;
    end
  end

  // Line error inserter on the way into the loop. The testbench loads entries of {ports, mask, index,
  // frame}, sorted by frame and index, and each one flips the mask bits of one transmit byte. An entry that
  // is already past when it comes up is skipped and counted.
  localparam int ERR_ENTRIES = 256;
  localparam int ERR_W = 58;

  logic [ERR_ENTRIES*ERR_W-1:0] err_table;
  logic [31:0] err_entries = 0;
  logic [31:0] err_next = 0;
  logic [31:0] err_applied = 0;
  logic [31:0] err_missed = 0;
  logic [ERR_W-1:0] err_entry;
  logic [47:0] err_key;
  logic [47:0] tx_key;
  logic err_pending;
  logic err_hit;
  logic [7:0] err_w_mask;
  logic [7:0] err_e_mask;

  assign err_entry = err_table[err_next[7:0]*ERR_W+:ERR_W];
  assign err_key = err_entry[47:0];
  assign tx_key = {tx_pos[15:0], tx_frame};
  assign err_pending = tx_locked && err_next < err_entries;
  assign err_hit = err_pending && err_key == tx_key;
  assign err_w_mask = err_hit && err_entry[56] ? err_entry[55:48] : '0;
  assign err_e_mask = err_hit && err_entry[57] ? err_entry[55:48] : '0;

  always @(posedge tx_clk) begin
    if (err_hit) begin
      err_next    <= err_next + 1;
      err_applied <= err_applied + 1;
    end else if (err_pending && (err_key[31:0] < tx_frame ||
                                 (err_key[31:0] == tx_frame && err_key[47:32] < tx_pos[15:0]))) begin
      err_next   <= err_next + 1;
      err_missed <= err_missed + 1;
    end
  end

  // loopback, written on tx_clk and read on the receive clock at the same frequency
  logic [7:0] loop_w_mem[LOOP_DEPTH];
  logic [7:0] loop_e_mem[LOOP_DEPTH];
  logic [63:0] loop_wr = 0;
  logic [63:0] loop_w_rd = 0;
  logic [63:0] loop_e_rd = 0;
  logic [15:0] loop_w_pair = '0;
  logic [15:0] loop_e_pair = '0;

  always @(posedge tx_clk) begin
    loop_w_mem[loop_wr[LOOP_AW-1:0]] <= tx_w_data ^ err_w_mask;
    loop_e_mem[loop_wr[LOOP_AW-1:0]] <= tx_e_data ^ err_e_mask;
    loop_wr <= loop_wr + 1;
  end

  always @(posedge rx_w_clk) begin
    if (loop_en && loop_wr > 64'(loop_delay)) begin
      if (loop_w_rd == 0) loop_w_rd <= loop_wr - 64'(loop_delay);
      else loop_w_rd <= loop_w_rd + 1;
      loop_w_pair <= {loop_w_pair[7:0], loop_w_mem[loop_w_rd[LOOP_AW-1:0]]};
    end
  end

  always @(posedge rx_e_clk) begin
    if (loop_en && loop_wr > 64'(loop_delay)) begin
      if (loop_e_rd == 0) loop_e_rd <= loop_wr - 64'(loop_delay);
      else loop_e_rd <= loop_e_rd + 1;
      loop_e_pair <= {loop_e_pair[7:0], loop_e_mem[loop_e_rd[LOOP_AW-1:0]]};
    end
  end

  assign rx_w_data = loop_en ? 8'(loop_w_pair >> (4'd8 - 4'(loop_shift))) : rx_w_play;
  assign rx_e_data = loop_en ? 8'(loop_e_pair >> (4'd8 - 4'(loop_shift))) : rx_e_play;

  // tributary ingress playback: {stamp, data, 6'b0, override, valid, 6'b0, slot}
  logic [FB*IN_W-1:0] in_next;
  logic [31:0] in_next_seq = 0;
  logic [31:0] in_taken_seq = 0;
  logic [31:0] in_underrun = 0;
  logic [63:0] in_start = 0;
  logic [FB*IN_W-1:0] in_cur;
  logic [31:0] in_index = FB;
  logic in_playing = 1'b0;
  logic [IN_W-1:0] in_word;
  logic [E1_W-1:0] in_slot_count;

  always @(posedge tx_clk) begin
    if (in_index == FB && (in_playing || (in_next_seq != 0 && cycle + 1 >= in_start))) begin
      if (in_next_seq != in_taken_seq) begin
        in_cur = in_next;
        in_taken_seq <= in_taken_seq + 1;
        in_index = 0;
        in_playing <= 1'b1;
      end else if (in_playing) begin
        in_underrun <= in_underrun + 1;
      end
    end
    if (in_index < FB) begin
      in_word <= in_cur[in_index*IN_W+:IN_W];
      in_index = in_index + 1;
    end else begin
      in_word <= '0;
    end
    in_slot_count <= E1_W'((cycle + 1) % E1S);
  end

  assign trib_in_slot  = in_word[17] ? in_word[E1_W-1:0] : in_slot_count;
  assign trib_in_valid = in_word[16];
  assign trib_in_data  = in_word[31:24];
  assign trib_in_stamp = in_word[47:32];

  // capture of both transmit lines and the tributary egress, one frame per buffer
  logic cap_en = 1'b0;
  logic [FB*16-1:0] cap_line_fill;
  logic [FB*EG_W-1:0] cap_egress_fill;
  logic [FB*16-1:0] cap_line;
  logic [FB*EG_W-1:0] cap_egress;
  logic [31:0] cap_index = 0;
  logic [31:0] cap_seq = 0;
  logic [63:0] cap_base = 0;
  logic [63:0] cap_fill_base = 0;
  logic [TTB_W-1:0] cap_time = '0;
  logic [TTB_W-1:0] cap_fill_time = '0;

  always @(posedge tx_clk) begin
    if (!cap_en) begin
      cap_index = 0;
    end else begin
      if (cap_index == 0) begin
        cap_fill_base = cycle;
        cap_fill_time = trib_time;
      end
      cap_line_fill[cap_index*16+:16] = {tx_e_data, tx_w_data};
      cap_egress_fill[cap_index*EG_W+:EG_W] = {
        trib_out_stamp, trib_out_data, 5'(0), trib_out_valid, 10'(trib_out_slot)
      };
      cap_index = cap_index + 1;
      // Blocking, because Verilator copies a variable that takes a nonblocking assignment into a shadow and
      // back on every clock, and these buffers are the size of a frame. Only the testbench reads them.
      if (cap_index == FB) begin
        cap_line = cap_line_fill;
        cap_egress = cap_egress_fill;
        cap_base = cap_fill_base;
        cap_time = cap_fill_time;
        cap_seq <= cap_seq + 1;
        cap_index = 0;
      end
    end
  end

  // received DCC bytes are accepted and counted
  always @(posedge tx_clk) begin
    for (int i = 0; i < 4; i++) begin
      if (dcc_valid[i] && dcc_ready[i]) dcc_count[i] <= dcc_count[i] + 1;
    end
  end

  cpd_top u_dut (
      .rx_w_clk      (rx_w_clk),
      .rx_w_rst_n    (rx_w_rst_n),
      .rx_w_data     (rx_w_data),
      .rx_e_clk      (rx_e_clk),
      .rx_e_rst_n    (rx_e_rst_n),
      .rx_e_data     (rx_e_data),
      .tx_clk        (tx_clk),
      .tx_rst_n      (tx_rst_n),
      .tx_w_data     (tx_w_data),
      .tx_e_data     (tx_e_data),
      .trib_in_slot  (trib_in_slot),
      .trib_in_valid (trib_in_valid),
      .trib_in_data  (trib_in_data),
      .trib_in_stamp (trib_in_stamp),
      .trib_out_slot (trib_out_slot),
      .trib_out_valid(trib_out_valid),
      .trib_out_data (trib_out_data),
      .trib_out_stamp(trib_out_stamp),
      .trib_time     (trib_time),
      .trib_time_e3  (trib_time_e3),
      .trib_time_ds3 (trib_time_ds3),
      .dccr_w_valid  (dcc_valid[0]),
      .dccr_w_data   (dcc_data[0]),
      .dccr_w_ready  (dcc_ready[0]),
      .dccm_w_valid  (dcc_valid[1]),
      .dccm_w_data   (dcc_data[1]),
      .dccm_w_ready  (dcc_ready[1]),
      .dccr_e_valid  (dcc_valid[2]),
      .dccr_e_data   (dcc_data[2]),
      .dccr_e_ready  (dcc_ready[2]),
      .dccm_e_valid  (dcc_valid[3]),
      .dccm_e_data   (dcc_data[3]),
      .dccm_e_ready  (dcc_ready[3]),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq)
  );

`ifndef SYNTHESIS
  // harness checks
  logic [6:0] tx_up_cycles = '0;
  logic [E1_W-1:0] egress_slot_last = '0;
  logic egress_slot_ok;
  logic [15:0] egress_lead;
  // groups whose egress stamps are on an E3 or DS3 time base, set by the testbench
  logic [3*N-1:0] egress_group_mask = '0;
  logic [REG_ADDR_W-1:0] paddr_last = '0;
  logic pwrite_last = 1'b0;
  logic [REG_DATA_W-1:0] pwdata_last = '0;

  always @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) tx_up_cycles <= '0;
    else if (tx_up_cycles != '1) tx_up_cycles <= tx_up_cycles + 1;
  end

  always @(posedge tx_clk) begin
    egress_slot_last <= trib_out_slot;
    paddr_last <= paddr;
    pwrite_last <= pwrite;
    pwdata_last <= pwdata;
  end

  assign egress_slot_ok = trib_out_slot == E1_W'((32'(egress_slot_last) + 1) % E1S);
  assign egress_lead = trib_out_stamp - trib_time;

  apb_setup_then_access :
  assert property (@(posedge tx_clk) psel && !penable |=> psel && penable)
  else $error("apb: setup phase not followed by access phase");

  apb_hold_until_ready :
  assert property (@(posedge tx_clk) psel && penable && !pready |=>
                   paddr == paddr_last && pwrite == pwrite_last && pwdata == pwdata_last)
  else $error("apb: request changed before pready");

  egress_slot_steps :
  assert property (@(posedge tx_clk) tx_up_cycles == '1 |-> egress_slot_ok)
  else $error("egress slot %0d after %0d", trib_out_slot, egress_slot_last);

  egress_stamp_lead :
  assert property (@(posedge tx_clk) tx_up_cycles == '1 && trib_out_valid &&
                   !egress_group_mask[32'(trib_out_slot) / 21] |->
                   egress_lead >= 16'd384 && egress_lead < 16'd512)
  else $error("egress stamp lead %0d outside 384..511", egress_lead);

  // a west receive reset may withdraw the byte, as the interface allows
  dccr_west_hold :
  assert property (@(posedge tx_clk) tx_rst_n && rx_w_rst_n && dcc_valid[0] && !dcc_ready[0] |=> dcc_valid[0])
  else $error("dccr west dropped a byte before ready");

  // The cover points probe signals inside cpd_top, which a synthesized netlist no longer has.
`ifndef CPD_GATES

  // cover points of the test plan, read back from the coverage data files
  logic [1:0] in_frame_last = '0;
  logic [2:0] framer_offset;
  logic framer_declare;
  logic [N-1:0] ndf_slots = '0;
  logic [63:0] ndf_cycle = '0;
  logic au4_adjust_seen = 1'b0;
  logic [63:0] au4_adjust_cycle = '0;
  logic msp_pending = 1'b0;
  logic [63:0] msp_switch_cycle = '0;
  logic [1:0] since_tx_release = '0;
  logic [1:0] since_rx_w_release = '0;
  logic [1:0] since_rx_e_release = '0;
  logic [2:0] resets_last = '0;
  logic [2:0] resets_fell;

  assign framer_offset  = u_dut.g_line[0].u_rx_framer.declare_offset;
  assign framer_declare = u_dut.g_line[0].u_rx_framer.declare;

  // west pointer events, stamped in transmit cycles
  always @(posedge rx_w_clk) begin
    if (|u_dut.rx_ptr_ndf[0]) begin
      ndf_slots <= u_dut.rx_ptr_ndf[0];
      ndf_cycle <= cycle;
    end
    if (|(u_dut.rx_ptr_inc[0] | u_dut.rx_ptr_dec[0])) begin
      au4_adjust_seen  <= 1'b1;
      au4_adjust_cycle <= cycle;
    end
  end

  // MSP switch cycle, and the first payload byte of copy A after it
  always @(posedge tx_clk) begin
    if (u_dut.msp_switch) msp_pending <= 1'b1;
    else if (u_dut.xc_a_beat.pl && u_dut.xc_a_beat.side.mf_valid) msp_pending <= 1'b0;
    if (u_dut.msp_switch) msp_switch_cycle <= cycle;
  end

  // reset inputs and line state on the transmit clock
  always @(posedge tx_clk) begin
    since_tx_release   <= !tx_rst_n ? '0 : since_tx_release + 2'(since_tx_release != '1);
    since_rx_w_release <= !rx_w_rst_n ? '0 : since_rx_w_release + 2'(since_rx_w_release != '1);
    since_rx_e_release <= !rx_e_rst_n ? '0 : since_rx_e_release + 2'(since_rx_e_release != '1);
    resets_last        <= {rx_e_rst_n, rx_w_rst_n, tx_rst_n};
    in_frame_last      <= {!u_dut.rx_oof[1], !u_dut.rx_oof[0]};
  end

  assign resets_fell = resets_last & ~{rx_e_rst_n, rx_w_rst_n, tx_rst_n};

  // framing
  cp_frame_offset_0 :
  cover property (@(posedge rx_w_clk) framer_declare && framer_offset == 3'd0);
  cp_frame_offset_1 :
  cover property (@(posedge rx_w_clk) framer_declare && framer_offset == 3'd1);
  cp_frame_offset_2 :
  cover property (@(posedge rx_w_clk) framer_declare && framer_offset == 3'd2);
  cp_frame_offset_3 :
  cover property (@(posedge rx_w_clk) framer_declare && framer_offset == 3'd3);
  cp_frame_offset_4 :
  cover property (@(posedge rx_w_clk) framer_declare && framer_offset == 3'd4);
  cp_frame_offset_5 :
  cover property (@(posedge rx_w_clk) framer_declare && framer_offset == 3'd5);
  cp_frame_offset_6 :
  cover property (@(posedge rx_w_clk) framer_declare && framer_offset == 3'd6);
  cp_frame_offset_7 :
  cover property (@(posedge rx_w_clk) framer_declare && framer_offset == 3'd7);
  cp_false_word_rival :
  cover property (@(posedge rx_w_clk) framer_declare && u_dut.g_line[0].u_rx_framer.rivals);

  // pointers and multiframes
  cp_au4_inc_after_ndf :
  cover property (@(posedge rx_w_clk) |(u_dut.rx_ptr_inc[0] & ndf_slots) &&
                  cycle - ndf_cycle > 64'(FB) / 2 && cycle - ndf_cycle < 64'(FB) * 3 / 2);
  // A TU-12 adjustment sent in the same received frame as an AU-4 adjustment takes effect in the lane
  // about five frames later, at the next TU-12 multiframe.
  cp_au4_and_tu12_adjust :
  cover property (@(posedge tx_clk) u_dut.vc12_a.valid && (u_dut.vc12_a.inc || u_dut.vc12_a.dec) &&
                  au4_adjust_seen && cycle - au4_adjust_cycle < 64'(FB) * 6);
  cp_h4_sequence_error :
  cover property (@(posedge tx_clk) (u_dut.g_line[0].u_ho_pohmon.poh_h4 && u_dut.g_line[0].u_ho_pohmon.h4_err) ||
                  (u_dut.g_line[1].u_ho_pohmon.poh_h4 && u_dut.g_line[1].u_ho_pohmon.h4_err));

  // protection
  cp_msp_switch_mid_multiframe :
  cover property (@(posedge tx_clk) msp_pending && u_dut.xc_a_beat.pl && u_dut.xc_a_beat.side.mf_valid &&
                  u_dut.xc_a_beat.side.mf != 2'd0);
  cp_sncp_switch :
  cover property (@(posedge tx_clk) por_done && u_dut.sncp_switch);

  // resets alone in traffic, and an access right after each
  // A receive reset clears its framer at once, so the in-frame state is taken from the cycle before.
  cp_reset_tx_alone :
  cover property (@(posedge tx_clk) por_done && resets_fell == 3'b001 && rx_w_rst_n && rx_e_rst_n &&
                  in_frame_last == 2'b11);
  cp_reset_rx_west_alone :
  cover property (@(posedge tx_clk) por_done && resets_fell == 3'b010 && tx_rst_n && rx_e_rst_n &&
                  in_frame_last[0]);
  cp_reset_rx_east_alone :
  cover property (@(posedge tx_clk) por_done && resets_fell == 3'b100 && tx_rst_n && rx_w_rst_n &&
                  in_frame_last[1]);
  cp_access_after_tx_reset :
  cover property (@(posedge tx_clk) por_done && psel && !penable && since_tx_release inside {2'd1, 2'd2});
  cp_access_after_rx_west_reset :
  cover property (@(posedge tx_clk) por_done && psel && !penable && since_rx_w_release inside {2'd1, 2'd2});
  cp_access_after_rx_east_reset :
  cover property (@(posedge tx_clk) por_done && psel && !penable && since_rx_e_release inside {2'd1, 2'd2});

  // host and elastic stores
  cp_commit :
  cover property (@(posedge tx_clk) por_done && u_dut.commit);
  cp_slip_hopp :
  cover property (@(posedge tx_clk) tx_up_cycles == '1 && (|u_dut.hopp_slip[0] || |u_dut.hopp_slip[1]));
  cp_slip_desync :
  cover property (@(posedge tx_clk) tx_up_cycles == '1 && u_dut.desync_slip);
  cp_slip_mapper :
  cover property (@(posedge tx_clk) tx_up_cycles == '1 && u_dut.mapper_slip);

  // received section status and orderwire
  localparam logic [REG_ADDR_W-1:0] LINE_EVT_WEST = 16'h0814;
  localparam logic [REG_ADDR_W-1:0] LINE_EVT_EAST = 16'h0824;
  localparam int LINE_EVT_OW = 21;

  logic apb_read_done;

  assign apb_read_done = psel && penable && pready && !pwrite;

  cp_rx_k_change :
  cover property (@(posedge tx_clk) (u_dut.rpt_valid[0] && u_dut.rpt[0].k_change) ||
                  (u_dut.rpt_valid[1] && u_dut.rpt[1].k_change));
  cp_rx_s1_change :
  cover property (@(posedge tx_clk) (u_dut.rpt_valid[0] && u_dut.rpt[0].s1_change) ||
                  (u_dut.rpt_valid[1] && u_dut.rpt[1].s1_change));
  cp_rx_j0_accepted :
  cover property (@(posedge tx_clk) (u_dut.rpt_valid[0] && u_dut.rpt[0].j0_change) ||
                  (u_dut.rpt_valid[1] && u_dut.rpt[1].j0_change));
  cp_rx_ow_event_read :
  cover property (@(posedge tx_clk) apb_read_done && (paddr == LINE_EVT_WEST || paddr == LINE_EVT_EAST) &&
                  prdata[LINE_EVT_OW]);

  // data communication channels
  cp_dccr_received :
  cover property (@(posedge tx_clk) (dcc_valid[0] && dcc_ready[0]) || (dcc_valid[2] && dcc_ready[2]));
  cp_dccm_received :
  cover property (@(posedge tx_clk) (dcc_valid[1] && dcc_ready[1]) || (dcc_valid[3] && dcc_ready[3]));
  cp_dcc_overflow :
  cover property (@(posedge tx_clk) por_done && (u_dut.dcc_ovf[0][0] || u_dut.dcc_ovf[0][1] ||
                  u_dut.dcc_ovf[1][0] || u_dut.dcc_ovf[1][1]));
  cp_dcc_sent :
  cover property (@(posedge tx_clk) |(u_dut.dcc_tx_pop[0] & u_dut.dcc_tx_avail[0]) ||
                  |(u_dut.dcc_tx_pop[1] & u_dut.dcc_tx_avail[1]));

  // J2 messages of the VC-12 chosen by LO_J2_SEL, with the CRC-7 checked here
  localparam logic [MFI_W-1:0] J2_MFI = 8'd35;

  cpd_j2_sel_t j2_sel;
  cpd_vc12_beat_t j2_beat;
  logic j2_sel_ok;
  tpos_t j2_pos;
  logic [4:0] j2_count = '0;
  logic [6:0] j2_crc_sent = '0;
  logic [6:0] j2_crc = '0;
  logic j2_bad_crc = 1'b0;

  function automatic logic [6:0] crc7_byte(logic [6:0] crc, logic [7:0] data);
    logic [6:0] next = crc;
    for (int i = 7; i >= 0; i--) next = {next[5:0], 1'b0} ^ (data[i] ^ next[6] ? 7'h09 : 7'h00);
    return next;
  endfunction

  assign j2_sel = u_dut.cfg.lo.j2_sel;
  assign j2_beat = j2_sel.lane ? u_dut.vc12_b : u_dut.vc12_a;
  assign j2_sel_ok = j2_sel.k inside {[2'd1 : 2'd3]} && j2_sel.l inside {[3'd1 : 3'd7]} &&
      j2_sel.m inside {[2'd1 : 2'd3]} && 32'(j2_sel.slot) < N;
  assign j2_pos = tpos_t'(32'(j2_sel.slot) * 63 + (32'(j2_sel.k) - 1) * 21 + (32'(j2_sel.l) - 1) * 3 +
                          32'(j2_sel.m) - 1);

  always @(posedge tx_clk) begin
    j2_bad_crc <= 1'b0;
    if (j2_sel_ok && j2_beat.valid && j2_beat.pos == j2_pos && j2_beat.mfi == J2_MFI) begin
      if (j2_beat.data[7]) begin
        j2_count    <= 5'd1;
        j2_crc_sent <= j2_beat.data[6:0];
        j2_crc      <= crc7_byte(7'd0, 8'h80);
      end else if (j2_count != 0 && j2_count < 5'd16) begin
        j2_count <= j2_count + 1'b1;
        j2_crc   <= crc7_byte(j2_crc, j2_beat.data);
        if (j2_count == 5'd15) j2_bad_crc <= crc7_byte(j2_crc, j2_beat.data) != j2_crc_sent;
      end else begin
        j2_count <= '0;
      end
    end
  end

  cp_j2_crc_rejected :
  cover property (@(posedge tx_clk) j2_bad_crc);
  cp_j2_accepted :
  cover property (@(posedge tx_clk) por_done && (u_dut.j2_acc[0].change || u_dut.j2_acc[1].change));

  // concatenated groups as the POH monitors report them
  logic [1:0] group_4c;
  logic [1:0] group_16c;
  logic [1:0] group_4c_last = '0;
  logic [1:0] group_16c_last = '0;

  if (N == 16) begin : g_group_probe
    for (genvar l = 0; l < 2; l++) begin : g_line
      logic [15:0] concat;

      for (genvar s = 0; s < 16; s++) begin : g_slot
        assign concat[s] = u_dut.ho_sts[l][s].concat;
      end

      assign group_16c[l] = !concat[0] && &concat[15:1];
      assign group_4c[l] = !(&concat[15:1]) &&
          ((!concat[0] && concat[4] && concat[8] && concat[12]) ||
           (!concat[1] && concat[5] && concat[9] && concat[13]) ||
           (!concat[2] && concat[6] && concat[10] && concat[14]) ||
           (!concat[3] && concat[7] && concat[11] && concat[15]));
    end
  end else begin : g_no_groups
    assign group_16c = '0;
    assign group_4c  = '0;
  end

  always @(posedge tx_clk) begin
    group_4c_last  <= group_4c;
    group_16c_last <= group_16c;
  end

  cp_group_4c_formed :
  cover property (@(posedge tx_clk) por_done && |(group_4c & ~group_4c_last));
  cp_group_16c_formed :
  cover property (@(posedge tx_clk) por_done && |(group_16c & ~group_16c_last));
  cp_group_split_ais :
  cover property (@(posedge tx_clk) por_done && u_dut.u_vc4_xc.r1_live &&
                  ((u_dut.u_vc4_xc.r1_byte[0].side.group == GROUP_4C &&
                    u_dut.xc_break_4c[0][u_dut.u_vc4_xc.r1_pos.slot]) ||
                   (u_dut.u_vc4_xc.r1_byte[0].side.group == GROUP_16C &&
                    u_dut.xc_break_16c[0][u_dut.u_vc4_xc.r1_pos.slot])));

  // TU-12 pointer taken from a line tracker after a change to a line source
  logic renew_line_seen = 1'b0;
  logic [63:0] renew_line_cycle = '0;

  always @(posedge tx_clk) begin
    if (u_dut.xc_a_beat.side.renew && u_dut.xc_a_from.line) begin
      renew_line_seen  <= 1'b1;
      renew_line_cycle <= cycle;
    end
  end

  cp_msp_tracker_handover :
  cover property (@(posedge tx_clk) renew_line_seen && cycle - renew_line_cycle < 64'd64 && u_dut.vc12_a.valid &&
                  u_dut.vc12_a.ndf);

  // SNCP timers, followed per E1 from the selector output and the copy status it reads
  logic [E1S-1:0] copy_a_sf = '0;
  logic [E1S-1:0] copy_b_sf = '0;
  tpos_t sts_a_addr_last = '0;
  tpos_t sts_b_addr_last = '0;
  logic [E1S-1:0] holdoff_running = '0;
  logic [E1S-1:0] sncp_wtr_running = '0;
  logic [FRAME_W-1:0] holdoff_start[E1S];
  logic [FRAME_W-1:0] sncp_wtr_start[E1S];
  cpd_sncp_sel_t sel;
  logic sel_a_sf;
  logic sel_b_sf;
  logic [31:0] holdoff_elapsed;
  logic [31:0] sncp_wtr_elapsed;

  assign sel = u_dut.sncp_sel;
  assign sel_a_sf = copy_a_sf[sel.pos_a];
  assign sel_b_sf = copy_b_sf[sel.pos_b];
  assign holdoff_elapsed = 32'(FRAME_W'(u_dut.tm.frame - holdoff_start[sel.e1]));
  assign sncp_wtr_elapsed = 32'(FRAME_W'(u_dut.tm.frame - sncp_wtr_start[sel.e1]));

  always @(posedge tx_clk) begin
    sts_a_addr_last <= u_dut.sts_a_addr;
    sts_b_addr_last <= u_dut.sts_b_addr;
    copy_a_sf[sts_a_addr_last] <= u_dut.sts_a.ais || u_dut.sts_a.lop || u_dut.sts_a.uneq || u_dut.sts_a.plm ||
        (u_dut.sts_a.tim && u_dut.cfg.sncp.tim_sf);
    copy_b_sf[sts_b_addr_last] <= u_dut.sts_b.ais || u_dut.sts_b.lop || u_dut.sts_b.uneq || u_dut.sts_b.plm ||
        (u_dut.sts_b.tim && u_dut.cfg.sncp.tim_sf);
    if (sel.valid) begin
      if (sel.sel_b || !sel_a_sf) begin
        holdoff_running[sel.e1] <= 1'b0;
      end else if (!holdoff_running[sel.e1]) begin
        holdoff_running[sel.e1] <= 1'b1;
        holdoff_start[sel.e1]   <= u_dut.tm.frame;
      end
      if (!sel.sel_b || sel_a_sf || sel_b_sf) begin
        sncp_wtr_running[sel.e1] <= 1'b0;
      end else if (!sncp_wtr_running[sel.e1]) begin
        sncp_wtr_running[sel.e1] <= 1'b1;
        sncp_wtr_start[sel.e1]   <= u_dut.tm.frame;
      end
    end
  end

  cp_sncp_holdoff_expired :
  cover property (@(posedge tx_clk) sel.valid && sel.switched && sel.sel_b && sel_a_sf &&
                  holdoff_running[sel.e1] && u_dut.cfg.sncp.holdoff_frames != 0 &&
                  holdoff_elapsed >= 32'(u_dut.cfg.sncp.holdoff_frames));
  cp_sncp_holdoff_cancelled :
  cover property (@(posedge tx_clk) sel.valid && !sel.sel_b && !sel_a_sf && holdoff_running[sel.e1] &&
                  u_dut.cfg.sncp.holdoff_frames != 0);
  cp_sncp_wtr_expired :
  cover property (@(posedge tx_clk) sel.valid && sel.switched && !sel.sel_b && sncp_wtr_running[sel.e1] &&
                  u_dut.cfg.sncp.revertive && u_dut.cfg.sncp.wtr_frames != 0 &&
                  sncp_wtr_elapsed + 1 >= 32'(u_dut.cfg.sncp.wtr_frames));
  cp_sncp_wtr_interrupted :
  cover property (@(posedge tx_clk) sel.valid && sel.sel_b && sel_a_sf && sncp_wtr_running[sel.e1] &&
                  u_dut.cfg.sncp.revertive && u_dut.cfg.sncp.wtr_frames != 0);

  // MSP wait-to-restore, counted in frame starts of the cross-connect without a request
  logic msp_request;
  logic msp_on_protection;
  logic [31:0] msp_quiet_frames = '0;

  assign msp_request = |u_dut.line_sf || |u_dut.line_sd || u_dut.cfg.msp.cmd != MSP_CLEAR;
  assign msp_on_protection = u_dut.msp_east != u_dut.cfg.msp.work_east;

  always @(posedge tx_clk) begin
    if (msp_request) msp_quiet_frames <= '0;
    else if (u_dut.tm_xc.pos.fs && msp_quiet_frames != '1) msp_quiet_frames <= msp_quiet_frames + 1;
  end

  cp_msp_wtr_expired :
  cover property (@(posedge tx_clk) u_dut.msp_switch && !msp_request && u_dut.cfg.msp.enable &&
                  u_dut.cfg.msp.revertive && u_dut.cfg.msp.wtr_frames != 0 &&
                  msp_quiet_frames >= 32'(u_dut.cfg.msp.wtr_frames));
  cp_msp_wtr_interrupted :
  cover property (@(posedge tx_clk) msp_request && msp_on_protection && u_dut.cfg.msp.enable &&
                  u_dut.cfg.msp.revertive && msp_quiet_frames != 0 &&
                  msp_quiet_frames < 32'(u_dut.cfg.msp.wtr_frames));

  // transmit K2 overrides at each transmit frame start
  logic [1:0] tx_force_rdi;
  logic [1:0] tx_force_ais;
  logic [1:0] tx_auto_rdi;

  for (genvar p = 0; p < 2; p++) begin : g_port
    assign tx_force_ais[p] = u_dut.cfg.txport[p].force_ms_ais;
    assign tx_force_rdi[p] = u_dut.cfg.txport[p].force_ms_rdi && !tx_force_ais[p];
    assign tx_auto_rdi[p] = u_dut.cfg.txport[p].auto_ms_rdi && !u_dut.cfg.txport[p].force_ms_rdi &&
        !tx_force_ais[p] && u_dut.line_fail[p];
  end

  cp_tx_ms_rdi_forced :
  cover property (@(posedge tx_clk) tx_up_cycles == '1 && u_dut.tm.pos.fs && |tx_force_rdi);
  cp_tx_ms_rdi_auto :
  cover property (@(posedge tx_clk) tx_up_cycles == '1 && por_done && u_dut.tm.pos.fs && |tx_auto_rdi);
  cp_tx_ms_ais_forced :
  cover property (@(posedge tx_clk) tx_up_cycles == '1 && u_dut.tm.pos.fs && |tx_force_ais);

  // B2 count of a frame received during MS-AIS
  cp_b2_suppressed_ms_ais :
  cover property (@(posedge tx_clk) (u_dut.rpt_valid[0] && u_dut.line_sts[0].ms_ais && u_dut.rpt[0].b2_err == '0) ||
                  (u_dut.rpt_valid[1] && u_dut.line_sts[1].ms_ais && u_dut.rpt[1].b2_err == '0));
  cp_b1_counted_ms_ais :
  cover property (@(posedge tx_clk) (u_dut.rpt_valid[0] && u_dut.line_sts[0].ms_ais && u_dut.rpt[0].b2_err == '0 &&
                                     u_dut.rpt[0].b1_err != '0) ||
                  (u_dut.rpt_valid[1] && u_dut.line_sts[1].ms_ais && u_dut.rpt[1].b2_err == '0 &&
                   u_dut.rpt[1].b1_err != '0));

  // TU-3 interpreter events of both lanes, on TUG-3s that the lane holds as TU-3s
  // The first usable pointer after a structure or source change is taken as an NDF by the fast path, which
  // the NDF point leaves out.
  logic [1:0] tu3_on;
  logic [1:0] tu3_inc;
  logic [1:0] tu3_dec;
  logic [1:0] tu3_ndf;
  logic [1:0] tu3_new;
  logic [1:0] tu3_ais;
  logic [1:0] tu3_lop;

  assign tu3_on = {u_dut.u_lo_rx_b.u_vc3.u_tu3.tu3_now, u_dut.u_lo_rx_a.u_vc3.u_tu3.tu3_now};
  assign tu3_inc = tu3_on & {u_dut.u_lo_rx_b.u_vc3.u_tu3.event_inc, u_dut.u_lo_rx_a.u_vc3.u_tu3.event_inc};
  assign tu3_dec = tu3_on & {u_dut.u_lo_rx_b.u_vc3.u_tu3.event_dec, u_dut.u_lo_rx_a.u_vc3.u_tu3.event_dec};
  assign tu3_ndf = tu3_on &
      {u_dut.u_lo_rx_b.u_vc3.u_tu3.event_ndf && !u_dut.u_lo_rx_b.u_vc3.u_tu3.fast_take,
       u_dut.u_lo_rx_a.u_vc3.u_tu3.event_ndf && !u_dut.u_lo_rx_a.u_vc3.u_tu3.fast_take};
  assign tu3_new = tu3_on & {u_dut.u_lo_rx_b.u_vc3.u_tu3.event_new3, u_dut.u_lo_rx_a.u_vc3.u_tu3.event_new3};
  assign tu3_ais = tu3_on & {u_dut.u_lo_rx_b.u_vc3.u_tu3.event_ais, u_dut.u_lo_rx_a.u_vc3.u_tu3.event_ais};
  assign tu3_lop = tu3_on & {u_dut.u_lo_rx_b.u_vc3.u_tu3.event_lop, u_dut.u_lo_rx_a.u_vc3.u_tu3.event_lop};

  cp_tu3_inc :
  cover property (@(posedge tx_clk) por_done && |tu3_inc);
  cp_tu3_dec :
  cover property (@(posedge tx_clk) por_done && |tu3_dec);
  cp_tu3_ndf :
  cover property (@(posedge tx_clk) por_done && |tu3_ndf);
  cp_tu3_new_pointer :
  cover property (@(posedge tx_clk) por_done && |tu3_new);
  cp_tu3_ais :
  cover property (@(posedge tx_clk) por_done && |tu3_ais);
  cp_tu3_lop :
  cover property (@(posedge tx_clk) por_done && |tu3_lop);

  // C-3 destuffers of both lanes, one C bit of five against the other four
  cp_c3_cbit_one_outvoted :
  cover property (@(posedge tx_clk) por_done && (u_dut.u_desync.u_c3_a.cbit_one_outvoted ||
                                                 u_dut.u_desync.u_c3_b.cbit_one_outvoted));

  // C-3 builder decisions, both E3 opportunities data or both stuff, and the DS3 S bit either way
  cp_c3_map_e3_more :
  cover property (@(posedge tx_clk) por_done && u_dut.u_mapper.u_c3.just_data_e3);
  cp_c3_map_e3_less :
  cover property (@(posedge tx_clk) por_done && u_dut.u_mapper.u_c3.just_stuff_e3);
  cp_c3_map_ds3_data :
  cover property (@(posedge tx_clk) por_done && u_dut.u_mapper.u_c3.just_data_ds3);
  cp_c3_map_ds3_stuff :
  cover property (@(posedge tx_clk) por_done && u_dut.u_mapper.u_c3.just_stuff_ds3);

  // mode change committed at a frame start inside a pass of the group, seen by the ingress and egress engines
  cp_group_mode_change_add :
  cover property (@(posedge tx_clk) por_done && u_dut.u_mapper.u_group.mode_change_inside);
  cp_group_mode_change_drop :
  cover property (@(posedge tx_clk) por_done && u_dut.u_desync.u_group.group_mode_change);

  // refusals of the group and TUG-3 tables, and of an E1 address into a TU-3
  cp_tbl_refuse_e1_in_tu3 :
  cover property (@(posedge tx_clk) por_done && u_dut.u_vc12_xc.refuse_tu3);
  cp_tbl_refuse_group_in_tug2 :
  cover property (@(posedge tx_clk) por_done && u_dut.u_vc12_xc.u_grp_tables.refuse_grp_tug2);
  cp_tbl_refuse_add_taken :
  cover property (@(posedge tx_clk) por_done && u_dut.u_vc12_xc.u_grp_tables.refuse_add_taken);
  cp_tbl_refuse_mixed_rate :
  cover property (@(posedge tx_clk) por_done && u_dut.u_vc12_xc.u_grp_tables.refuse_rate);
  cp_tbl_refuse_tu3_under_e1 :
  cover property (@(posedge tx_clk) por_done && u_dut.u_vc12_xc.u_grp_tables.refuse_to_tu3);
  cp_tbl_refuse_tug2_under_group :
  cover property (@(posedge tx_clk) por_done && u_dut.u_vc12_xc.u_grp_tables.refuse_to_tug2);
  cp_tbl_refuse_field :
  cover property (@(posedge tx_clk) por_done && u_dut.u_vc12_xc.u_grp_tables.refuse_field);
  cp_tbl_refuse_index :
  cover property (@(posedge tx_clk) por_done && u_dut.u_vc12_xc.u_grp_tables.refuse_index);

  // group selectors
  cp_group_holdoff_expired :
  cover property (@(posedge tx_clk) por_done && u_dut.u_vc12_xc.u_grp_sncp.u_sel.holdoff_expire);
  cp_group_wtr_expired :
  cover property (@(posedge tx_clk) por_done && u_dut.u_vc12_xc.u_grp_sncp.u_sel.wtr_expire);

  // group egress
  cp_slip_group :
  cover property (@(posedge tx_clk) tx_up_cycles == '1 && u_dut.u_desync.group_slip);
  cp_group_shared_tug3 :
  cover property (@(posedge tx_clk) por_done && u_dut.u_desync.u_group.group_shared_tug3);

`endif
`endif

endmodule
