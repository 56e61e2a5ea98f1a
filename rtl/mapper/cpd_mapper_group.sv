module cpd_mapper_group
  import cpd_pkg::*;
#(
    parameter int unsigned WCNT_W = 10,
    parameter int unsigned WORDS = 16,
    parameter int unsigned IDLE_W = 8,
    parameter int unsigned FRESH_W = 6,
    parameter int unsigned FRESH_BYTES = 16
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic           [     IDLE_W-1:0] loss_rotations_i,
    input  cpd_trib_mode_e [TRIB_GROUPS-1:0] mode_i,
    input  logic                             commit_i,
    input  e1_t                              trib_slot_i,
    input  logic                             trib_valid_i,
    input  byte_t                            trib_data_i,
    input  stamp_t                           trib_stamp_i,
    input  logic                             rd_en_i,
    input  logic           [     TUG3_W-1:0] rd_group_i,
    input  logic           [     WCNT_W-1:0] rd_byte_i,
    output logic           [     WCNT_W-1:0] rd_wcnt_o,
    output stamp_t                           rd_stamp_o,
    output logic                             rd_loss_o,
    output logic           [    FRESH_W-1:0] rd_fresh_o,
    output logic           [           15:0] rd_window_o
);

  localparam int unsigned WORD_W = 64;
  localparam int unsigned PART_W = WORD_W - 8;
  localparam int unsigned WORD_IDX_W = $clog2(WORDS);
  localparam int unsigned HALF_W = WORD_IDX_W - 1;
  localparam int unsigned STORE_DEPTH = TRIB_GROUPS * WORDS / 2;
  localparam int unsigned STORE_ADDR_W = TUG3_W + HALF_W;
  localparam int unsigned INDEX_W = $clog2(TRIB_GROUP_SLOTS);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(TRIB_GROUP_SLOTS - 1);

  typedef logic [TUG3_W-1:0] group_t;

  // ingress state of one group, held in registers through its 21 visits
  typedef struct packed {
    cpd_trib_mode_e     mode;
    logic [WCNT_W-1:0]  wcnt;
    stamp_t             stamp;
    logic [PART_W-1:0]  part;
    logic               loss;
    logic [FRESH_W-1:0] fresh;
    logic [IDLE_W-1:0]  idle;
  } grp_state_t;

  // published to the builder
  typedef struct packed {
    logic [WCNT_W-1:0]  wcnt;
    stamp_t             stamp;
    logic               loss;
    logic [FRESH_W-1:0] fresh;
    logic [PART_W-1:0]  part;
  } grp_pub_t;

  localparam int unsigned STATE_W = $bits(grp_state_t);
  localparam int unsigned PUB_W = $bits(grp_pub_t);

  // RAM clear after reset
  logic   init_q;
  group_t init_group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q       <= 1'b1;
      init_group_q <= '0;
    end else if (init_q) begin
      init_group_q <= init_group_q + 1'b1;
      if (init_group_q == TUG3_W'(TRIB_GROUPS - 1)) init_q <= 1'b0;
    end
  end

  // own visit count, taken up from the bus at slot 0
  logic                 own_known_q;
  e1_t                  own_slot_q;
  group_t               own_group_q;
  logic   [INDEX_W-1:0] own_index_q;
  logic                 realign;
  logic                 cur_known;
  e1_t                  cur_slot;
  group_t               cur_group;
  logic   [INDEX_W-1:0] cur_index;
  logic                 visit_ok;

  assign realign = !init_q && (trib_slot_i == '0) && !(own_known_q && (own_slot_q == '0));

  always_comb begin
    cur_known = own_known_q;
    cur_slot  = own_slot_q;
    cur_group = own_group_q;
    cur_index = own_index_q;
    if (realign) begin
      cur_known = 1'b1;
      cur_slot  = '0;
      cur_group = '0;
      cur_index = '0;
    end
  end

  assign visit_ok = cur_known && (trib_slot_i == cur_slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_known_q <= 1'b0;
      own_slot_q  <= '0;
      own_group_q <= '0;
      own_index_q <= '0;
    end else if (init_q) begin
      own_known_q <= 1'b0;
    end else begin
      own_known_q <= cur_known;
      own_slot_q  <= (cur_slot == E1_W'(E1S - 1)) ? '0 : cur_slot + 1'b1;
      if (cur_index == LAST_INDEX) begin
        own_index_q <= '0;
        own_group_q <= (cur_group == TUG3_W'(TRIB_GROUPS - 1)) ? '0 : cur_group + 1'b1;
      end else begin
        own_index_q <= cur_index + 1'b1;
        own_group_q <= cur_group;
      end
    end
  end

  // visit stage, the state read at the first visit returns here
  logic   v1_q;
  logic   v1_ok_q;
  logic   v1_first_q;
  logic   v1_last_q;
  group_t v1_group_q;
  logic   v1_byte_q;
  byte_t  v1_data_q;
  stamp_t v1_stamp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_q       <= 1'b0;
      v1_ok_q    <= 1'b0;
      v1_first_q <= 1'b0;
      v1_last_q  <= 1'b0;
      v1_group_q <= '0;
      v1_byte_q  <= 1'b0;
      v1_data_q  <= '0;
      v1_stamp_q <= '0;
    end else begin
      v1_q       <= cur_known && !init_q;
      v1_ok_q    <= visit_ok && !init_q;
      v1_first_q <= (cur_index == '0);
      v1_last_q  <= (cur_index == LAST_INDEX);
      v1_group_q <= cur_group;
      v1_byte_q  <= trib_valid_i;
      v1_data_q  <= trib_data_i;
      v1_stamp_q <= trib_stamp_i;
    end
  end

  // mode changes wait for each group's first visit after the commit
  logic [TRIB_GROUPS-1:0] pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '1;
    end else begin
      for (int g = 0; g < int'(TRIB_GROUPS); g++) begin
        if (commit_i) begin
          pending_q[g] <= 1'b1;
        end else if (v1_q && v1_first_q && (v1_group_q == TUG3_W'(g))) begin
          pending_q[g] <= 1'b0;
        end
      end
    end
  end

  // working registers
  logic                     work_valid_q;
  group_t                   work_group_q;
  grp_state_t               work_q;
  grp_state_t               work_loaded;
  grp_state_t               work_base;
  grp_state_t               work_new;
  logic       [STATE_W-1:0] state_rdata;
  logic                     state_hit_q;
  logic       [STATE_W-1:0] state_wdata_q;
  grp_state_t               state_read;
  logic                     take;
  logic       [ WORD_W-1:0] word_new;
  logic       [        2:0] byte_sel;
  grp_state_t               state_reset;

  always_comb begin
    state_reset      = '0;
    state_reset.mode = TRIB_E1;
    state_reset.loss = 1'b1;
  end

  assign state_read = grp_state_t'(state_hit_q ? state_wdata_q : state_rdata);

  // a store restarted on a mode change keeps its write count, so the builder never sees it step back
  always_comb begin
    work_loaded = work_q;
    if (v1_first_q && !(work_valid_q && (work_group_q == v1_group_q))) work_loaded = state_read;
    work_base = work_loaded;
    if (v1_first_q && pending_q[v1_group_q] && (mode_i[v1_group_q] != work_loaded.mode)) begin
      work_base      = state_reset;
      work_base.mode = mode_i[v1_group_q];
      work_base.wcnt = work_loaded.wcnt;
    end
  end

  always_comb begin
    work_new = work_base;
    take     = v1_ok_q && v1_byte_q && (work_base.mode != TRIB_E1);
    byte_sel = work_base.wcnt[2:0];
    word_new = {8'h00, work_base.part};
    for (int b = 0; b < 8; b++) begin
      if (3'(b) == byte_sel) word_new[8*b+:8] = v1_data_q;
    end

    if (take) begin
      work_new.wcnt  = work_base.wcnt + 1'b1;
      work_new.stamp = v1_stamp_q;
      work_new.part  = word_new[PART_W-1:0];
      work_new.idle  = '0;
      if (work_base.fresh != '1) work_new.fresh = work_base.fresh + 1'b1;
      if (work_base.loss && (work_base.fresh == FRESH_W'(FRESH_BYTES - 1))) work_new.loss = 1'b0;
    end
  end

  // a byte-less rotation counts at the last visit, so the published copy carries the loss with it
  logic       rotation_got_q;
  logic       rotation_got;
  grp_state_t work_end;

  assign rotation_got = take || (!v1_first_q && rotation_got_q);

  always_comb begin
    work_end = work_new;
    if (v1_last_q && !rotation_got) begin
      if (work_new.idle != '1) work_end.idle = work_new.idle + 1'b1;
      if (work_end.idle >= loss_rotations_i) begin
        work_end.loss  = 1'b1;
        work_end.fresh = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_valid_q   <= 1'b0;
      work_group_q   <= '0;
      work_q         <= '0;
      rotation_got_q <= 1'b0;
    end else if (init_q) begin
      work_valid_q <= 1'b0;
    end else if (v1_q && (work_valid_q || v1_first_q)) begin
      work_valid_q   <= 1'b1;
      work_group_q   <= v1_group_q;
      work_q         <= work_end;
      rotation_got_q <= rotation_got;
    end
  end

  // RAM ports
  logic                        state_re;
  logic                        state_we;
  group_t                      state_waddr;
  logic     [     STATE_W-1:0] state_wdata;
  logic                        pub_we;
  group_t                      pub_waddr;
  logic     [       PUB_W-1:0] pub_wdata;
  grp_pub_t                    pub_new;
  grp_pub_t                    pub_reset;
  logic                        work_live;
  logic                        word_done;
  logic                        store_we_lo;
  logic                        store_we_hi;
  logic     [STORE_ADDR_W-1:0] store_waddr;

  assign work_live = v1_q && (work_valid_q || v1_first_q);

  assign state_re = cur_known && !init_q && (cur_index == '0);
  assign state_we = init_q || (v1_q && v1_first_q && work_valid_q && (work_group_q != v1_group_q));
  assign state_waddr = init_q ? init_group_q : work_group_q;
  assign state_wdata = init_q ? STATE_W'(state_reset) : STATE_W'(work_q);

  always_comb begin
    pub_reset      = '0;
    pub_reset.loss = 1'b1;
    pub_new.wcnt   = work_end.wcnt;
    pub_new.stamp  = work_end.stamp;
    pub_new.loss   = work_end.loss;
    pub_new.fresh  = work_end.fresh;
    pub_new.part   = work_end.part;
  end

  assign pub_we      = init_q || work_live;
  assign pub_waddr   = init_q ? init_group_q : v1_group_q;
  assign pub_wdata   = init_q ? PUB_W'(pub_reset) : PUB_W'(pub_new);

  assign word_done   = work_live && take && (byte_sel == 3'd7);
  assign store_we_lo = word_done && !work_base.wcnt[3];
  assign store_we_hi = word_done && work_base.wcnt[3];
  assign store_waddr = {v1_group_q, work_base.wcnt[3+WORD_IDX_W-1:4]};

  cpd_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(TRIB_GROUPS)
  ) u_state_ram (
      .clk    (clk),
      .we_i   (state_we),
      .waddr_i(state_waddr),
      .wdata_i(state_wdata),
      .re_i   (state_re),
      .raddr_i(cur_group),
      .rdata_o(state_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_hit_q   <= 1'b0;
      state_wdata_q <= '0;
    end else begin
      state_hit_q   <= state_re && state_we && (state_waddr == cur_group);
      state_wdata_q <= state_wdata;
    end
  end

  // published fill and store, read by the builder
  logic [WORD_IDX_W-1:0] rd_word;
  logic [    HALF_W-1:0] rd_lo_half;
  logic [    HALF_W-1:0] rd_hi_half;
  logic [     PUB_W-1:0] pub_rdata;
  logic [    WORD_W-1:0] store_lo_rdata;
  logic [    WORD_W-1:0] store_hi_rdata;

  assign rd_word    = rd_byte_i[3+WORD_IDX_W-1:3];
  assign rd_lo_half = rd_word[WORD_IDX_W-1:1] + HALF_W'(rd_word[0]);
  assign rd_hi_half = rd_word[WORD_IDX_W-1:1];

  cpd_ram_1r1w #(
      .WIDTH(PUB_W),
      .DEPTH(TRIB_GROUPS)
  ) u_pub_ram (
      .clk    (clk),
      .we_i   (pub_we),
      .waddr_i(pub_waddr),
      .wdata_i(pub_wdata),
      .re_i   (rd_en_i),
      .raddr_i(rd_group_i),
      .rdata_o(pub_rdata)
  );

  cpd_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(STORE_DEPTH)
  ) u_store_lo_ram (
      .clk    (clk),
      .we_i   (store_we_lo),
      .waddr_i(store_waddr),
      .wdata_i(word_new),
      .re_i   (rd_en_i),
      .raddr_i({rd_group_i, rd_lo_half}),
      .rdata_o(store_lo_rdata)
  );

  cpd_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(STORE_DEPTH)
  ) u_store_hi_ram (
      .clk    (clk),
      .we_i   (store_we_hi),
      .waddr_i(store_waddr),
      .wdata_i(word_new),
      .re_i   (rd_en_i),
      .raddr_i({rd_group_i, rd_hi_half}),
      .rdata_o(store_hi_rdata)
  );

  // write bypass for the builder read, as on the E1 side
  logic              pub_hit_q;
  logic              lo_hit_q;
  logic              hi_hit_q;
  logic              rd_init_q;
  logic [ PUB_W-1:0] pub_wdata_q;
  logic [WORD_W-1:0] word_q;
  logic [WCNT_W-1:0] rd_byte_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pub_hit_q   <= 1'b0;
      lo_hit_q    <= 1'b0;
      hi_hit_q    <= 1'b0;
      rd_init_q   <= 1'b1;
      pub_wdata_q <= '0;
      word_q      <= '0;
      rd_byte_q   <= '0;
    end else begin
      pub_hit_q   <= rd_en_i && pub_we && (pub_waddr == rd_group_i);
      lo_hit_q    <= rd_en_i && store_we_lo && (store_waddr == {rd_group_i, rd_lo_half});
      hi_hit_q    <= rd_en_i && store_we_hi && (store_waddr == {rd_group_i, rd_hi_half});
      rd_init_q   <= init_q;
      pub_wdata_q <= pub_wdata;
      word_q      <= word_new;
      rd_byte_q   <= rd_byte_i;
    end
  end

  grp_pub_t              pub_read;
  logic     [WORD_W-1:0] lo_read;
  logic     [WORD_W-1:0] hi_read;

  assign pub_read   = grp_pub_t'(pub_hit_q ? pub_wdata_q : pub_rdata);
  assign lo_read    = lo_hit_q ? word_q : store_lo_rdata;
  assign hi_read    = hi_hit_q ? word_q : store_hi_rdata;
  assign rd_wcnt_o  = pub_read.wcnt;
  assign rd_stamp_o = pub_read.stamp;
  assign rd_loss_o  = pub_read.loss || rd_init_q;
  assign rd_fresh_o = rd_init_q ? '0 : pub_read.fresh;

  function automatic byte_t store_byte(logic [WCNT_W-1:0] index, logic [WCNT_W-4:0] open_word,
                                       logic [PART_W-1:0] part, logic [WORD_W-1:0] lo,
                                       logic [WORD_W-1:0] hi);
    logic [WORD_W-1:0] word;
    if (index[WCNT_W-1:3] == open_word) begin
      word = {8'h00, part};
    end else begin
      word = index[3] ? hi : lo;
    end
    return word[8*index[2:0]+:8];
  endfunction

  logic [WCNT_W-1:0] second_byte;

  assign second_byte = rd_byte_q + 1'b1;
  assign rd_window_o = {
    store_byte(rd_byte_q, pub_read.wcnt[WCNT_W-1:3], pub_read.part, lo_read, hi_read),
    store_byte(second_byte, pub_read.wcnt[WCNT_W-1:3], pub_read.part, lo_read, hi_read)
  };

`ifndef SYNTHESIS
  initial begin
    assert ((WORDS & (WORDS - 1)) == 0 && WORDS >= 4)
    else $fatal(1, "the group store needs a power of two of at least four words");
  end

  cpd_group_one_store_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(store_we_lo && store_we_hi));

  cpd_group_index_range :
  assert property (@(posedge clk) disable iff (!rst_n) own_known_q |-> (own_index_q <= LAST_INDEX));

  cpd_group_own_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   own_known_q |-> (int'(own_group_q) < int'(TRIB_GROUPS) && int'(own_slot_q) < int'(E1S)));

  cpd_group_own_consistent :
  assert property (@(posedge clk) disable iff (!rst_n)
                   own_known_q |-> (int'(own_slot_q) == int'(own_group_q) * 21 + int'(own_index_q)));

  cpd_group_take_mode :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> (work_base.mode inside {TRIB_E3, TRIB_DS3}));

  cpd_group_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rd_en_i));
`endif

endmodule
