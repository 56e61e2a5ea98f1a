module cpd_desync_destuff
  import cpd_pkg::*;
#(
    parameter int unsigned STORE_AW = E1_W + 2
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic            [     FRAME_W-1:0] frame_i,
    input  logic            [DESYNC_TTB_W-1:0] ttb_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // ndf is not needed, because a pointer jump also breaks the index sequence
    input  cpd_vc12_beat_t                     beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               store_re_i,
    input  logic            [    STORE_AW-1:0] store_raddr_i,
    output logic            [            63:0] store_rdata_o,
    input  logic                               pub_re_i,
    input  tpos_t                              pub_raddr_i,
    output cpd_desync_pub_t                    pub_rdata_o,
    output logic                               ready_o
);

  localparam int unsigned STORE_WORDS = E1S * 4;
  localparam int unsigned MF_LAST = VC12_BYTES - 1;
  localparam int unsigned BLOCK = 35;
  localparam int unsigned SLOT_STEP = 1820;

  typedef struct packed {
    logic               seen;
    logic               sync;
    logic               stale;
    mfi_t               exp_mfi;
    logic [FRAME_W-1:0] frame;
    logic [1:0]         c1;
    logic [1:0]         c2;
    logic [6:0]         res;
    logic [15:0]        wbits;
    logic [63:0]        word;
    logic [7:0]         adj;
    logic               cls;
    logic [5:0]         since;
  } state_t;

  typedef struct packed {
    logic                    valid;
    tpos_t                   pos;
    mfi_t                    mfi;
    byte_t                   data;
    logic                    inc;
    logic                    dec;
    tu_ptr_t                 ptr;
    logic [FRAME_W-1:0]      frame;
    logic [DESYNC_TTB_W-1:0] ttb;
  } beat_t;

  // decoded beat, independent of the position state
  typedef struct packed {
    beat_t      beat;
    logic       data_byte;
    logic       c_first;
    logic       c_more;
    logic       cls_inc;
    logic       cls_dec;
    logic [1:0] block;
    logic [5:0] q;
    logic [7:0] slots;
    logic [5:0] ptr_phase;
  } dec_t;

  typedef struct packed {
    beat_t              beat;
    logic               data_byte;
    logic               c_first;
    logic               c_more;
    logic               cls_inc;
    logic               cls_dec;
    logic [10:0]        bits_before;
    logic [11:0]        slot_bits;
    logic signed [19:0] mean;
  } dec2_t;

  // init sweep
  logic  init_busy;
  tpos_t init_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
      init_idx  <= '0;
    end else if (init_busy) begin
      if (int'(init_idx) == int'(E1S) - 1) init_busy <= 1'b0;
      init_idx <= init_idx + 1'b1;
    end
  end

  assign ready_o = !init_busy;

  function automatic logic [2:0] div35(input logic [8:0] x);
    logic [2:0] n;
    n = '0;
    for (int i = 1; i < 8; i++) begin
      if (int'(x) >= i * int'(BLOCK)) n = 3'(i);
    end
    return n;
  endfunction

  // stage 0: capture
  beat_t s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0 <= '0;
    end else begin
      s0.valid <= beat_i.valid && !init_busy;
      s0.pos   <= beat_i.pos;
      s0.mfi   <= beat_i.mfi;
      s0.data  <= beat_i.data;
      s0.inc   <= beat_i.inc;
      s0.dec   <= beat_i.dec;
      s0.ptr   <= beat_i.ptr;
      s0.frame <= frame_i;
      s0.ttb   <= ttb_i;
    end
  end

  // stage 1: decode index and pointer
  dec_t       s1;
  logic [2:0] blk_w;
  logic [2:0] v_w;
  logic [5:0] q_w;
  logic [5:0] ptr_rem;

  always_comb begin
    blk_w   = div35({1'b0, s0.mfi});
    q_w     = 6'(int'(s0.mfi) - int'(blk_w) * int'(BLOCK));
    v_w     = div35(9'(s0.ptr) + 9'(s0.mfi)) - div35({1'b0, s0.ptr});
    ptr_rem = 6'(int'(s0.ptr) - int'(div35({1'b0, s0.ptr})) * int'(BLOCK));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1 <= '0;
    end else begin
      s1.beat      <= s0;
      s1.block     <= blk_w[1:0];
      s1.q         <= q_w;
      s1.slots     <= s0.mfi + 8'(v_w) + 8'd1;
      s1.ptr_phase <= (ptr_rem == 6'd0) ? 6'd0 : ((ptr_rem > 6'd33) ? 6'd32 : ptr_rem - 6'd1);
      s1.data_byte <= (q_w >= 6'd2) && (q_w <= 6'd33) && (s0.mfi != 8'd106) && (s0.mfi != 8'd107);
      s1.c_first   <= (s0.mfi == 8'd36);
      s1.c_more    <= (s0.mfi == 8'd71) || (s0.mfi == 8'd106);
      // class of the pointer before an increment and after a decrement
      s1.cls_inc   <= (ptr_rem >= 6'd2) && (ptr_rem <= 6'd33);
      s1.cls_dec   <= (ptr_rem >= 6'd1) && (ptr_rem <= 6'd32);
    end
  end

  // stage 2: gap correction products
  dec2_t       s2;
  logic  [5:0] q_clip;

  always_comb begin
    q_clip = (s1.q > 6'd33) ? 6'd33 : ((s1.q < 6'd1) ? 6'd1 : s1.q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2 <= '0;
    end else begin
      s2.beat        <= s1.beat;
      s2.data_byte   <= s1.data_byte;
      s2.c_first     <= s1.c_first;
      s2.c_more      <= s1.c_more;
      s2.cls_inc     <= s1.cls_inc;
      s2.cls_dec     <= s1.cls_dec;
      s2.bits_before <= {1'b0, s1.block, 8'd0} + {2'b00, q_clip - 6'd1, 3'b000};
      s2.slot_bits   <= 12'((24'(s1.slots) * 24'(SLOT_STEP)) >> 4);
      s2.mean        <= ($signed({9'd0, s1.ptr_phase, 5'd0}) - 20'sd50) * 20'sd455;
    end
  end

  // stage 3: gap correction sum and state read
  dec2_t              s3;
  logic signed [11:0] gap_w;
  logic               state_re;
  state_t             state_rdata;

  assign state_re = s2.beat.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3 <= '0;
    end else begin
      s3 <= s2;
    end
  end

  // the sum fits in 12 bits, so every term is taken modulo 2^12
  always_comb begin
    gap_w = $signed(12'({s3.bits_before, 4'b0000}) - s3.slot_bits + 12'(s3.mean >>> 12));
  end

  // stage 4: next state
  logic                  wb_valid;
  tpos_t                 wb_pos;
  state_t                wb_state;
  state_t                cur;
  state_t                nxt;
  logic                  restart;
  logic                  sync_now;
  logic   [         1:0] c1_sum;
  logic   [         1:0] c2_sum;
  logic   [         3:0] nbits;
  byte_t                 value;
  logic   [        14:0] combined;
  logic   [         3:0] total;
  logic                  complete;
  byte_t                 out_byte;
  logic   [         2:0] byte_slot;
  logic   [ FRAME_W-1:0] frame_gap;
  logic                  store_we;
  logic   [STORE_AW-1:0] store_waddr;

  always_comb begin
    cur = state_rdata;
    frame_gap = s3.beat.frame - cur.frame;
    restart = !cur.seen || (s3.beat.mfi != cur.exp_mfi) || (frame_gap >= FRAME_W'(2));
    nxt = cur;

    // restart
    if (restart) begin
      nxt.sync  = 1'b0;
      nxt.c1    = '0;
      nxt.c2    = '0;
      nxt.since = '0;
      nxt.stale = (cur.wbits[2:0] != 3'd0);
    end
    if (s3.beat.mfi == '0) nxt.sync = 1'b1;
    sync_now = nxt.sync;

    // C bit votes
    c1_sum   = nxt.c1 + {1'b0, s3.beat.data[7]};
    c2_sum   = nxt.c2 + {1'b0, s3.beat.data[6]};
    if (s3.c_first) begin
      nxt.c1 = {1'b0, s3.beat.data[7]};
      nxt.c2 = {1'b0, s3.beat.data[6]};
    end else if (s3.c_more) begin
      nxt.c1 = c1_sum;
      nxt.c2 = c2_sum;
    end

    // data bits of this byte
    nbits = 4'd0;
    value = s3.beat.data;
    if (sync_now) begin
      if (s3.beat.mfi == 8'd106) begin
        nbits = (c1_sum >= 2'd2) ? 4'd0 : 4'd1;
        value = {7'd0, s3.beat.data[0]};
      end else if (s3.beat.mfi == 8'd107) begin
        nbits = (nxt.c2 >= 2'd2) ? 4'd7 : 4'd8;
        value = (nxt.c2 >= 2'd2) ? {1'b0, s3.beat.data[6:0]} : s3.beat.data;
      end else if (s3.data_byte) begin
        nbits = 4'd8;
      end
    end

    // byte assembly
    case (nbits)
      4'd1:    combined = {7'd0, cur.res, value[0]};
      4'd7:    combined = {1'b0, cur.res, value[6:0]};
      4'd8:    combined = {cur.res, value};
      default: combined = {8'd0, cur.res};
    endcase
    total     = {1'b0, cur.wbits[2:0]} + nbits;
    complete  = (total >= 4'd8);
    out_byte  = 8'(combined >> (total - 4'd8));
    byte_slot = cur.wbits[5:3];
    if (complete) begin
      nxt.res = 7'(combined & ((15'd1 << (total - 4'd8)) - 15'd1));
    end else begin
      nxt.res = 7'(combined);
    end
    nxt.wbits = cur.wbits + 16'(nbits);
    if (complete) begin
      if (byte_slot == 3'd0) begin
        nxt.word = {56'd0, out_byte};
      end else begin
        nxt.word = cur.word;
        nxt.word[byte_slot*8+:8] = out_byte;
      end
      if (nxt.stale) begin
        nxt.stale = 1'b0;
      end else if (nxt.since != 6'h3F) begin
        nxt.since = nxt.since + 1'b1;
      end
    end

    // adjustment count
    if (s3.beat.inc && !s3.beat.dec) begin
      nxt.adj = cur.adj + 1'b1;
      nxt.cls = s3.cls_inc;
    end else if (s3.beat.dec && !s3.beat.inc) begin
      nxt.adj = cur.adj - 1'b1;
      nxt.cls = s3.cls_dec;
    end

    nxt.seen    = 1'b1;
    nxt.exp_mfi = (s3.beat.mfi == 8'(MF_LAST)) ? '0 : s3.beat.mfi + 1'b1;
    nxt.frame   = s3.beat.frame;

    store_we    = s3.beat.valid && complete;
    store_waddr = {s3.beat.pos, cur.wbits[7:6]};
  end

  // write-back one cycle late, from flops to the tile pins
  // no forwarding, as a position never repeats within two cycles (a_position_spacing)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid <= 1'b0;
      wb_pos   <= '0;
      wb_state <= '0;
    end else begin
      wb_valid <= s3.beat.valid;
      wb_pos   <= s3.beat.pos;
      wb_state <= nxt;
    end
  end

  // state RAM
  logic   state_we;
  tpos_t  state_waddr;
  state_t state_wdata;

  always_comb begin
    state_we    = init_busy || wb_valid;
    state_waddr = init_busy ? init_idx : wb_pos;
    state_wdata = init_busy ? '0 : wb_state;
  end

  cpd_ram_1r1w #(
      .WIDTH($bits(state_t)),
      .DEPTH(E1S)
  ) u_state (
      .clk    (clk),
      .we_i   (state_we),
      .waddr_i(state_waddr),
      .wdata_i(state_wdata),
      .re_i   (state_re),
      .raddr_i(s2.beat.pos),
      .rdata_o(state_rdata)
  );

  // published RAM
  logic            pub_new_we;
  tpos_t           pub_new_addr;
  cpd_desync_pub_t pub_new_data;
  logic            pub_wb_valid;
  tpos_t           pub_wb_addr;
  cpd_desync_pub_t pub_wb_data;
  logic            pub_we;
  tpos_t           pub_waddr;
  cpd_desync_pub_t pub_wdata;
  cpd_desync_pub_t pub_ram_rdata;
  logic            pub_bypass;
  cpd_desync_pub_t pub_bypass_data;

  always_comb begin
    pub_new_we   = init_busy || s3.beat.valid;
    pub_new_addr = init_busy ? init_idx : s3.beat.pos;
    pub_new_data = '0;
    if (!init_busy) begin
      pub_new_data.wbits = nxt.wbits;
      pub_new_data.gap   = gap_w;
      pub_new_data.adj   = nxt.adj;
      pub_new_data.cls   = nxt.cls;
      pub_new_data.since = nxt.since;
      pub_new_data.frame = s3.beat.frame;
      pub_new_data.ttb   = s3.beat.ttb;
    end
  end

  // beat entries are written one cycle late, init entries at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pub_wb_valid <= 1'b0;
      pub_wb_addr  <= '0;
      pub_wb_data  <= '0;
    end else begin
      pub_wb_valid <= s3.beat.valid;
      pub_wb_addr  <= s3.beat.pos;
      pub_wb_data  <= pub_new_data;
    end
  end

  always_comb begin
    pub_we    = init_busy || pub_wb_valid;
    pub_waddr = init_busy ? init_idx : pub_wb_addr;
    pub_wdata = init_busy ? '0 : pub_wb_data;
  end

  cpd_ram_1r1w #(
      .WIDTH($bits(cpd_desync_pub_t)),
      .DEPTH(E1S)
  ) u_pub (
      .clk    (clk),
      .we_i   (pub_we),
      .waddr_i(pub_waddr),
      .wdata_i(pub_wdata),
      .re_i   (pub_re_i),
      .raddr_i(pub_raddr_i),
      .rdata_o(pub_ram_rdata)
  );

  // A read of an entry updated in this cycle or waiting in the write-back register takes the new value,
  // because the RAM returns either the old value or garbage there.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pub_bypass      <= 1'b0;
      pub_bypass_data <= '0;
    end else if (pub_new_we && (pub_new_addr == pub_raddr_i)) begin
      pub_bypass      <= pub_re_i;
      pub_bypass_data <= pub_new_data;
    end else begin
      pub_bypass      <= pub_re_i && pub_wb_valid && (pub_wb_addr == pub_raddr_i);
      pub_bypass_data <= pub_wb_data;
    end
  end

  assign pub_rdata_o = pub_bypass ? pub_bypass_data : pub_ram_rdata;

  // drop store
  logic                store_wb_we;
  logic [STORE_AW-1:0] store_wb_addr;
  logic [        63:0] store_ram_rdata;
  logic                store_bypass;
  logic [        63:0] store_bypass_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_wb_we   <= 1'b0;
      store_wb_addr <= '0;
    end else begin
      store_wb_we   <= store_we;
      store_wb_addr <= store_waddr;
    end
  end

  cpd_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(STORE_WORDS)
  ) u_store (
      .clk    (clk),
      .we_i   (store_wb_we),
      .waddr_i(store_wb_addr),
      .wdata_i(wb_state.word),
      .re_i   (store_re_i),
      .raddr_i(store_raddr_i),
      .rdata_o(store_ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_bypass      <= 1'b0;
      store_bypass_data <= '0;
    end else if (store_we && (store_waddr == store_raddr_i)) begin
      store_bypass      <= store_re_i;
      store_bypass_data <= nxt.word;
    end else begin
      store_bypass      <= store_re_i && store_wb_we && (store_wb_addr == store_raddr_i);
      store_bypass_data <= wb_state.word;
    end
  end

  assign store_rdata_o = store_bypass ? store_bypass_data : store_ram_rdata;

`ifndef SYNTHESIS
  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(beat_i.valid));
  a_beat_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_i.valid |-> (int'(beat_i.pos) < int'(E1S)) && (int'(beat_i.mfi) < int'(VC12_BYTES))
                     && (int'(beat_i.ptr) < int'(VC12_BYTES)));
  a_data_in_sync :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s3.beat.valid && (nbits != 4'd0)) |-> sync_now);
  a_wbits_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3.beat.valid |-> (nxt.wbits - cur.wbits) <= 16'd8);
  a_since_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s3.beat.valid && restart) |-> (nxt.since <= 6'd1));
  a_position_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_valid |-> !(s3.beat.valid && (s3.beat.pos == wb_pos)) && !(s2.beat.valid && (s2.beat.pos == wb_pos)));
  a_no_write_back_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy |-> !wb_valid);
  a_no_beat_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy |-> !s0.valid);
`endif

endmodule
