module cpd_ho_trace_tbl #(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned ENTRY_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               fs_i,
    input  logic               rd_en_i,
    input  logic [ENTRY_W-1:0] rd_entry_i,
    output logic [        7:0] rd_data_o,
    input  logic               host_valid_i,
    input  logic               host_write_i,
    input  logic [ENTRY_W-1:0] host_entry_i,
    input  logic [        7:0] host_wdata_i,
    output logic               host_ready_o,
    output logic [        7:0] host_rdata_o,
    input  logic               commit_i,
    output logic               busy_o
);

  localparam int unsigned DEPTH = 2 * ENTRIES;
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  typedef enum logic [2:0] {
    COPY_IDLE  = 3'd0,
    COPY_CLEAR = 3'd1,
    COPY_READ  = 3'd2,
    COPY_HOLD  = 3'd3,
    COPY_WRITE = 3'd4
  } copy_state_e;

  copy_state_e               copy_state;
  logic        [ENTRY_W-1:0] copy_entry;
  logic                      copy_bank;
  logic        [        7:0] copy_data;
  logic                      bank;
  logic                      flip_pending;
  logic                      host_done;
  logic                      host_gap;
  logic                      rd_clearing;

  logic                      flip;
  logic                      read_bank;
  logic                      copy_last;
  logic                      copy_port;
  logic                      host_go;
  logic                      ram_en;
  logic                      ram_we;
  logic        [ ADDR_W-1:0] ram_addr;
  logic        [        7:0] ram_wdata;
  logic        [        7:0] ram_rdata;

  function automatic logic [ADDR_W-1:0] word_addr(logic b, logic [ENTRY_W-1:0] e);
    return ADDR_W'(b) * ADDR_W'(ENTRIES) + ADDR_W'(e);
  endfunction

  assign flip = fs_i && flip_pending && (copy_state == COPY_IDLE);
  assign read_bank = flip ? ~bank : bank;
  assign copy_last = (copy_entry == ENTRY_W'(ENTRIES - 1));
  assign busy_o = commit_i || flip_pending || (copy_state != COPY_IDLE);

  // port priority reader, copy engine, host
  assign copy_port = !rd_en_i && (copy_state inside {COPY_CLEAR, COPY_READ, COPY_WRITE});
  // the table is cleared after reset, so the host waits for that too
  assign host_go   = host_valid_i && !rd_en_i && !copy_port && !host_done && !host_gap &&
      (copy_state != COPY_CLEAR) && !(host_write_i && busy_o);

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = word_addr(read_bank, rd_entry_i);
    ram_wdata = copy_data;
    if (rd_en_i) begin
      ram_en = 1'b1;
    end else if (copy_port) begin
      ram_en = 1'b1;
      unique case (copy_state)
        COPY_CLEAR: begin
          ram_we    = 1'b1;
          ram_addr  = word_addr(copy_bank, copy_entry);
          ram_wdata = '0;
        end
        COPY_READ: ram_addr = word_addr(bank, copy_entry);
        default: begin
          ram_we   = 1'b1;
          ram_addr = word_addr(~bank, copy_entry);
        end
      endcase
    end else if (host_go) begin
      ram_en    = 1'b1;
      ram_we    = host_write_i;
      ram_addr  = word_addr(~bank, host_entry_i);
      ram_wdata = host_wdata_i;
    end
  end

  cpd_ram_1rw #(
      .WIDTH(8),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // reads that overtake the clear after reset see the reset value
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_clearing <= 1'b1;
    end else if (rd_en_i) begin
      rd_clearing <= (copy_state == COPY_CLEAR);
    end
  end

  assign rd_data_o = rd_clearing ? 8'h00 : ram_rdata;

  // bank flip and copy-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_state   <= COPY_CLEAR;
      copy_entry   <= '0;
      copy_bank    <= 1'b0;
      copy_data    <= '0;
      bank         <= 1'b0;
      flip_pending <= 1'b0;
    end else begin
      if (commit_i) begin
        flip_pending <= 1'b1;
      end

      if (flip) begin
        bank         <= ~bank;
        flip_pending <= 1'b0;
        copy_state   <= COPY_READ;
        copy_entry   <= '0;
      end else begin
        unique case (copy_state)
          COPY_CLEAR: begin
            if (copy_port) begin
              copy_entry <= copy_last ? '0 : copy_entry + 1'b1;
              if (copy_last) begin
                copy_bank <= ~copy_bank;
                if (copy_bank) copy_state <= COPY_IDLE;
              end
            end
          end
          COPY_READ: begin
            if (copy_port) copy_state <= COPY_HOLD;
          end
          COPY_HOLD: begin
            copy_data  <= ram_rdata;
            copy_state <= COPY_WRITE;
          end
          COPY_WRITE: begin
            if (copy_port) begin
              copy_entry <= copy_entry + 1'b1;
              copy_state <= copy_last ? COPY_IDLE : COPY_READ;
            end
          end
          default: copy_state <= COPY_IDLE;
        endcase
      end
    end
  end

  // host answer, one cycle after the access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_done <= 1'b0;
      host_gap  <= 1'b0;
    end else begin
      host_done <= host_go;
      host_gap  <= host_done;
    end
  end

  assign host_ready_o = host_done;
  assign host_rdata_o = ram_rdata;

`ifndef SYNTHESIS
  a_one_port_user :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rd_en_i && (copy_port || host_go)) && !(copy_port && host_go));
  a_no_flip_mid_copy :
  assert property (@(posedge clk) disable iff (!rst_n) flip |-> copy_state == COPY_IDLE);
  a_write_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) host_go && host_write_i |-> !busy_o);
  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) host_ready_o |=> !host_ready_o);
`endif

endmodule
