module cpd_ram_1rw #(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // flop threshold, lowered by CPD_FLOP_BITS for unit layouts
`ifdef CPD_FLOP_BITS
  localparam int unsigned FLOP_BITS = `CPD_FLOP_BITS;
`else
  localparam int unsigned FLOP_BITS = 4096;
`endif

  // one port, so a cycle is a read or a write, never both
  if (WIDTH * DEPTH > FLOP_BITS) begin : g_tiles
    localparam int unsigned TILE_DEPTH = (DEPTH <= 1024) ? 256 : 2048;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned TILE_WIDTH = (DEPTH <= 1024) ? 32 : 39;
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * TILE_WIDTH;

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] rrow_q;
    logic [PAD_W-1:0] wdata_pad;
    logic [PAD_W-1:0] rdata_row[ROWS];

    if (ROWS > 1) begin : g_rows
      assign tile_addr = addr_i[TILE_ADDR_W-1:0];
      assign row_sel   = ROW_W'(addr_i >> TILE_ADDR_W);
    end else begin : g_row
      assign tile_addr = TILE_ADDR_W'(addr_i);
      assign row_sel   = '0;
    end

    assign wdata_pad = PAD_W'(wdata_i);

    always_ff @(posedge clk) begin
      if (en_i && !we_i) begin
        rrow_q <= row_sel;
      end
    end

    for (genvar row = 0; row < int'(ROWS); row++) begin : g_row_tiles
      for (genvar col = 0; col < int'(COLS); col++) begin : g_col_tiles
        if (TILE_DEPTH == 256) begin : g_256x32
          fakeram7_256x32 u_tile (
              .clk    (clk),
              .ce_in  (en_i && (row_sel == ROW_W'(row))),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_row[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_tile (
              .clk    (clk),
              .ce_in  (en_i && (row_sel == ROW_W'(row))),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_row[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    assign rdata_o = rdata_row[rrow_q][WIDTH-1:0];
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk) en_i |-> (int'(addr_i) < int'(DEPTH)));
  a_en_known :
  assert property (@(posedge clk) !$isunknown(en_i));
`endif

endmodule
