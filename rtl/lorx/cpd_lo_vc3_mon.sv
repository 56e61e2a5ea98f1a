module cpd_lo_vc3_mon
  import cpd_pkg::*;
#(
    localparam int unsigned TRACE_W = 6,
    localparam int unsigned EXP_W = TUG3_W + TRACE_W,
    localparam int unsigned BLOCK_W = 7,
    localparam int unsigned TOTAL_W = 16,
    localparam int unsigned AIS_GEN_W = 2
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // the VC-12 label and the J2 selection do not apply here
    input cpd_cfg_lo_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic j1_len64_i,

    // VC-3 bytes, frame starts and the interpreter's update of each processed byte
    input cpd_vc3_beat_t                 vc3_i,
    input logic                          fs_i,
    input logic          [  BLOCK_W-1:0] frame_i,
    input logic                          upd_valid_i,
    input tug3_t                         upd_tug3_i,
    input cpd_tu3_sts_t                  upd_sts_i,
    input cpd_tu3_sts_t                  upd_host_i,
    input logic                          upd_inc_i,
    input logic                          upd_dec_i,
    input logic                          upd_ndf_i,
    input logic                          upd_tu3_i,
    input logic          [AIS_GEN_W-1:0] upd_gen_i,

    // expected J1 trace, answered one cycle after the address
    output logic              exp_re_o,
    output logic  [EXP_W-1:0] exp_addr_o,
    input  byte_t             exp_i,

    // VC-3 bytes, none while consequent TU-AIS holds
    output cpd_vc3_beat_t vc3_o,

    // B3 errors at each B3 byte and REI at each G1 byte
    output logic        cnt_valid_o,
    output tug3_t       cnt_tug3_o,
    output logic        cnt_b3_o,
    output logic  [3:0] cnt_b3_err_o,
    output logic        cnt_rei_o,
    output logic  [3:0] cnt_rei_val_o,

    // counts of each TUG-3 for the frame that just ended
    output cpd_vc3_cnt_ev_t frame_cnt_o,

    // every write of a TUG-3's entry, for the publication, and the TUG-3 written next
    output logic                         pub_next_valid_o,
    output tug3_t                        pub_next_tug3_o,
    output logic                         pub_we_o,
    output tug3_t                        pub_tug3_o,
    output logic                         pub_tu3_o,
    output logic         [AIS_GEN_W-1:0] pub_gen_o,
    output cpd_tu3_sts_t                 pub_sts_o,
    output cpd_tu3_sts_t                 pub_host_o,
    output logic                         pub_tim_o,
    output logic                         pub_uneq_o,
    output logic                         pub_plm_o,
    output logic                         pub_rdi_o,
    output logic                         pub_exc_o,
    output logic                         pub_deg_o,
    output byte_t                        pub_c2_o,
    output logic                         pub_c2_valid_o,
    output tu3_ptr_t                     pub_ptr_o,
    output logic         [  TOTAL_W-1:0] pub_b3_total_o,
    output logic         [  TOTAL_W-1:0] pub_rei_total_o,

    // accepted J1 trace of one VC-3, the byte one cycle after a cycle with ready set
    input  tug3_t               trace_sel_i,
    input  logic  [TRACE_W-1:0] trace_idx_i,
    output logic                trace_ready_o,
    output byte_t               trace_byte_o,
    output logic                trace_valid_o,
    output logic                trace_long_o,
    output logic                trace_change_o
);

  localparam logic [2:0] FILTER = 3'd5;
  localparam logic [1:0] TIM_FRAMES = 2'd2;
  localparam logic [7:0] C2_EQUIPPED = 8'h01;
  localparam logic [3:0] REI_MAX = 4'd8;
  localparam logic [TRACE_W-1:0] SHORT_LAST = TRACE_W'(15);
  localparam logic [TRACE_W-1:0] LONG_LAST = TRACE_W'(63);
  localparam byte_t CR = 8'h0D;
  localparam byte_t LF = 8'h0A;

  typedef struct packed {
    logic       valid;
    tug3_t      tug3;
    logic       b3;
    logic [3:0] b3_err;
    logic       rei;
    logic [3:0] rei_val;
  } count_t;

  // update of one TUG-3 with its byte, if any
  typedef struct packed {
    logic                 valid;
    tug3_t                tug3;
    cpd_tu3_sts_t         sts;
    cpd_tu3_sts_t         host;
    logic                 inc;
    logic                 dec;
    logic                 ndf;
    logic                 tu3;
    logic [AIS_GEN_W-1:0] gen;
    cpd_vc3_beat_t        beat;
  } update_t;

  // monitor state of one TUG-3, with its counts and the fields it publishes
  typedef struct packed {
    logic                 seen;
    row_t                 next_row;
    logic [VC3_COL_W-1:0] next_col;
    byte_t                bip;
    byte_t                bip_prev;
    logic                 bip_run;
    logic                 bip_ok;
    byte_t                c2_cand;
    logic [2:0]           c2_count;
    byte_t                c2;
    logic                 c2_valid;
    logic                 rdi_cand;
    logic [2:0]           rdi_count;
    logic                 rdi;
    logic                 j1_mis;
    logic [1:0]           tim_bad;
    logic [1:0]           tim_good;
    logic                 tim;
    logic                 tu3;
    logic [AIS_GEN_W-1:0] ais_gen;
    cpd_tu3_sts_t         sts;
    cpd_tu3_sts_t         host;
    tu3_ptr_t             ptr;
    logic [TOTAL_W-1:0]   b3_total;
    logic [TOTAL_W-1:0]   rei_total;
    cpd_vc3_cnt_t         frame;
    byte_t                block_sum;
    logic                 exc;
    logic                 deg;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // J1 trace position of one TUG-3, kept apart because the expected byte is looked up a stage earlier
  typedef struct packed {
    logic [TRACE_W-1:0] idx;
    logic               cr;
  } j1_pos_t;

  localparam int unsigned J1_POS_W = $bits(j1_pos_t);

  // settings used by the check stage
  typedef struct packed {
    logic       tim_en;
    logic       ais_on_tim;
    logic       ais_on_uneq;
    logic [7:0] exc_thr;
    logic [7:0] deg_thr;
  } frame_cfg_t;

  function automatic logic [2:0] filter_count(logic same, logic [2:0] count);
    if (!same) return 3'd1;
    else if (count == FILTER) return count;
    else return count + 1'b1;
  endfunction

  function automatic logic label_mismatch(byte_t c2);
    return (c2 != C2_UNEQ) && (c2 != C2_EQUIPPED) && (c2 != C2_ASYNC_C3);
  endfunction

  function automatic logic [3:0] sat_add(logic [3:0] a, logic [3:0] b);
    logic [4:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[4] ? 4'hF : sum[3:0];
  endfunction

  function automatic entry_t entry_reset();
    entry_t e;
    e = '0;
    e.sts.lop = 1'b1;
    e.host.lop = 1'b1;
    return e;
  endfunction

  // The settings are taken at the frame start on fs_i rather than read from cfg_i, because the lane lags the
  // timing generator whose frame end flips the active copy. Each stage switches to the new copy as the frame
  // start passes it, so the last bytes of the old frame keep the old settings.
  logic       cfg_start;
  logic       in_len64;
  frame_cfg_t in_cfg;
  frame_cfg_t mon_cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_start <= 1'b0;
      in_len64  <= 1'b0;
      in_cfg    <= '0;
      mon_cfg   <= '0;
    end else begin
      cfg_start <= fs_i;
      if (fs_i) begin
        in_len64 <= j1_len64_i;
        in_cfg <= '{
            tim_en: cfg_i.tim_en,
            ais_on_tim: cfg_i.ais_on_tim,
            ais_on_uneq: cfg_i.ais_on_uneq,
            exc_thr: cfg_i.exc_thr,
            deg_thr: cfg_i.deg_thr
        };
      end
      if (cfg_start) mon_cfg <= in_cfg;
    end
  end

  // input update, the data of a TUG-3 that is TUG-2-structured is dropped
  update_t in_d;

  always_comb begin
    in_d = '{
        valid: upd_valid_i,
        tug3: upd_tug3_i,
        sts: upd_sts_i,
        host: upd_host_i,
        inc: upd_inc_i,
        dec: upd_dec_i,
        ndf: upd_ndf_i,
        tu3: upd_tu3_i,
        gen: upd_gen_i,
        beat: vc3_i
    };
    in_d.beat.valid = vc3_i.valid && upd_tu3_i;
  end

  // J1 trace position, read with the input and written back a cycle later
  logic                   pos_re;
  logic                   pos_valid;
  logic    [J1_POS_W-1:0] pos_rdata;
  j1_pos_t                pos_cur;
  j1_pos_t                pos_nxt;

  update_t                in_q;
  logic                   store_ready;
  logic                   in_fs;
  logic                   in_block;
  logic                   in_j1;
  logic    [ TRACE_W-1:0] in_idx;
  logic    [ TRACE_W-1:0] in_last;

  assign pos_re = in_d.beat.valid && (in_d.beat.row == '0) && (in_d.beat.col == '0);

  /* verilator lint_off UNUSEDSIGNAL */
  // the user's writes follow the interpreter's, which waits for its own store
  logic pos_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  cpd_lo_tug3_store #(
      .WIDTH(J1_POS_W),
      .LOOP (1)
  ) u_pos (
      .clk     (clk),
      .rst_n   (rst_n),
      .ready_o (pos_ready),
      .re_i    (pos_re),
      .raddr_i (in_d.beat.tug3),
      .rvalid_o(pos_valid),
      .rdata_o (pos_rdata),
      .we_i    (in_j1),
      .waddr_i (in_q.beat.tug3),
      .wdata_i (pos_nxt)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_q     <= '0;
      in_fs    <= 1'b0;
      in_block <= 1'b0;
    end else begin
      in_q     <= in_d;
      // a frame start is not swept while the store still clears after reset
      in_fs    <= fs_i && store_ready;
      in_block <= fs_i && store_ready && (frame_i == '0);
    end
  end

  // a 16-byte trace starts at its marker, a 64-byte trace ends at CR LF
  always_comb begin
    pos_cur = pos_valid ? j1_pos_t'(pos_rdata) : '0;
    in_j1   = in_q.beat.valid && (in_q.beat.row == '0) && (in_q.beat.col == '0);
    in_last = in_len64 ? LONG_LAST : SHORT_LAST;
    if (!in_len64 && in_q.beat.data[7]) in_idx = '0;
    else if (in_len64 && pos_cur.cr && (in_q.beat.data == LF)) in_idx = LONG_LAST;
    else in_idx = (pos_cur.idx + 1'b1) & in_last;
    pos_nxt = '{idx: in_idx, cr: in_q.beat.data == CR};
  end

  assign exp_re_o   = in_j1;
  assign exp_addr_o = {in_q.beat.tug3, in_idx};

  // After each frame start the counts of every TUG-3 are taken and cleared, and at a block start the B3
  // block is closed as well. The sweep runs in the SOH columns of row 0, where no TUG-3 byte arrives.
  logic  sweep_run;
  tug3_t sweep_next;
  logic  sweep_block;
  logic  sweep_rd;
  tug3_t sweep_tug3;

  assign sweep_rd   = in_fs || sweep_run;
  assign sweep_tug3 = in_fs ? '0 : sweep_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_run   <= 1'b0;
      sweep_next  <= '0;
      sweep_block <= 1'b0;
    end else if (in_fs) begin
      sweep_run   <= TUG3S > 1;
      sweep_next  <= tug3_t'(1 % TUG3S);
      sweep_block <= in_block;
    end else if (sweep_run) begin
      sweep_run  <= int'(sweep_next) != int'(TUG3S) - 1;
      sweep_next <= sweep_next + 1'b1;
    end
  end

  // monitor state, read with the input stage and written back by the check stage
  logic                  store_re;
  tug3_t                 store_raddr;
  logic                  store_valid;
  logic    [ENTRY_W-1:0] store_rdata;
  logic                  store_we;
  tug3_t                 store_waddr;

  update_t               mon_q;
  logic                  mon_sweep;
  logic                  mon_block;
  tug3_t                 mon_tug3;
  logic                  mon_j1;
  logic    [TRACE_W-1:0] mon_idx;
  logic    [TRACE_W-1:0] mon_last;
  logic                  mon_len64;

  assign store_re    = in_q.valid || sweep_rd;
  assign store_raddr = sweep_rd ? sweep_tug3 : in_q.tug3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_q     <= '0;
      mon_sweep <= 1'b0;
      mon_block <= 1'b0;
      mon_tug3  <= '0;
      mon_j1    <= 1'b0;
      mon_idx   <= '0;
      mon_last  <= '0;
      mon_len64 <= 1'b0;
    end else begin
      mon_q     <= in_q;
      mon_sweep <= sweep_rd;
      mon_block <= in_fs ? in_block : sweep_block;
      mon_tug3  <= store_raddr;
      mon_j1    <= in_j1;
      mon_idx   <= in_idx;
      mon_last  <= in_last;
      mon_len64 <= in_len64;
    end
  end

  // byte checks, one VC-3 per cycle
  cpd_vc3_beat_t       beat;
  entry_t              cur;
  entry_t              nxt;
  logic                cont;
  logic                poh;
  logic                poh_b3;
  logic                poh_c2;
  logic                poh_g1;
  logic          [3:0] b3_err;
  logic                b3_checked;
  logic          [3:0] rei;
  logic                period_mis;
  logic                squelch_now;
  logic          [8:0] block_next;
  cpd_vc3_cnt_t        taken;

  cpd_lo_tug3_store #(
      .WIDTH(ENTRY_W),
      .LOOP (1)
  ) u_store (
      .clk     (clk),
      .rst_n   (rst_n),
      .ready_o (store_ready),
      .re_i    (store_re),
      .raddr_i (store_raddr),
      .rvalid_o(store_valid),
      .rdata_o (store_rdata),
      .we_i    (store_we),
      .waddr_i (store_waddr),
      .wdata_i (nxt)
  );

  assign beat        = mon_q.beat;
  assign store_we    = mon_sweep || mon_q.valid;
  assign store_waddr = mon_tug3;

  always_comb begin
    cur = store_valid ? entry_t'(store_rdata) : entry_reset();
    nxt = cur;
    cont = cur.seen && !beat.ndf && (beat.row == cur.next_row) && (beat.col == cur.next_col);
    poh = beat.col == '0;
    poh_b3 = beat.valid && poh && (beat.row == ROW_W'(1));
    poh_c2 = beat.valid && poh && (beat.row == ROW_W'(2));
    poh_g1 = beat.valid && poh && (beat.row == ROW_W'(3));
    b3_err = 4'($countones(beat.data ^ cur.bip_prev));
    b3_checked = 1'b0;
    rei = (beat.data[7:4] <= REI_MAX) ? beat.data[7:4] : '0;
    period_mis = cur.j1_mis || (beat.data != exp_i);
    block_next = '0;
    taken = '0;

    if (mon_sweep) begin
      // counts of the frame that ended, and the block that ended
      taken = cur.tu3 ? cur.frame : '0;
      nxt.frame = '0;
      if (mon_block) begin
        nxt.exc = (mon_cfg.exc_thr != '0) && (cur.block_sum >= mon_cfg.exc_thr);
        nxt.deg = (mon_cfg.deg_thr != '0) && (cur.block_sum >= mon_cfg.deg_thr);
        nxt.block_sum = '0;
      end
    end else begin
      // interpreter state and pointer events
      nxt.tu3 = mon_q.tu3;
      nxt.ais_gen = mon_q.gen;
      nxt.sts = mon_q.sts;
      nxt.host = mon_q.host;
      nxt.frame.inc = cur.frame.inc | mon_q.inc;
      nxt.frame.dec = cur.frame.dec | mon_q.dec;
      nxt.frame.ndf = cur.frame.ndf | mon_q.ndf;

      if (beat.valid) begin
        nxt.seen = 1'b1;
        nxt.ptr  = beat.ptr;
        if (beat.col == VC3_COL_W'(VC3_COLS - 1)) begin
          nxt.next_col = '0;
          nxt.next_row = (beat.row == ROW_W'(ROWS - 1)) ? '0 : beat.row + 1'b1;
        end else begin
          nxt.next_col = beat.col + 1'b1;
          nxt.next_row = beat.row;
        end
        if (!cont) begin
          nxt.bip_run = 1'b0;
          nxt.bip_ok  = 1'b0;
        end

        // B3 over every byte from one J1 to the next
        if (mon_j1) begin
          nxt.bip_prev = cur.bip;
          nxt.bip_ok   = nxt.bip_run;
          nxt.bip_run  = 1'b1;
          nxt.bip      = beat.data;
        end else begin
          nxt.bip = cur.bip ^ beat.data;
        end
        if (poh_b3) b3_checked = nxt.bip_ok;

        // signal label and RDI, each taken after five equal frames
        if (poh_c2) begin
          nxt.c2_count = filter_count(beat.data == cur.c2_cand, cur.c2_count);
          nxt.c2_cand  = beat.data;
          if (nxt.c2_count == FILTER) begin
            nxt.c2       = beat.data;
            nxt.c2_valid = 1'b1;
          end
        end
        if (poh_g1) begin
          nxt.rdi_count = filter_count(beat.data[3] == cur.rdi_cand, cur.rdi_count);
          nxt.rdi_cand  = beat.data[3];
          if (nxt.rdi_count == FILTER) nxt.rdi = beat.data[3];
        end

        // J1 trace, compared byte by byte, a period ends on its last byte
        if (mon_j1) begin
          nxt.j1_mis = (mon_idx == mon_last) ? 1'b0 : period_mis;
          if ((mon_idx == mon_last) && period_mis) begin
            nxt.tim_good = '0;
            if (cur.tim_bad == TIM_FRAMES) nxt.tim = 1'b1;
            else nxt.tim_bad = cur.tim_bad + 1'b1;
          end else if (mon_idx == mon_last) begin
            nxt.tim_bad = '0;
            if (cur.tim_good == TIM_FRAMES) nxt.tim = 1'b0;
            else nxt.tim_good = cur.tim_good + 1'b1;
          end
        end

        // counts of the frame, running totals and the B3 block
        if (b3_checked) begin
          nxt.frame.b3_err = sat_add(cur.frame.b3_err, b3_err);
          nxt.b3_total = cur.b3_total + TOTAL_W'(b3_err);
          block_next = {1'b0, cur.block_sum} + 9'(b3_err);
          nxt.block_sum = block_next[8] ? 8'hFF : block_next[7:0];
        end
        if (poh_g1) begin
          nxt.frame.rei = sat_add(cur.frame.rei, rei);
          nxt.rei_total = cur.rei_total + TOTAL_W'(rei);
        end
      end
    end

    squelch_now = (nxt.tim && mon_cfg.tim_en && mon_cfg.ais_on_tim) ||
        (nxt.c2_valid && (nxt.c2 == C2_UNEQ) && mon_cfg.ais_on_uneq);
  end

  // output beat, count beat and frame counts
  count_t count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vc3_o       <= '0;
      count_q     <= '0;
      frame_cnt_o <= '0;
    end else begin
      vc3_o <= beat;
      vc3_o.valid <= beat.valid && !mon_sweep && !squelch_now;
      count_q <= '{
          valid: !mon_sweep && (poh_b3 || poh_g1),
          tug3: mon_q.tug3,
          b3: poh_b3 && b3_checked,
          b3_err: b3_checked ? b3_err : '0,
          rei: poh_g1,
          rei_val: poh_g1 ? rei : '0
      };
      frame_cnt_o <= '{valid: mon_sweep, tug3: mon_tug3, cnt: taken};
    end
  end

  assign cnt_valid_o      = count_q.valid;
  assign cnt_tug3_o       = count_q.tug3;
  assign cnt_b3_o         = count_q.b3;
  assign cnt_b3_err_o     = count_q.b3_err;
  assign cnt_rei_o        = count_q.rei;
  assign cnt_rei_val_o    = count_q.rei_val;

  // every entry write goes to the publication
  assign pub_next_valid_o = store_re;
  assign pub_next_tug3_o  = store_raddr;
  assign pub_we_o         = store_we;
  assign pub_tug3_o       = mon_tug3;
  assign pub_tu3_o        = nxt.tu3;
  assign pub_gen_o        = nxt.ais_gen;
  assign pub_sts_o        = nxt.sts;
  assign pub_host_o       = nxt.host;
  assign pub_tim_o        = nxt.tim;
  assign pub_uneq_o       = nxt.c2_valid && (nxt.c2 == C2_UNEQ);
  assign pub_plm_o        = nxt.c2_valid && label_mismatch(nxt.c2);
  assign pub_rdi_o        = nxt.rdi;
  assign pub_exc_o        = nxt.exc;
  assign pub_deg_o        = nxt.deg;
  assign pub_c2_o         = nxt.c2;
  assign pub_c2_valid_o   = nxt.c2_valid;
  assign pub_ptr_o        = nxt.ptr;
  assign pub_b3_total_o   = nxt.b3_total;
  assign pub_rei_total_o  = nxt.rei_total;

  // accepted traces of every VC-3
  cpd_lo_vc3_j1 u_j1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .j1_len64_i  (mon_len64),
      .next_valid_i(in_q.valid),
      .next_tug3_i (in_q.tug3),
      .upd_i       (mon_q.valid && !mon_sweep),
      .hold_i      (mon_q.sts.ais || mon_q.sts.lop),
      .beat_valid_i(beat.valid),
      .beat_tug3_i (mon_q.tug3),
      .beat_cont_i (cont),
      .j1_i        (mon_j1),
      .j1_idx_i    (mon_idx),
      .j1_last_i   (mon_idx == mon_last),
      .j1_data_i   (beat.data),
      .rd_tug3_i   (trace_sel_i),
      .rd_idx_i    (trace_idx_i),
      .rd_ready_o  (trace_ready_o),
      .rd_byte_o   (trace_byte_o),
      .rd_valid_o  (trace_valid_o),
      .rd_long_o   (trace_long_o),
      .rd_change_o (trace_change_o)
  );

`ifndef SYNTHESIS
  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    upd_valid_i |-> (int'(upd_tug3_i) < int'(TUG3S)));
  a_beat_of_update :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    vc3_i.valid |-> upd_valid_i && (vc3_i.tug3 == upd_tug3_i));
  a_position_range :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    vc3_i.valid |-> (vc3_i.row < row_t'(ROWS)) && (vc3_i.col < VC3_COL_W'(VC3_COLS)));
  a_rei_range :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cnt_valid_o |-> cnt_rei_val_o <= REI_MAX);
  a_b3_range :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cnt_valid_o |-> cnt_b3_err_o <= 4'd8);
  // the sweep has the state to itself, since no TUG-3 byte comes in the SOH columns after a frame start
  a_sweep_alone :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) sweep_rd |-> !in_q.valid);
  a_sweep_done :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) fs_i |-> !sweep_run);
  // the trace position is read a cycle before the J1 of the same VC-3 is written back
  a_j1_apart :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    pos_re && in_j1 |-> in_d.beat.tug3 != in_q.beat.tug3);
  a_no_beat_in_squelch :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    beat.valid && squelch_now |=> !vc3_o.valid);
`endif

endmodule
