// One-read one-write RAM with a registered read port
module rdd_ram_1r1w (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  parameter DEPTH = 64;
  parameter WIDTH = 128;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam MACRO_WORDS = 64;
  localparam MACRO_BITS = 64;
  localparam MACRO_ADDR_W = 6;
  localparam COLS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam PAD_W = COLS * MACRO_BITS;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  input wire clk;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;

  generate
    if (DEPTH * WIDTH > 4096) begin : g_macro
      wire [PAD_W-1:0] wr_data_pad;
      wire [ROWS*PAD_W-1:0] rd_data_rows;
      wire [MACRO_ADDR_W-1:0] wr_word;
      wire [MACRO_ADDR_W-1:0] rd_word;
      wire [ROWS-1:0] wr_row_en;
      wire [ROWS-1:0] rd_row_en;
      wire [PAD_W-1:0] rd_data_pad;
      genvar row;
      genvar col;

      // Widths padded to whole macros
      if (PAD_W > WIDTH) begin : g_pad
        assign wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
      end else begin : g_nopad
        assign wr_data_pad = wr_data;
      end

      if (ADDR_W >= MACRO_ADDR_W) begin : g_word
        assign wr_word = wr_addr[MACRO_ADDR_W-1:0];
        assign rd_word = rd_addr[MACRO_ADDR_W-1:0];
      end else begin : g_word_pad
        assign wr_word = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign rd_word = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      end

      // Row select
      if (ROWS > 1) begin : g_rows
        reg [ROW_W-1:0] rd_row_q;

        for (row = 0; row < ROWS; row = row + 1) begin : g_row_en
          assign wr_row_en[row] = wr_en & (wr_addr[ADDR_W-1:MACRO_ADDR_W] == row);
          assign rd_row_en[row] = rd_en & (rd_addr[ADDR_W-1:MACRO_ADDR_W] == row);
        end

        always @(posedge clk) begin
          if (rd_en) begin
            rd_row_q <= rd_addr[ADDR_W-1:MACRO_ADDR_W];
          end
        end

        assign rd_data_pad = rd_data_rows[rd_row_q*PAD_W+:PAD_W];
      end else begin : g_one_row
        assign wr_row_en   = wr_en;
        assign rd_row_en   = rd_en;
        assign rd_data_pad = rd_data_rows;
      end

      // Macro array
      for (row = 0; row < ROWS; row = row + 1) begin : g_macro_row
        for (col = 0; col < COLS; col = col + 1) begin : g_macro_col
          fakeregfile_64x64 u_regfile (
              .wclk(clk),
              .waddr_in(wr_word),
              .wdata_in(wr_data_pad[col*MACRO_BITS+:MACRO_BITS]),
              .wen_in(wr_row_en[row]),
              .wmask_in({MACRO_BITS{1'b1}}),
              .rclk(clk),
              .raddr_in(rd_word),
              .ren_in(rd_row_en[row]),
              .rdata_out(rd_data_rows[row*PAD_W+col*MACRO_BITS+:MACRO_BITS])
          );
        end
      end

      assign rd_data = rd_data_pad[WIDTH-1:0];
    end else begin : g_flops
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      // A read of the word being written returns the old contents, as the macro does
      always @(posedge clk) begin
        if (wr_en) begin
          mem_q[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_q <= mem_q[rd_addr];
        end
      end

      assign rd_data = rd_data_q;
    end
  endgenerate

endmodule
