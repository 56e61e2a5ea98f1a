module cpd_sncp_sel
  import cpd_pkg::*;
#(
    parameter int unsigned DEPTH = E1S,
    parameter int unsigned OUT_LAT = SNCP_LAT,
    parameter bit TILES = 1'b0,
    localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CMD_W = 3,
    localparam int unsigned MIRROR_W = 16,
    localparam int unsigned HOLD_COUNT_W = 21,
    localparam int unsigned WTR_COUNT_W = 25
) (
    input logic          clk,
    input logic          rst_n,
    input cpd_cfg_sncp_t cfg_i,

    // reset sweep
    input logic               init_i,
    input logic [INDEX_W-1:0] init_addr_i,

    // evaluation slot, the drop entry arrives one cycle later
    input logic                         eval_i,
    input logic           [INDEX_W-1:0] eval_e1_i,
    input logic           [FRAME_W-1:0] eval_frame_i,
    input logic                         drop_a_en_i,
    input cpd_tu12_addr_t               drop_a_i,
    input logic                         drop_b_en_i,
    input cpd_tu12_addr_t               drop_b_i,

    // with the drop entry: park holds the entry cleared, fresh starts it from a cleared state
    input logic eval_park_i,
    input logic eval_fresh_i,

    // status of both copies, one cycle after the address
    /* verilator lint_off UNUSEDSIGNAL */
    // PLM, degraded and RDI are reported by the lanes but never switch
    output tpos_t       sts_a_addr_o,
    input  cpd_lo_sts_t sts_a_i,
    output tpos_t       sts_b_addr_o,
    input  cpd_lo_sts_t sts_b_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // host commands and readback
    input  logic                cmd_we_i,
    input  logic [ INDEX_W-1:0] cmd_addr_i,
    input  logic [   CMD_W-1:0] cmd_i,
    input  logic                cmd_seq_i,
    output logic                cmd_inflight_o,
    input  logic                mirror_re_i,
    input  logic [ INDEX_W-1:0] mirror_addr_i,
    output logic [MIRROR_W-1:0] mirror_o,

    // result, OUT_LAT after the evaluation slot
    output cpd_sncp_sel_t sel_o,
    output logic          switch_o
);

  localparam int unsigned DECIDE_LAT = 4;

  typedef enum logic [CMD_W-1:0] {
    CMD_CLEAR    = 3'd0,
    CMD_LOCKOUT  = 3'd1,
    CMD_FORCED_B = 3'd2,
    CMD_FORCED_A = 3'd3,
    CMD_MANUAL_B = 3'd4,
    CMD_MANUAL_A = 3'd5
  } sncp_cmd_e;

  typedef struct packed {
    logic [CMD_W-1:0] cmd;
    logic             seq;
  } cmd_entry_t;

  typedef logic [HOLD_COUNT_W-1:0] hold_count_t;
  typedef logic [WTR_COUNT_W-1:0] wtr_count_t;

  typedef struct packed {
    logic        raw;
    logic        expired;
    hold_count_t start;
  } holdoff_t;

  typedef struct packed {
    logic       sel_b;
    logic       wtr;
    wtr_count_t wtr_start;
    holdoff_t   hold_a;
    holdoff_t   hold_b;
    logic       seq;
  } sel_entry_t;

  typedef struct packed {
    logic             sd_b;
    logic             sf_b;
    logic             sd_a;
    logic             sf_a;
    logic [1:0]       zero;
    logic             wtr;
    logic             sel_b;
    logic             seq;
    logic [3:0]       zero2;
    logic [CMD_W-1:0] cmd;
  } mirror_t;

  function automatic holdoff_t holdoff_step(holdoff_t h, logic raw, hold_count_t frame,
                                            logic [SNCP_HOLDOFF_W-1:0] limit);
    holdoff_t n;
    n = h;
    if (!raw) begin
      n = '0;
    end else if (!h.raw) begin
      n.raw     = 1'b1;
      n.start   = frame;
      n.expired = (limit == '0);
    end else begin
      n.expired = h.expired | ((frame - h.start) >= HOLD_COUNT_W'(limit));
    end
    return n;
  endfunction

  // state, command and readback RAMs
  sel_entry_t               state_rdata;
  cmd_entry_t               cmd_rdata;
  logic                     state_we;
  logic       [INDEX_W-1:0] state_waddr;
  sel_entry_t               state_wdata;
  logic                     cmd_ram_we;
  logic       [INDEX_W-1:0] cmd_ram_waddr;
  cmd_entry_t               cmd_ram_wdata;
  logic                     mirror_we;
  mirror_t                  mirror_wdata;

  cpd_ram_1r1w #(
      .WIDTH($bits(sel_entry_t)),
      .DEPTH(DEPTH),
      .TILES(TILES)
  ) u_state_ram (
      .clk    (clk),
      .we_i   (state_we),
      .waddr_i(state_waddr),
      .wdata_i(state_wdata),
      .re_i   (eval_i),
      .raddr_i(eval_e1_i),
      .rdata_o(state_rdata)
  );

  always_comb begin
    if (init_i) begin
      cmd_ram_we    = 1'b1;
      cmd_ram_waddr = init_addr_i;
      cmd_ram_wdata = '0;
    end else begin
      cmd_ram_we        = cmd_we_i;
      cmd_ram_waddr     = cmd_addr_i;
      cmd_ram_wdata.cmd = cmd_i;
      cmd_ram_wdata.seq = cmd_seq_i;
    end
  end

  cpd_ram_1r1w #(
      .WIDTH($bits(cmd_entry_t)),
      .DEPTH(DEPTH),
      .TILES(TILES)
  ) u_cmd_ram (
      .clk    (clk),
      .we_i   (cmd_ram_we),
      .waddr_i(cmd_ram_waddr),
      .wdata_i(cmd_ram_wdata),
      .re_i   (eval_i),
      .raddr_i(eval_e1_i),
      .rdata_o(cmd_rdata)
  );

  cpd_ram_1r1w #(
      .WIDTH(MIRROR_W),
      .DEPTH(DEPTH),
      .TILES(TILES)
  ) u_mirror_ram (
      .clk    (clk),
      .we_i   (mirror_we),
      .waddr_i(state_waddr),
      .wdata_i(mirror_wdata),
      .re_i   (mirror_re_i),
      .raddr_i(mirror_addr_i),
      .rdata_o(mirror_o)
  );

  // The timers compare against a frame count wider than tm_i.frame, extended here by counting its wraps.
  // It wraps every 2^25 frames, twice the longest wait-to-restore, so no running timer sees it wrap.
  logic       [WTR_COUNT_W-FRAME_W-1:0] frame_epoch;
  logic       [WTR_COUNT_W-FRAME_W-1:0] epoch_now;
  logic       [            FRAME_W-1:0] frame_last;
  wtr_count_t                           frame_wide;

  assign epoch_now  = (eval_frame_i < frame_last) ? frame_epoch + 1'b1 : frame_epoch;
  assign frame_wide = {epoch_now, eval_frame_i};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_epoch <= '0;
      frame_last  <= '0;
    end else begin
      frame_epoch <= epoch_now;
      frame_last  <= eval_frame_i;
    end
  end

  // entry, state and command read back
  logic                     s1_valid;
  logic       [INDEX_W-1:0] s1_e1;
  wtr_count_t               s1_frame;
  logic                     s1_init;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_e1    <= '0;
      s1_frame <= '0;
      s1_init  <= 1'b1;
    end else begin
      s1_valid <= eval_i;
      s1_e1    <= eval_e1_i;
      s1_frame <= frame_wide;
      s1_init  <= init_i;
    end
  end

  // an entry read during the start-up clear or against a same-cycle write can hold any triple, so only a
  // triple inside the build ever reaches the status RAM address
  function automatic tpos_t drop_pos(cpd_tu12_addr_t a);
    if ((int'(a.slot) < int'(N)) && (a.k < 2'd3) && (a.l < 3'd7) && (a.m < 2'd3))
      return tu12_pos(a);
    return '0;
  endfunction

  assign sts_a_addr_o = drop_pos(drop_a_i);
  assign sts_b_addr_o = drop_pos(drop_b_i);

  // status arrives
  logic                     s2_valid;
  logic       [INDEX_W-1:0] s2_e1;
  wtr_count_t               s2_frame;
  logic                     s2_init;
  tpos_t                    s2_pos_a;
  tpos_t                    s2_pos_b;
  logic                     s2_en_a;
  logic                     s2_en_b;
  sel_entry_t               s2_state;
  cmd_entry_t               s2_cmd;
  logic                     s2_park;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_e1    <= '0;
      s2_frame <= '0;
      s2_init  <= 1'b1;
      s2_pos_a <= '0;
      s2_pos_b <= '0;
      s2_en_a  <= 1'b0;
      s2_en_b  <= 1'b0;
      s2_state <= '0;
      s2_cmd   <= '0;
      s2_park  <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s2_e1    <= s1_e1;
      s2_frame <= s1_frame;
      s2_init  <= s1_init;
      s2_pos_a <= sts_a_addr_o;
      s2_pos_b <= sts_b_addr_o;
      s2_en_a  <= drop_a_en_i;
      s2_en_b  <= drop_b_en_i;
      s2_state <= state_rdata;
      if (eval_park_i || eval_fresh_i) begin
        s2_state     <= '0;
        s2_state.seq <= state_rdata.seq;
      end
      s2_cmd  <= cmd_rdata;
      s2_park <= eval_park_i;
    end
  end

  // signal fail and degrade per copy, with hold-off
  logic     raw_sf_a;
  logic     raw_sf_b;
  logic     raw_sd_a;
  logic     raw_sd_b;
  holdoff_t hold_a;
  holdoff_t hold_b;

  always_comb begin
    raw_sf_a = ~s2_en_a | sts_a_i.ais | sts_a_i.lop | sts_a_i.uneq | sts_a_i.plm |
        (sts_a_i.tim & cfg_i.tim_sf);
    raw_sf_b = ~s2_en_b | sts_b_i.ais | sts_b_i.lop | sts_b_i.uneq | sts_b_i.plm |
        (sts_b_i.tim & cfg_i.tim_sf);
    raw_sd_a = s2_en_a & sts_a_i.exc & cfg_i.sd_enable;
    raw_sd_b = s2_en_b & sts_b_i.exc & cfg_i.sd_enable;
    hold_a = holdoff_step(s2_state.hold_a, raw_sf_a | raw_sd_a, s2_frame[HOLD_COUNT_W-1:0],
                          cfg_i.holdoff_frames);
    hold_b = holdoff_step(s2_state.hold_b, raw_sf_b | raw_sd_b, s2_frame[HOLD_COUNT_W-1:0],
                          cfg_i.holdoff_frames);
  end

  logic                     s3_valid;
  logic       [INDEX_W-1:0] s3_e1;
  wtr_count_t               s3_frame;
  logic                     s3_init;
  tpos_t                    s3_pos_a;
  tpos_t                    s3_pos_b;
  sel_entry_t               s3_state;
  cmd_entry_t               s3_cmd;
  logic                     s3_raw_sf_a;
  logic                     s3_raw_sf_b;
  logic                     s3_sf_a;
  logic                     s3_sf_b;
  logic                     s3_sd_a;
  logic                     s3_sd_b;
  logic                     s3_park;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid    <= 1'b0;
      s3_e1       <= '0;
      s3_frame    <= '0;
      s3_init     <= 1'b1;
      s3_pos_a    <= '0;
      s3_pos_b    <= '0;
      s3_state    <= '0;
      s3_cmd      <= '0;
      s3_raw_sf_a <= 1'b1;
      s3_raw_sf_b <= 1'b1;
      s3_sf_a     <= 1'b0;
      s3_sf_b     <= 1'b0;
      s3_sd_a     <= 1'b0;
      s3_sd_b     <= 1'b0;
      s3_park     <= 1'b0;
    end else begin
      s3_valid        <= s2_valid;
      s3_e1           <= s2_e1;
      s3_frame        <= s2_frame;
      s3_init         <= s2_init;
      s3_pos_a        <= s2_pos_a;
      s3_pos_b        <= s2_pos_b;
      s3_state        <= s2_state;
      s3_state.hold_a <= hold_a;
      s3_state.hold_b <= hold_b;
      s3_cmd          <= s2_cmd;
      s3_raw_sf_a     <= raw_sf_a;
      s3_raw_sf_b     <= raw_sf_b;
      s3_sf_a         <= ~s2_en_a | (raw_sf_a & hold_a.expired);
      s3_sf_b         <= ~s2_en_b | (raw_sf_b & hold_b.expired);
      s3_sd_a         <= raw_sd_a & hold_a.expired;
      s3_sd_b         <= raw_sd_b & hold_b.expired;
      s3_park         <= s2_park;
    end
  end

  // An evaluation reads the settings once, at s2, and carries the later ones with it, so that a flip of the
  // active copy while it is in flight cannot mix old and new settings.
  logic                  holdoff_set;
  logic                  s3_revertive;
  logic [SNCP_WTR_W-1:0] s3_wtr_frames;
  logic                  s3_holdoff_set;

  assign holdoff_set = cfg_i.holdoff_frames != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_revertive   <= 1'b0;
      s3_wtr_frames  <= '0;
      s3_holdoff_set <= 1'b0;
    end else begin
      s3_revertive   <= cfg_i.revertive;
      s3_wtr_frames  <= cfg_i.wtr_frames;
      s3_holdoff_set <= holdoff_set;
    end
  end

  // a command write must not meet a read of the same entry, nor an evaluation still in flight
  assign cmd_inflight_o = (eval_i && eval_e1_i == cmd_addr_i) || (s1_valid && s1_e1 == cmd_addr_i) ||
                          (s2_valid && s2_e1 == cmd_addr_i) || (s3_valid && s3_e1 == cmd_addr_i);

  // lockout, SF on B, forced, SF on A, SD, manual, then wait-to-restore
  sel_entry_t nxt;
  logic       want_b;
  logic       fresh_clear;
  logic       sd_a_only;
  logic       sd_b_only;
  wtr_count_t wtr_elapsed;

  always_comb begin
    nxt         = s3_state;
    nxt.seq     = s3_cmd.seq;
    nxt.wtr     = 1'b0;
    fresh_clear = (s3_cmd.seq != s3_state.seq) && (s3_cmd.cmd == CMD_CLEAR);
    sd_a_only   = s3_sd_a & ~s3_sd_b;
    sd_b_only   = s3_sd_b & ~s3_sd_a;
    wtr_elapsed = s3_state.wtr ? s3_frame - s3_state.wtr_start : '0;
    want_b      = 1'b0;
    if (s3_cmd.cmd == CMD_LOCKOUT || s3_sf_b) begin
      want_b = 1'b0;
    end else if (s3_cmd.cmd == CMD_FORCED_B) begin
      want_b = 1'b1;
    end else if (s3_cmd.cmd == CMD_FORCED_A) begin
      want_b = 1'b0;
    end else if (s3_sf_a) begin
      want_b = 1'b1;
    end else if (sd_a_only) begin
      want_b = 1'b1;
    end else if (sd_b_only) begin
      want_b = 1'b0;
    end else if (s3_sd_a) begin
      want_b = s3_state.sel_b;
    end else if (s3_cmd.cmd == CMD_MANUAL_B) begin
      want_b = 1'b1;
    end else if (s3_cmd.cmd == CMD_MANUAL_A) begin
      want_b = 1'b0;
    end else if (s3_state.sel_b && !s3_revertive) begin
      want_b = 1'b1;
    end else if (s3_state.sel_b && !fresh_clear && wtr_elapsed < WTR_COUNT_W'(s3_wtr_frames)) begin
      want_b    = 1'b1;
      nxt.wtr   = 1'b1;
      nxt.wtr_start = s3_state.wtr ? s3_state.wtr_start : s3_frame;
    end
    nxt.sel_b = want_b;
    if (s3_park) begin
      nxt     = '0;
      nxt.seq = s3_cmd.seq;
    end
  end

  // write back, the sweep owns the ports while it runs
  always_comb begin
    if (init_i) begin
      state_we    = 1'b1;
      state_waddr = init_addr_i;
      state_wdata = '0;
      mirror_we   = 1'b1;
    end else begin
      state_we    = s3_valid & ~s3_init;
      state_waddr = s3_e1;
      state_wdata = nxt;
      mirror_we   = s3_valid & ~s3_init;
    end
    mirror_wdata       = '0;
    mirror_wdata.cmd   = init_i ? '0 : s3_cmd.cmd;
    mirror_wdata.seq   = ~init_i & nxt.seq;
    mirror_wdata.sel_b = ~init_i & nxt.sel_b;
    mirror_wdata.wtr   = ~init_i & nxt.wtr;
    mirror_wdata.sf_a  = ~init_i & ~s3_park & s3_sf_a;
    mirror_wdata.sd_a  = ~init_i & ~s3_park & s3_sd_a;
    mirror_wdata.sf_b  = ~init_i & ~s3_park & s3_sf_b;
    mirror_wdata.sd_b  = ~init_i & ~s3_park & s3_sd_b;
  end

  // selection out, padded to the fixed latency
  cpd_sncp_sel_t decided;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided <= '0;
    end else begin
      decided.valid    <= s3_valid;
      decided.e1       <= E1_W'(s3_e1);
      decided.pos_a    <= s3_pos_a;
      decided.pos_b    <= s3_pos_b;
      decided.sel_b    <= ~s3_init & nxt.sel_b;
      decided.switched <= s3_valid & ~s3_init & ~s3_park & (nxt.sel_b != s3_state.sel_b);
      decided.squelch  <= s3_init | s3_park | (nxt.sel_b ? s3_raw_sf_b : s3_raw_sf_a);
    end
  end

  cpd_pipe #(
      .T    (cpd_sncp_sel_t),
      .DEPTH(OUT_LAT - DECIDE_LAT)
  ) u_sel_pipe (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (decided),
      .q_o  (sel_o)
  );

  assign switch_o = sel_o.switched;

`ifndef SYNTHESIS
  a_sel_latency :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    sel_o.valid |-> sel_o.e1 == E1_W'($past(
      eval_e1_i, OUT_LAT
  )));
  a_cmd_write_clear :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cmd_we_i |-> !cmd_inflight_o);
  a_sel_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    sel_o.valid |-> (int'(sel_o.e1) < int'(E1S)) && (int'(sel_o.pos_a) < int'(E1S)) &&
                   (int'(sel_o.pos_b) < int'(E1S)));
  a_lockout_on_a :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    s3_valid && !s3_init && s3_cmd.cmd == CMD_LOCKOUT |-> !nxt.sel_b);
  a_never_failed_b :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    s3_valid && !s3_init && s3_sf_b |-> !nxt.sel_b);
  a_non_revertive_stays :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    s3_valid && !s3_init && !s3_park && !s3_revertive && s3_state.sel_b && !s3_sf_b && !s3_sd_b &&
    s3_cmd.cmd == CMD_CLEAR |-> nxt.sel_b);

  // a running hold-off reaching its setting, and a wait-to-restore running out into a revert
  logic holdoff_expire;
  logic wtr_expire;
  logic any_request;

  assign holdoff_expire = s2_valid && !s2_init && !s2_park &&
      ((s2_state.hold_a.raw && !s2_state.hold_a.expired && hold_a.expired) ||
       (s2_state.hold_b.raw && !s2_state.hold_b.expired && hold_b.expired));
  assign any_request = s3_sf_a || s3_sf_b || s3_sd_a || s3_sd_b || (s3_cmd.cmd != CMD_CLEAR);
  assign wtr_expire = s3_valid && !s3_init && !s3_park && s3_revertive && s3_state.sel_b &&
      s3_state.wtr && !any_request && !fresh_clear && wtr_elapsed >= WTR_COUNT_W'(s3_wtr_frames);

  a_wtr_expire_reverts :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) wtr_expire |-> !nxt.sel_b);

  cp_sncp_holdoff_expire :
  cover property (@(posedge clk) disable iff (!rst_n) holdoff_expire);
  cp_sncp_wtr_expire :
  cover property (@(posedge clk) disable iff (!rst_n) wtr_expire);

  // timers under SD and under commands
  logic sd_hold_start;
  logic sd_hold_expire;
  logic holdoff_running;
  logic wtr_running;
  logic cmd_forced;
  logic cmd_manual;

  assign sd_hold_start = s2_valid && !s2_init && holdoff_set &&
      ((raw_sd_a && !raw_sf_a && !s2_state.hold_a.raw) ||
       (raw_sd_b && !raw_sf_b && !s2_state.hold_b.raw));
  assign sd_hold_expire = s2_valid && !s2_init && holdoff_set &&
      ((raw_sd_a && !raw_sf_a && s2_state.hold_a.raw && !s2_state.hold_a.expired && hold_a.expired) ||
       (raw_sd_b && !raw_sf_b && s2_state.hold_b.raw && !s2_state.hold_b.expired && hold_b.expired));
  assign holdoff_running = s3_valid && !s3_init && s3_holdoff_set &&
      ((s3_state.hold_a.raw && !s3_state.hold_a.expired) ||
       (s3_state.hold_b.raw && !s3_state.hold_b.expired));
  assign wtr_running = s3_valid && !s3_init && s3_state.wtr;
  assign cmd_forced = (s3_cmd.cmd == CMD_FORCED_A) || (s3_cmd.cmd == CMD_FORCED_B);
  assign cmd_manual = (s3_cmd.cmd == CMD_MANUAL_A) || (s3_cmd.cmd == CMD_MANUAL_B);

  cp_sncp_holdoff_sd_started :
  cover property (@(posedge clk) disable iff (!rst_n) sd_hold_start);
  cp_sncp_holdoff_sd_expired :
  cover property (@(posedge clk) disable iff (!rst_n) sd_hold_expire);
  cp_sncp_holdoff_forced :
  cover property (@(posedge clk) disable iff (!rst_n) holdoff_running && cmd_forced);
  cp_sncp_holdoff_manual :
  cover property (@(posedge clk) disable iff (!rst_n) holdoff_running && cmd_manual);
  cp_sncp_holdoff_lockout :
  cover property (@(posedge clk) disable iff (!rst_n) holdoff_running && s3_cmd.cmd == CMD_LOCKOUT);
  cp_sncp_holdoff_clear :
  cover property (@(posedge clk) disable iff (!rst_n) holdoff_running && fresh_clear);
  cp_sncp_wtr_sd :
  cover property (@(posedge clk) disable iff (!rst_n) wtr_running && (s3_sd_a || s3_sd_b));
  cp_sncp_wtr_forced :
  cover property (@(posedge clk) disable iff (!rst_n) wtr_running && cmd_forced);
  cp_sncp_wtr_manual :
  cover property (@(posedge clk) disable iff (!rst_n) wtr_running && cmd_manual);
  cp_sncp_wtr_lockout :
  cover property (@(posedge clk) disable iff (!rst_n) wtr_running && s3_cmd.cmd == CMD_LOCKOUT);
  cp_sncp_wtr_clear :
  cover property (@(posedge clk) disable iff (!rst_n) wtr_running && fresh_clear);
`endif

endmodule
