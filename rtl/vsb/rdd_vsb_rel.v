// Release side of the store buffer. Verified entries are read from the head
// of the unreleased part in order, one a cycle, through the data RAM or the
// staging bypass into a two-entry output queue. Write responses return in
// order and free the oldest entry, and error responses are reported with the
// granule address.
module rdd_vsb_rel (
    clk,
    rst_n,
    err_uncorr,
    rdd_vsb_tail_q,
    rdd_vsb_rel_q,
    rdd_vsb_rd_verified,
    rdd_vsb_rd_gran,
    rdd_vsb_rd_mask,
    rdd_vsb_rd_dev,
    rdd_vsb_bypass_hit,
    rdd_vsb_bypass_data,
    rdd_vsb_ram_rd_en,
    rdd_vsb_ram_rd_data,
    rdd_vsb_head_gran,
    vsb_rel_valid,
    vsb_rel_addr,
    vsb_rel_data,
    vsb_rel_strb,
    vsb_rel_device,
    stg_rel_ready,
    stg_rel_bvalid,
    stg_rel_berr,
    rdd_vsb_free_head,
    rdd_vsb_sent_q,
    vsb_wr_err_valid,
    vsb_wr_err_addr
);

  `include "rdd_defs.vh"

  localparam IDX_W = RDD_VSB_IDX_W;
  localparam PTR_W = RDD_VSB_IDX_W + 1;
  localparam STRB_W = RDD_AXI_STRB_W;
  localparam DATA_W = RDD_AXI_DATA_W;

  input wire clk;
  input wire rst_n;
  input wire err_uncorr;
  input wire [PTR_W-1:0] rdd_vsb_tail_q;
  output reg [PTR_W-1:0] rdd_vsb_rel_q;
  input wire rdd_vsb_rd_verified;
  input wire [RDD_GRAN_W-1:0] rdd_vsb_rd_gran;
  input wire [STRB_W-1:0] rdd_vsb_rd_mask;
  input wire rdd_vsb_rd_dev;
  input wire rdd_vsb_bypass_hit;
  input wire [DATA_W-1:0] rdd_vsb_bypass_data;
  output wire rdd_vsb_ram_rd_en;
  input wire [DATA_W-1:0] rdd_vsb_ram_rd_data;
  input wire [RDD_GRAN_W-1:0] rdd_vsb_head_gran;
  output wire vsb_rel_valid;
  output wire [RDD_GRAN_W-1:0] vsb_rel_addr;
  output wire [DATA_W-1:0] vsb_rel_data;
  output wire [STRB_W-1:0] vsb_rel_strb;
  output wire vsb_rel_device;
  input wire stg_rel_ready;
  input wire stg_rel_bvalid;
  input wire stg_rel_berr;
  output wire rdd_vsb_free_head;
  output reg [PTR_W-1:0] rdd_vsb_sent_q;
  output reg vsb_wr_err_valid;
  output reg [RDD_PADDR_W-1:0] vsb_wr_err_addr;

  // RAM read stage
  reg rdd_vsb_read_valid_q;
  reg [RDD_GRAN_W-1:0] rdd_vsb_read_gran_q;
  reg [STRB_W-1:0] rdd_vsb_read_mask_q;
  reg rdd_vsb_read_dev_q;
  reg rdd_vsb_read_bypass_q;
  reg [DATA_W-1:0] rdd_vsb_read_bypass_data_q;

  // Output queue storage
  reg [RDD_GRAN_W-1:0] rdd_vsb_out_gran_q[0:1];
  reg [DATA_W-1:0] rdd_vsb_out_data_q[0:1];
  reg [STRB_W-1:0] rdd_vsb_out_mask_q[0:1];
  reg [1:0] rdd_vsb_out_dev_q;
  reg rdd_vsb_out_rd_q;
  reg rdd_vsb_out_wr_q;
  reg [1:0] rdd_vsb_out_count_q;

  wire rdd_vsb_pop;
  wire [1:0] rdd_vsb_held;
  wire rdd_vsb_room;
  wire rdd_vsb_issue;
  wire [DATA_W-1:0] rdd_vsb_read_data;

  assign vsb_rel_valid = (rdd_vsb_out_count_q != 2'd0) & ~err_uncorr;
  assign rdd_vsb_pop = vsb_rel_valid & stg_rel_ready;

  // Issue while the queue has room for everything already read
  assign rdd_vsb_held = rdd_vsb_out_count_q + {1'b0, rdd_vsb_read_valid_q};
  assign rdd_vsb_room = (rdd_vsb_held < 2'd2) | ((rdd_vsb_held == 2'd2) & rdd_vsb_pop);
  assign rdd_vsb_issue = ~err_uncorr & (rdd_vsb_rel_q != rdd_vsb_tail_q) & rdd_vsb_rd_verified &
      rdd_vsb_room;
  assign rdd_vsb_ram_rd_en = rdd_vsb_issue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_vsb_rel_q <= {PTR_W{1'b0}};
      rdd_vsb_read_valid_q <= 1'b0;
    end else begin
      rdd_vsb_rel_q <= rdd_vsb_rel_q + {{IDX_W{1'b0}}, rdd_vsb_issue};
      rdd_vsb_read_valid_q <= rdd_vsb_issue;
    end
  end

  always @(posedge clk) begin
    if (rdd_vsb_issue) begin
      rdd_vsb_read_gran_q <= rdd_vsb_rd_gran;
      rdd_vsb_read_mask_q <= rdd_vsb_rd_mask;
      rdd_vsb_read_dev_q <= rdd_vsb_rd_dev;
      rdd_vsb_read_bypass_q <= rdd_vsb_bypass_hit;
      rdd_vsb_read_bypass_data_q <= rdd_vsb_bypass_data;
    end
  end

  assign rdd_vsb_read_data = rdd_vsb_read_bypass_q ? rdd_vsb_read_bypass_data_q :
      rdd_vsb_ram_rd_data;

  // Output queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_vsb_out_rd_q <= 1'b0;
      rdd_vsb_out_wr_q <= 1'b0;
      rdd_vsb_out_count_q <= 2'd0;
    end else begin
      rdd_vsb_out_rd_q <= rdd_vsb_out_rd_q ^ rdd_vsb_pop;
      rdd_vsb_out_wr_q <= rdd_vsb_out_wr_q ^ rdd_vsb_read_valid_q;
      rdd_vsb_out_count_q <= rdd_vsb_out_count_q + {1'b0, rdd_vsb_read_valid_q} -
          {1'b0, rdd_vsb_pop};
    end
  end

  always @(posedge clk) begin
    if (rdd_vsb_read_valid_q) begin
      rdd_vsb_out_gran_q[rdd_vsb_out_wr_q] <= rdd_vsb_read_gran_q;
      rdd_vsb_out_data_q[rdd_vsb_out_wr_q] <= rdd_vsb_read_data;
      rdd_vsb_out_mask_q[rdd_vsb_out_wr_q] <= rdd_vsb_read_mask_q;
      rdd_vsb_out_dev_q[rdd_vsb_out_wr_q]  <= rdd_vsb_read_dev_q;
    end
  end

  assign vsb_rel_addr = rdd_vsb_out_gran_q[rdd_vsb_out_rd_q];
  assign vsb_rel_data = rdd_vsb_out_data_q[rdd_vsb_out_rd_q];
  assign vsb_rel_strb = rdd_vsb_out_mask_q[rdd_vsb_out_rd_q];
  assign vsb_rel_device = rdd_vsb_out_dev_q[rdd_vsb_out_rd_q];

  // Write responses. A response with nothing sent is ignored here and flagged
  // by the checker.
  assign rdd_vsb_free_head = stg_rel_bvalid & (rdd_vsb_sent_q != {PTR_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_vsb_sent_q   <= {PTR_W{1'b0}};
      vsb_wr_err_valid <= 1'b0;
      vsb_wr_err_addr  <= {RDD_PADDR_W{1'b0}};
    end else begin
      rdd_vsb_sent_q <= rdd_vsb_sent_q + {{IDX_W{1'b0}}, rdd_vsb_pop} -
          {{IDX_W{1'b0}}, rdd_vsb_free_head};
      vsb_wr_err_valid <= rdd_vsb_free_head & stg_rel_berr;
      if (rdd_vsb_free_head && stg_rel_berr) begin
        vsb_wr_err_addr <= {rdd_vsb_head_gran, {RDD_GRAN_LSB{1'b0}}};
      end
    end
  end

endmodule
