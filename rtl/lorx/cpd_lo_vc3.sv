module cpd_lo_vc3
  import cpd_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  cpd_cfg_lo_t                 cfg_i,
    input  logic                        j1_len64_i,
    input  cpd_tx_beat_t                beat_i,
    input  cpd_xc_from_t                from_i,
    input  logic                        ho_ais_on_tim_i,
    input  logic                        ho_ais_on_uneq_i,
    input  cpd_ho_sts_t     [    N-1:0] ho_sts_i        [2],
    output tug3_t                       tug3_idx_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // only this copy's TUG-3 structure is used, the rest of the view belongs to the mapper and desynchronizer
    input  cpd_tug3_view_t              tug3_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [    N-1:0] hit_i,
    input  logic                        commit_i,
    output logic                        commit_busy_o,
    input  cpd_reg_req_t                reg_req_i,
    output cpd_reg_rsp_t                reg_rsp_o,
    output logic            [TUG3S-1:0] tu3_o,
    output cpd_vc3_beat_t               vc3_o,
    input  tug3_t                       vc3_sts_idx_i,
    output cpd_vc3_def_t                vc3_sts_o,
    input  tug3_t                       vc3_pub_idx_i,
    output cpd_vc3_pub_t                vc3_pub_o,
    output cpd_vc3_cnt_ev_t             vc3_cnt_o,
    output logic                        vc3_change_o
);

  localparam int unsigned TRACE_W = 6;
  localparam int unsigned TRACE_LEN = 64;
  localparam int unsigned SHORT_LEN = 16;
  localparam int unsigned EXP_W = TUG3_W + TRACE_W;
  localparam int unsigned EXP_DEPTH = TUG3S * TRACE_LEN;
  localparam int unsigned BLOCK_W = 7;
  localparam int unsigned INDEX_W = 15;
  localparam int unsigned AIS_GEN_W = 2;

  // input register
  /* verilator lint_off UNUSEDSIGNAL */
  // only the position, pointer flags and frame start are used here
  cpd_tx_beat_t beat_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else begin
      beat_q <= beat_i;
    end
  end

  // Structure of this copy, read for every TUG-3 in turn from a cycle after the lane's own frame start, so
  // that the last bytes of the old frame have passed the interpreter's decode. The reads end in the SOH
  // columns of row 0, ahead of the first TUG-3 byte.
  logic             [TUG3S-1:0] tu3_q;
  logic             [TUG3S-1:0] arm;
  logic                         read_run;
  tug3_t                        read_next;
  logic                         read_take;
  tug3_t                        read_tug3;
  cpd_tug3_struct_e             read_struct;

  assign tug3_idx_o  = beat_q.pos.fs ? '0 : read_next;
  assign read_struct = (LANE == 0) ? tug3_i.st.a : tug3_i.st.b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_run  <= 1'b0;
      read_next <= '0;
      read_take <= 1'b0;
      read_tug3 <= '0;
      tu3_q     <= '0;
    end else begin
      read_take <= beat_q.pos.fs || read_run;
      read_tug3 <= tug3_idx_o;
      if (beat_q.pos.fs) begin
        read_run  <= TUG3S > 1;
        read_next <= tug3_t'(1 % TUG3S);
      end else if (read_run) begin
        read_run  <= int'(read_next) != int'(TUG3S) - 1;
        read_next <= read_next + 1'b1;
      end
      if (read_take) tu3_q[read_tug3] <= read_struct == TUG3_TU3;
    end
  end

  // a TUG-3 that becomes TU-3-structured arms its interpreter
  always_comb begin
    arm = '0;
    if (read_take && (read_struct == TUG3_TU3) && !tu3_q[read_tug3]) arm[read_tug3] = 1'b1;
  end

  assign tu3_o = tu3_q;

  // HO settings of the lane's frame, taken at its frame start because the lane lags the host's flip. The
  // frame start beat is an A1 byte, so the one beat that still sees the old copy carries no TU-3 byte.
  logic ho_ais_on_tim;
  logic ho_ais_on_uneq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ho_ais_on_tim  <= 1'b0;
      ho_ais_on_uneq <= 1'b0;
    end else if (beat_i.pos.fs) begin
      ho_ais_on_tim  <= ho_ais_on_tim_i;
      ho_ais_on_uneq <= ho_ais_on_uneq_i;
    end
  end

  // HO consequent actions by cause, LOM left to the TU-12s
  /* verilator lint_off UNUSEDSIGNAL */
  // AIS, LOP, RDI and the concatenation flag do not bear on the squelch
  cpd_ho_sts_t         src_sts;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                src_lom;
  logic                src_other;
  logic                excuse_now;
  logic                squelch_now;
  logic        [N-1:0] excuse_q;
  logic        [N-1:0] ho_squelch;
  logic        [N-1:0] line_source;

  // the status runs ahead of the beats, so an excuse lasts until the squelch has left the stream
  always_comb begin
    src_sts = ho_sts_i[from_i.east][from_i.slot];
    src_lom = from_i.line && src_sts.lom;
    src_other   = !from_i.line || (src_sts.tim && ho_ais_on_tim) ||
        (src_sts.uneq && ho_ais_on_uneq) || src_sts.plm;
    excuse_now = !src_other && (src_lom || (excuse_q[beat_i.pos.slot] && beat_i.side.squelch));
    squelch_now = beat_i.side.squelch && !excuse_now;
    ho_squelch = {N{squelch_now}};
    line_source = {N{from_i.line}};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excuse_q <= '0;
    end else if (!beat_i.soh) begin
      excuse_q[beat_i.pos.slot] <= excuse_now;
    end
  end

  // TU-3 pointer interpreters
  cpd_vc3_beat_t                                tu3_beat;
  logic                                         tu3_fs;
  logic                                         upd_valid;
  tug3_t                                        upd_tug3;
  cpd_tu3_sts_t                                 upd_sts;
  cpd_tu3_sts_t                                 upd_host;
  logic                                         upd_inc;
  logic                                         upd_dec;
  logic                                         upd_ndf;
  logic                                         upd_tu3;
  /* verilator lint_off UNUSEDSIGNAL */
  // the unit bench follows slot AIS by this mark, the monitor by the count of starts
  logic                                         upd_ais;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [AIS_GEN_W-1:0]                upd_gen;
  logic          [        N-1:0]                slot_ais;
  logic          [        N-1:0][AIS_GEN_W-1:0] slot_gen;

  cpd_lo_tu3 u_tu3 (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat_i       (beat_i),
      .ho_squelch_i (ho_squelch),
      .line_source_i(line_source),
      .tu3_i        (tu3_q),
      .arm_i        (arm),
      .vc3_o        (tu3_beat),
      .fs_o         (tu3_fs),
      .upd_valid_o  (upd_valid),
      .upd_tug3_o   (upd_tug3),
      .upd_sts_o    (upd_sts),
      .upd_host_o   (upd_host),
      .upd_inc_o    (upd_inc),
      .upd_dec_o    (upd_dec),
      .upd_ndf_o    (upd_ndf),
      .upd_tu3_o    (upd_tu3),
      .upd_ais_o    (upd_ais),
      .upd_gen_o    (upd_gen),
      .slot_ais_o   (slot_ais),
      .slot_gen_o   (slot_gen)
  );

  // frame count of the lane's stream, equal to the transmit frame count since both start with the reset
  logic [BLOCK_W-1:0] frame_q;
  logic               pub_tim_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q    <= '0;
      pub_tim_en <= 1'b0;
    end else if (tu3_fs) begin
      frame_q    <= frame_q + 1'b1;
      pub_tim_en <= cfg_i.tim_en;
    end
  end

  // VC-3 path monitor
  logic                         exp_re;
  logic         [    EXP_W-1:0] exp_addr;
  byte_t                        exp_byte;
  /* verilator lint_off UNUSEDSIGNAL */
  // the count beats are for observation, the monitor keeps the counts itself
  logic                         cnt_valid;
  tug3_t                        cnt_tug3;
  logic                         cnt_b3;
  logic         [          3:0] cnt_b3_err;
  logic                         cnt_rei;
  logic         [          3:0] cnt_rei_val;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         pub_we;
  tug3_t                        pub_tug3;
  logic                         pub_tu3;
  logic         [AIS_GEN_W-1:0] pub_gen;
  cpd_tu3_sts_t                 pub_sts;
  cpd_tu3_sts_t                 pub_host;
  logic                         pub_tim;
  logic                         pub_uneq;
  logic                         pub_plm;
  logic                         pub_rdi;
  logic                         pub_exc;
  logic                         pub_deg;
  byte_t                        pub_c2;
  logic                         pub_c2_valid;
  tu3_ptr_t                     pub_ptr;
  logic         [         15:0] pub_b3_total;
  logic         [         15:0] pub_rei_total;
  logic                         pub_next_valid;
  tug3_t                        pub_next_tug3;
  tug3_t                        trace_sel;
  logic         [  TRACE_W-1:0] trace_idx;
  logic                         trace_ready;
  byte_t                        trace_byte;
  logic                         trace_valid;
  logic                         trace_long;
  logic                         trace_change;

  cpd_lo_vc3_mon u_mon (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_i           (cfg_i),
      .j1_len64_i      (j1_len64_i),
      .vc3_i           (tu3_beat),
      .fs_i            (tu3_fs),
      .frame_i         (frame_q),
      .upd_valid_i     (upd_valid),
      .upd_tug3_i      (upd_tug3),
      .upd_sts_i       (upd_sts),
      .upd_host_i      (upd_host),
      .upd_inc_i       (upd_inc),
      .upd_dec_i       (upd_dec),
      .upd_ndf_i       (upd_ndf),
      .upd_tu3_i       (upd_tu3),
      .upd_gen_i       (upd_gen),
      .exp_re_o        (exp_re),
      .exp_addr_o      (exp_addr),
      .exp_i           (exp_byte),
      .vc3_o           (vc3_o),
      .cnt_valid_o     (cnt_valid),
      .cnt_tug3_o      (cnt_tug3),
      .cnt_b3_o        (cnt_b3),
      .cnt_b3_err_o    (cnt_b3_err),
      .cnt_rei_o       (cnt_rei),
      .cnt_rei_val_o   (cnt_rei_val),
      .frame_cnt_o     (vc3_cnt_o),
      .pub_next_valid_o(pub_next_valid),
      .pub_next_tug3_o (pub_next_tug3),
      .pub_we_o        (pub_we),
      .pub_tug3_o      (pub_tug3),
      .pub_tu3_o       (pub_tu3),
      .pub_gen_o       (pub_gen),
      .pub_sts_o       (pub_sts),
      .pub_host_o      (pub_host),
      .pub_tim_o       (pub_tim),
      .pub_uneq_o      (pub_uneq),
      .pub_plm_o       (pub_plm),
      .pub_rdi_o       (pub_rdi),
      .pub_exc_o       (pub_exc),
      .pub_deg_o       (pub_deg),
      .pub_c2_o        (pub_c2),
      .pub_c2_valid_o  (pub_c2_valid),
      .pub_ptr_o       (pub_ptr),
      .pub_b3_total_o  (pub_b3_total),
      .pub_rei_total_o (pub_rei_total),
      .trace_sel_i     (trace_sel),
      .trace_idx_i     (trace_idx),
      .trace_ready_o   (trace_ready),
      .trace_byte_o    (trace_byte),
      .trace_valid_o   (trace_valid),
      .trace_long_o    (trace_long),
      .trace_change_o  (trace_change)
  );

  // defects and counts of every TUG-3, looked up by the cross-connect, the mapper and the host
  tug3_t                  host_tug3;
  logic  [REG_DATA_W-1:0] host_word0;
  logic  [REG_DATA_W-1:0] host_word1;
  /* verilator lint_off UNUSEDSIGNAL */
  // the host word already holds the accepted C2, and the structure comes from the table
  byte_t                  host_c2;
  logic                   host_c2_valid;
  logic                   pub_tu3_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pub_tu3_unused = pub_tu3;

  cpd_lo_vc3_pub u_pub (
      .clk            (clk),
      .rst_n          (rst_n),
      .tim_en_i       (pub_tim_en),
      .next_valid_i   (pub_next_valid),
      .next_tug3_i    (pub_next_tug3),
      .we_i           (pub_we),
      .tug3_i         (pub_tug3),
      .gen_i          (pub_gen),
      .sts_i          (pub_sts),
      .host_i         (pub_host),
      .tim_i          (pub_tim),
      .uneq_i         (pub_uneq),
      .plm_i          (pub_plm),
      .rdi_i          (pub_rdi),
      .exc_i          (pub_exc),
      .deg_i          (pub_deg),
      .c2_i           (pub_c2),
      .c2_valid_i     (pub_c2_valid),
      .ptr_i          (pub_ptr),
      .b3_total_i     (pub_b3_total),
      .rei_total_i    (pub_rei_total),
      .slot_ais_i     (slot_ais),
      .slot_gen_i     (slot_gen),
      .hit_i          (hit_i),
      .tu3_i          (tu3_q),
      .sts_idx_i      (vc3_sts_idx_i),
      .sts_o          (vc3_sts_o),
      .pub_idx_i      (vc3_pub_idx_i),
      .pub_o          (vc3_pub_o),
      .host_idx_i     (host_tug3),
      .host_word0_o   (host_word0),
      .host_word1_o   (host_word1),
      .host_c2_o      (host_c2),
      .host_c2_valid_o(host_c2_valid),
      .change_o       (vc3_change_o)
  );

  // reset sweep of the expected trace banks
  logic             init;
  logic [EXP_W-1:0] init_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init       <= 1'b1;
      init_count <= '0;
    end else if (init) begin
      init_count <= init_count + 1'b1;
      if (init_count == EXP_W'(EXP_DEPTH - 1)) init <= 1'b0;
    end
  end

  // expected J1 traces, two banks, the shadow is the host side
  logic              bank;
  logic              commit_pending;
  logic              copying;
  logic  [  EXP_W:0] copy_addr;
  logic              copy_rd;
  logic              copy_wr;
  logic  [EXP_W-1:0] copy_waddr;
  logic              copy_reads_done;
  logic              busy;
  logic              host_exp_en;
  logic              host_exp_we;
  logic  [EXP_W-1:0] host_exp_addr;
  byte_t             host_exp_wdata;
  logic              exp_en          [2];
  logic              exp_we          [2];
  logic  [EXP_W-1:0] exp_ram_addr    [2];
  byte_t             exp_wdata       [2];
  byte_t             exp_rdata       [2];

  assign copy_reads_done = copy_addr == (EXP_W + 1)'(EXP_DEPTH);
  assign copy_rd = copying & ~exp_re & ~copy_reads_done;
  assign exp_byte = exp_rdata[bank];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      if (init) begin
        exp_en[b]       = 1'b1;
        exp_we[b]       = 1'b1;
        exp_ram_addr[b] = init_count;
        exp_wdata[b]    = '0;
      end else if (b == int'(bank)) begin
        exp_en[b]       = exp_re | copy_rd;
        exp_we[b]       = 1'b0;
        exp_ram_addr[b] = exp_re ? exp_addr : copy_addr[EXP_W-1:0];
        exp_wdata[b]    = '0;
      end else begin
        exp_en[b]       = host_exp_en | copy_wr;
        exp_we[b]       = copy_wr | host_exp_we;
        exp_ram_addr[b] = copy_wr ? copy_waddr : host_exp_addr;
        exp_wdata[b]    = copy_wr ? exp_rdata[bank] : host_exp_wdata;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_exp
    cpd_ram_1rw #(
        .WIDTH(8),
        .DEPTH(EXP_DEPTH)
    ) u_exp_ram (
        .clk    (clk),
        .en_i   (exp_en[b]),
        .we_i   (exp_we[b]),
        .addr_i (exp_ram_addr[b]),
        .wdata_i(exp_wdata[b]),
        .rdata_o(exp_rdata[b])
    );
  end

  // bank flip at the lane's own frame start, then copy back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank           <= 1'b0;
      commit_pending <= 1'b0;
      copying        <= 1'b0;
      copy_addr      <= '0;
      copy_wr        <= 1'b0;
      copy_waddr     <= '0;
    end else begin
      copy_wr    <= copy_rd;
      copy_waddr <= copy_addr[EXP_W-1:0];
      if (commit_i) commit_pending <= 1'b1;
      if (commit_pending && beat_q.pos.fs && !copying && !init) begin
        bank           <= ~bank;
        commit_pending <= commit_i;
        copying        <= 1'b1;
        copy_addr      <= '0;
      end else if (copying) begin
        if (copy_rd) copy_addr <= copy_addr + 1'b1;
        if (copy_reads_done && !copy_wr) copying <= 1'b0;
      end
    end
  end

  assign busy = init | commit_i | commit_pending | copying;
  assign commit_busy_o = busy;

  // host tables
  typedef enum logic [2:0] {
    HOST_IDLE = 3'd0,
    HOST_WAIT = 3'd1,
    HOST_READ = 3'd2,
    HOST_FIX  = 3'd3,
    HOST_DONE = 3'd4
  } host_state_e;

  typedef enum logic [1:0] {
    SRC_STS   = 2'd0,
    SRC_EXP   = 2'd1,
    SRC_TRACE = 2'd2,
    SRC_FIXED = 2'd3
  } host_src_e;

  host_state_e                        host_state;
  host_src_e                          host_src;
  cpd_reg_rsp_t                       rsp;
  logic                               req_sts;
  logic                               req_exp;
  logic                               req_rx;
  logic         [        INDEX_W-1:0] req_index;
  logic         [INDEX_W-TRACE_W-1:0] req_tug3_wide;
  logic         [        INDEX_W-2:0] req_sts_tug3;
  logic                               req_ok;
  logic                               host_word;
  logic         [        TRACE_W-1:0] host_byte;
  tug3_t                              fixed_tug3;
  logic                               fixed_set;
  logic                               fixed_valid;
  logic                               fixed_long;
  byte_t        [      TRACE_LEN-1:0] fixed;
  logic         [          TRACE_W:0] fix_count;
  logic                               fix_read;
  logic                               fix_read_q;
  logic         [        TRACE_W-1:0] fix_read_idx;

  assign req_sts = reg_req_i.tbl == TBL_VC3_STS;
  assign req_exp = reg_req_i.tbl == TBL_VC3_J1_EXP;
  assign req_rx = reg_req_i.tbl == TBL_VC3_J1_RX;
  assign req_index = reg_req_i.index[INDEX_W-1:0];
  assign req_tug3_wide = req_index[INDEX_W-1:TRACE_W];
  assign req_sts_tug3 = req_index[INDEX_W-1:1];
  assign req_ok        = req_sts ? (int'(req_sts_tug3) < int'(TUG3S)) : (int'(req_tug3_wide) < int'(TUG3S));

  always_comb begin
    host_exp_en    = 1'b0;
    host_exp_we    = 1'b0;
    host_exp_addr  = EXP_W'(req_index);
    host_exp_wdata = reg_req_i.wdata[7:0];
    if (host_state == HOST_IDLE && reg_req_i.valid && !init && req_exp && req_ok && !busy) begin
      host_exp_en = 1'b1;
      host_exp_we = reg_req_i.write;
    end
  end

  // The copy of a fixed trace reads one byte whenever the monitor's port is free, and it starts again if a
  // new trace of that TUG-3 is accepted meanwhile.
  assign trace_sel = host_tug3;
  assign fix_read  = (host_state == HOST_FIX) && !fix_count[TRACE_W] && trace_ready;
  assign trace_idx = fix_read ? fix_count[TRACE_W-1:0] : host_byte;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_state   <= HOST_IDLE;
      host_src     <= SRC_STS;
      rsp          <= '0;
      host_tug3    <= '0;
      host_word    <= 1'b0;
      host_byte    <= '0;
      fixed_tug3   <= '0;
      fixed_set    <= 1'b0;
      fixed_valid  <= 1'b0;
      fixed_long   <= 1'b0;
      fixed        <= '0;
      fix_count    <= '0;
      fix_read_q   <= 1'b0;
      fix_read_idx <= '0;
    end else begin
      fix_read_q   <= fix_read;
      fix_read_idx <= fix_count[TRACE_W-1:0];
      unique case (host_state)
        HOST_IDLE: begin
          rsp <= '0;
          if (reg_req_i.valid && !init && (req_sts || req_exp || req_rx)) begin
            host_tug3 <= req_sts ? tug3_t'(req_sts_tug3) : tug3_t'(req_tug3_wide);
            host_word <= req_index[0];
            host_byte <= req_index[TRACE_W-1:0];
            if (!req_ok || (reg_req_i.write && !req_exp)) begin
              rsp.err    <= 1'b1;
              host_state <= HOST_DONE;
            end else if (req_sts) begin
              host_src   <= SRC_STS;
              host_state <= HOST_WAIT;
            end else if (req_exp) begin
              if (!busy) begin
                host_src   <= SRC_EXP;
                host_state <= reg_req_i.write ? HOST_DONE : HOST_READ;
              end
            end else if (req_index[TRACE_W-1:0] == '0) begin
              fixed_set  <= 1'b0;
              fix_count  <= '0;
              host_state <= HOST_FIX;
            end else begin
              host_src   <= (fixed_set && (fixed_tug3 == tug3_t'(req_tug3_wide))) ? SRC_FIXED : SRC_TRACE;
              host_state <= HOST_WAIT;
            end
          end
        end

        // a live trace byte waits for the monitor's port
        HOST_WAIT: begin
          if ((host_src != SRC_TRACE) || trace_ready) host_state <= HOST_READ;
        end

        HOST_FIX: begin
          if (trace_change) begin
            fix_count <= '0;
          end else if (fix_read) begin
            fix_count <= fix_count + 1'b1;
          end
          if (fix_read_q) fixed[fix_read_idx] <= trace_byte;
          if (fix_count[TRACE_W] && !trace_change) begin
            fixed_tug3  <= host_tug3;
            fixed_set   <= 1'b1;
            fixed_valid <= trace_valid;
            fixed_long  <= trace_long;
            host_src    <= SRC_FIXED;
            host_state  <= HOST_READ;
          end
        end

        HOST_READ: begin
          unique case (host_src)
            SRC_STS: begin
              rsp.rdata <= host_word ? host_word1 : host_word0;
            end
            SRC_EXP: rsp.rdata <= REG_DATA_W'(exp_rdata[~bank]);
            SRC_TRACE: begin
              if (trace_valid && (trace_long || host_byte < TRACE_W'(SHORT_LEN))) begin
                rsp.rdata <= REG_DATA_W'({trace_long, trace_valid, trace_byte});
              end
            end
            default: begin
              if (fixed_valid && (fixed_long || host_byte < TRACE_W'(SHORT_LEN))) begin
                rsp.rdata <= REG_DATA_W'({fixed_long, fixed_valid, fixed[host_byte]});
              end
            end
          endcase
          host_state <= HOST_DONE;
        end

        default: begin
          rsp        <= '0;
          host_state <= HOST_IDLE;
        end
      endcase
    end
  end

  always_comb begin
    reg_rsp_o       = rsp;
    reg_rsp_o.ready = (host_state == HOST_DONE);
    if (host_state != HOST_DONE) begin
      reg_rsp_o.err   = 1'b0;
      reg_rsp_o.rdata = '0;
    end
  end

`ifndef SYNTHESIS
  a_rsp_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) reg_rsp_o.ready |=> !reg_rsp_o.ready);
  a_err_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) reg_rsp_o.err |-> reg_rsp_o.ready);
  a_no_write_busy :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) host_exp_we |-> !busy);
  a_active_bank_read_only :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !init |-> !exp_we[bank]);
  a_shadow_one_user :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !(copy_wr && host_exp_en));
  a_cnt_tug3_range :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cnt_valid |-> int'(cnt_tug3) < int'(TUG3S));
  a_fix_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) fix_read |-> int'(host_tug3) < int'(TUG3S));
  // the structure reads end within the SOH columns of row 0
  a_structure_in_soh :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) read_run |-> beat_q.soh);
`endif

endmodule
