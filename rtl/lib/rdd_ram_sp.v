// Single-port RAM, one-cycle read latency. Arrays over 4,096 bits are built
// from fakeram7_128x64 tiles and smaller ones from flops.
module rdd_ram_sp (
    clk,
    ce,
    we,
    addr,
    wdata,
    rdata
);

  parameter DEPTH = 96;
  parameter WIDTH = 64;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam MACRO_DEPTH = 128;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_ADDR_W = 7;
  localparam USE_MACRO = (DEPTH * WIDTH > 4096) ? 1 : 0;
  localparam TILE_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam TILE_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam PAD_W = TILE_COLS * MACRO_WIDTH;
  localparam TILE_SEL_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;

  input wire clk;
  input wire ce;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;

  genvar row;
  genvar col;

  generate
    if (USE_MACRO != 0) begin : g_macro
      wire [PAD_W-1:0] wdata_pad;
      wire [PAD_W-1:0] rdata_tile[0:TILE_ROWS-1];
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [TILE_SEL_W-1:0] tile_sel;
      reg [TILE_SEL_W-1:0] tile_sel_q;

      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_nopad
        assign wdata_pad = wdata;
      end

      // Address split
      if (TILE_ROWS > 1) begin : g_split
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
        assign tile_sel   = addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_single
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign tile_sel   = {TILE_SEL_W{1'b0}};
      end

      // The select is data-path state and needs no reset.
      always @(posedge clk) begin
        if (ce && !we) begin
          tile_sel_q <= tile_sel;
        end
      end

      for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_row
        for (col = 0; col < TILE_COLS; col = col + 1) begin : g_col
          fakeram7_128x64 u_macro (
              .clk(clk),
              .ce_in(ce && (tile_sel == row)),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(rdata_tile[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      assign rdata = rdata_tile[tile_sel_q][WIDTH-1:0];
    end else begin : g_flop
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_q <= mem[addr];
          end
        end
      end

      assign rdata = rdata_q;
    end
  endgenerate

endmodule
