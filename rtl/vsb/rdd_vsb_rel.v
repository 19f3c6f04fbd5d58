// Release side of the store buffer. Releasable entries are read from the
// head of the unreleased part of each half in order, one a cycle, through the
// data RAM or the staging bypass into a two-entry output queue. In split mode
// the two halves take the read in round-robin turns, and a half with nothing
// to release leaves the turn to the other. Write responses return in order
// per half and free its oldest entry, and error responses are reported with
// the granule address and the core.
module rdd_vsb_rel (
    clk,
    rst_n,
    err_uncorr,
    rdd_vsb_split,
    rdd_vsb_rebase,
    rdd_vsb_tail_q,
    rdd_vsb_rel_q,
    rdd_vsb_rel_idx,
    rdd_vsb_rd_verified,
    rdd_vsb_rd_gran,
    rdd_vsb_rd_mask,
    rdd_vsb_rd_dev,
    rdd_vsb_bypass_hit,
    rdd_vsb_bypass_data,
    rdd_vsb_chk_head_q,
    rdd_vsb_chk_tail_q,
    rdd_vsb_chk_rel_q,
    rdd_vsb_chk_rel_idx,
    rdd_vsb_chk_in_tail,
    rdd_vsb_chk_rd_gran,
    rdd_vsb_chk_rd_mask,
    rdd_vsb_chk_rd_dev,
    rdd_vsb_chk_bypass_hit,
    rdd_vsb_chk_bypass_data,
    rdd_vsb_chk_rel_idle,
    rdd_vsb_ram_rd_en,
    rdd_vsb_ram_rd_addr,
    rdd_vsb_ram_rd_data,
    rdd_vsb_head_gran,
    rdd_vsb_chk_head_gran,
    vsb_rel_valid,
    vsb_rel_addr,
    vsb_rel_data,
    vsb_rel_strb,
    vsb_rel_device,
    vsb_rel_core,
    stg_rel_ready,
    stg_rel_bvalid,
    stg_rel_berr,
    stg_rel_bvalid_chk,
    stg_rel_berr_chk,
    rdd_vsb_free_head,
    rdd_vsb_chk_free_head,
    rdd_vsb_sent_q,
    rdd_vsb_chk_sent_q,
    vsb_wr_err_valid,
    vsb_wr_err_addr,
    vsb_wr_err_core
);

  `include "rdd_defs.vh"

  localparam IDX_W = RDD_VSB_IDX_W;
  localparam PTR_W = RDD_VSB_IDX_W + 1;
  localparam STRB_W = RDD_AXI_STRB_W;
  localparam DATA_W = RDD_AXI_DATA_W;

  input wire clk;
  input wire rst_n;
  input wire err_uncorr;
  input wire rdd_vsb_split;
  input wire rdd_vsb_rebase;
  input wire [PTR_W-1:0] rdd_vsb_tail_q;
  output reg [PTR_W-1:0] rdd_vsb_rel_q;
  output wire [IDX_W-1:0] rdd_vsb_rel_idx;
  input wire rdd_vsb_rd_verified;
  input wire [RDD_GRAN_W-1:0] rdd_vsb_rd_gran;
  input wire [STRB_W-1:0] rdd_vsb_rd_mask;
  input wire rdd_vsb_rd_dev;
  input wire rdd_vsb_bypass_hit;
  input wire [DATA_W-1:0] rdd_vsb_bypass_data;
  input wire [PTR_W-1:0] rdd_vsb_chk_head_q;
  input wire [PTR_W-1:0] rdd_vsb_chk_tail_q;
  output reg [PTR_W-1:0] rdd_vsb_chk_rel_q;
  output wire [IDX_W-1:0] rdd_vsb_chk_rel_idx;
  input wire rdd_vsb_chk_in_tail;
  input wire [RDD_GRAN_W-1:0] rdd_vsb_chk_rd_gran;
  input wire [STRB_W-1:0] rdd_vsb_chk_rd_mask;
  input wire rdd_vsb_chk_rd_dev;
  input wire rdd_vsb_chk_bypass_hit;
  input wire [DATA_W-1:0] rdd_vsb_chk_bypass_data;
  output wire rdd_vsb_chk_rel_idle;
  output wire rdd_vsb_ram_rd_en;
  output wire [IDX_W-1:0] rdd_vsb_ram_rd_addr;
  input wire [DATA_W-1:0] rdd_vsb_ram_rd_data;
  input wire [RDD_GRAN_W-1:0] rdd_vsb_head_gran;
  input wire [RDD_GRAN_W-1:0] rdd_vsb_chk_head_gran;
  output wire vsb_rel_valid;
  output wire [RDD_GRAN_W-1:0] vsb_rel_addr;
  output wire [DATA_W-1:0] vsb_rel_data;
  output wire [STRB_W-1:0] vsb_rel_strb;
  output wire vsb_rel_device;
  output wire vsb_rel_core;
  input wire stg_rel_ready;
  input wire stg_rel_bvalid;
  input wire stg_rel_berr;
  input wire stg_rel_bvalid_chk;
  input wire stg_rel_berr_chk;
  output wire rdd_vsb_free_head;
  output wire rdd_vsb_chk_free_head;
  output reg [PTR_W-1:0] rdd_vsb_sent_q;
  output reg [PTR_W-1:0] rdd_vsb_chk_sent_q;
  output reg vsb_wr_err_valid;
  output reg [RDD_PADDR_W-1:0] vsb_wr_err_addr;
  output reg vsb_wr_err_core;

  assign rdd_vsb_rel_idx = rdd_vsb_split ? {1'b0, rdd_vsb_rel_q[IDX_W-2:0]} :
      rdd_vsb_rel_q[IDX_W-1:0];
  assign rdd_vsb_chk_rel_idx = {1'b1, rdd_vsb_chk_rel_q[IDX_W-2:0]};

  // RAM read stage
  reg rdd_vsb_read_valid_q;
  reg rdd_vsb_read_core_q;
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
  reg [1:0] rdd_vsb_out_core_q;
  reg rdd_vsb_out_rd_q;
  reg rdd_vsb_out_wr_q;
  reg [1:0] rdd_vsb_out_count_q;

  wire rdd_vsb_pop;
  wire [1:0] rdd_vsb_held;
  wire rdd_vsb_room;
  wire rdd_vsb_want;
  wire rdd_vsb_chk_want;
  wire rdd_vsb_issue;
  wire rdd_vsb_chk_issue;
  wire [DATA_W-1:0] rdd_vsb_read_data;
  reg rdd_vsb_rd_turn_q;

  assign vsb_rel_valid = (rdd_vsb_out_count_q != 2'd0) & ~err_uncorr;
  assign rdd_vsb_pop = vsb_rel_valid & stg_rel_ready;

  // Issue while the queue has room for everything already read. A main entry
  // is releasable once verified, a checker entry once it has left the tail
  // register, and the checker's half takes the read when it is its turn or
  // the main half has nothing.
  assign rdd_vsb_held = rdd_vsb_out_count_q + {1'b0, rdd_vsb_read_valid_q};
  assign rdd_vsb_room = (rdd_vsb_held < 2'd2) | ((rdd_vsb_held == 2'd2) & rdd_vsb_pop);
  assign rdd_vsb_want = ~err_uncorr & (rdd_vsb_rel_q != rdd_vsb_tail_q) & rdd_vsb_rd_verified;
  assign rdd_vsb_chk_want = rdd_vsb_split & ~err_uncorr &
      (rdd_vsb_chk_rel_q != rdd_vsb_chk_tail_q) & ~rdd_vsb_chk_in_tail;
  assign rdd_vsb_chk_issue = rdd_vsb_chk_want & rdd_vsb_room & (~rdd_vsb_want | rdd_vsb_rd_turn_q);
  assign rdd_vsb_issue = rdd_vsb_want & rdd_vsb_room & ~rdd_vsb_chk_issue;
  assign rdd_vsb_ram_rd_en = rdd_vsb_issue | rdd_vsb_chk_issue;
  assign rdd_vsb_ram_rd_addr = rdd_vsb_chk_issue ? rdd_vsb_chk_rel_idx : rdd_vsb_rel_idx;

  // The checker's tail could leave now: every older checker entry has gone
  // to the fabric. Entries of the main half do not count, because the
  // read turns alternate.
  assign rdd_vsb_chk_rel_idle = (rdd_vsb_chk_rel_q + {{IDX_W{1'b0}}, 1'b1} == rdd_vsb_chk_tail_q) &
      (rdd_vsb_chk_rel_q - rdd_vsb_chk_head_q == rdd_vsb_chk_sent_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_vsb_rel_q <= {PTR_W{1'b0}};
      rdd_vsb_chk_rel_q <= {PTR_W{1'b0}};
      rdd_vsb_read_valid_q <= 1'b0;
      rdd_vsb_read_core_q <= 1'b0;
      rdd_vsb_rd_turn_q <= 1'b0;
    end else begin
      if (rdd_vsb_rebase) begin
        rdd_vsb_rel_q <= {PTR_W{1'b0}};
        rdd_vsb_chk_rel_q <= {PTR_W{1'b0}};
      end else begin
        rdd_vsb_rel_q <= rdd_vsb_rel_q + {{IDX_W{1'b0}}, rdd_vsb_issue};
        rdd_vsb_chk_rel_q <= rdd_vsb_chk_rel_q + {{IDX_W{1'b0}}, rdd_vsb_chk_issue};
      end
      rdd_vsb_read_valid_q <= rdd_vsb_ram_rd_en;
      rdd_vsb_read_core_q  <= rdd_vsb_chk_issue;
      if (rdd_vsb_ram_rd_en) begin
        rdd_vsb_rd_turn_q <= rdd_vsb_issue;
      end
    end
  end

  always @(posedge clk) begin
    if (rdd_vsb_issue) begin
      rdd_vsb_read_gran_q <= rdd_vsb_rd_gran;
      rdd_vsb_read_mask_q <= rdd_vsb_rd_mask;
      rdd_vsb_read_dev_q <= rdd_vsb_rd_dev;
      rdd_vsb_read_bypass_q <= rdd_vsb_bypass_hit;
      rdd_vsb_read_bypass_data_q <= rdd_vsb_bypass_data;
    end else if (rdd_vsb_chk_issue) begin
      rdd_vsb_read_gran_q <= rdd_vsb_chk_rd_gran;
      rdd_vsb_read_mask_q <= rdd_vsb_chk_rd_mask;
      rdd_vsb_read_dev_q <= rdd_vsb_chk_rd_dev;
      rdd_vsb_read_bypass_q <= rdd_vsb_chk_bypass_hit;
      rdd_vsb_read_bypass_data_q <= rdd_vsb_chk_bypass_data;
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
      rdd_vsb_out_core_q[rdd_vsb_out_wr_q] <= rdd_vsb_read_core_q;
    end
  end

  assign vsb_rel_addr   = rdd_vsb_out_gran_q[rdd_vsb_out_rd_q];
  assign vsb_rel_data   = rdd_vsb_out_data_q[rdd_vsb_out_rd_q];
  assign vsb_rel_strb   = rdd_vsb_out_mask_q[rdd_vsb_out_rd_q];
  assign vsb_rel_device = rdd_vsb_out_dev_q[rdd_vsb_out_rd_q];
  assign vsb_rel_core   = rdd_vsb_split & rdd_vsb_out_core_q[rdd_vsb_out_rd_q];

  // Write responses. A response with nothing sent is ignored here and flagged
  // by the checker.
  wire rdd_vsb_pop_chk = rdd_vsb_pop & vsb_rel_core;
  wire rdd_vsb_pop_main = rdd_vsb_pop & ~vsb_rel_core;

  assign rdd_vsb_free_head = stg_rel_bvalid & (rdd_vsb_sent_q != {PTR_W{1'b0}});
  assign rdd_vsb_chk_free_head = rdd_vsb_split & stg_rel_bvalid_chk &
      (rdd_vsb_chk_sent_q != {PTR_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_vsb_sent_q <= {PTR_W{1'b0}};
      rdd_vsb_chk_sent_q <= {PTR_W{1'b0}};
      vsb_wr_err_valid <= 1'b0;
      vsb_wr_err_addr <= {RDD_PADDR_W{1'b0}};
      vsb_wr_err_core <= 1'b0;
    end else begin
      rdd_vsb_sent_q <= rdd_vsb_sent_q + {{IDX_W{1'b0}}, rdd_vsb_pop_main} -
          {{IDX_W{1'b0}}, rdd_vsb_free_head};
      rdd_vsb_chk_sent_q <= rdd_vsb_chk_sent_q + {{IDX_W{1'b0}}, rdd_vsb_pop_chk} -
          {{IDX_W{1'b0}}, rdd_vsb_chk_free_head};
      vsb_wr_err_valid <= (rdd_vsb_free_head & stg_rel_berr) |
          (rdd_vsb_chk_free_head & stg_rel_berr_chk);
      if (rdd_vsb_free_head && stg_rel_berr) begin
        vsb_wr_err_addr <= {rdd_vsb_head_gran, {RDD_GRAN_LSB{1'b0}}};
        vsb_wr_err_core <= 1'b0;
      end else if (rdd_vsb_chk_free_head && stg_rel_berr_chk) begin
        vsb_wr_err_addr <= {rdd_vsb_chk_head_gran, {RDD_GRAN_LSB{1'b0}}};
        vsb_wr_err_core <= 1'b1;
      end
    end
  end

endmodule
