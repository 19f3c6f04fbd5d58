// APB4 register file with configuration lock.
// Every transfer is decoded while it waits for its access phase, so read data, the error flag and
// the write select come from registers and the access itself completes with no wait state. A write
// that returns PSLVERR changes nothing.
module rdd_stc_regs (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    prdata,
    pready,
    pslverr,
    status,
    st_result,
    st_vote,
    err_fault_status,
    err_first_info,
    err_first_addr,
    err_last_info,
    err_last_addr,
    err_cnt_rollback,
    err_cnt_mismatch,
    err_cnt_after,
    err_cnt_latent,
    err_cnt_wrerr,
    err_cnt_victim,
    err_cnt_close,
    err_cnt_resync,
    err_mask_valid,
    err_mask_core,
    ivl_target_recoverable,
    err_uncorr,
    rbk_switch_done,
    cfg_ivl_len,
    cfg_reserve,
    cfg_idle_close,
    cfg_esc_count,
    cfg_esc_window,
    cfg_irq_en,
    cfg_split_en,
    cfg_split_pc,
    stc_mode_req,
    stc_switch_irq,
    lock,
    st_request,
    fault_clear
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [RDD_APB_ADDR_W-1:0] paddr;
  input wire [RDD_APB_DATA_W-1:0] pwdata;
  input wire [3:0] pstrb;
  output wire [RDD_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  input wire [RDD_APB_DATA_W-1:0] status;
  input wire [RDD_APB_DATA_W-1:0] st_result;
  input wire [3:0] err_fault_status;
  input wire [31:0] err_first_info;
  input wire [RDD_PADDR_W-1:0] err_first_addr;
  input wire [31:0] err_last_info;
  input wire [RDD_PADDR_W-1:0] err_last_addr;
  input wire [31:0] err_cnt_rollback;
  input wire [31:0] err_cnt_mismatch;
  input wire [31:0] err_cnt_after;
  input wire [31:0] err_cnt_latent;
  input wire [31:0] err_cnt_wrerr;
  input wire [31:0] err_cnt_victim;
  input wire [31:0] err_cnt_close;
  // Registers of the triple build, unmapped in the dual build
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RDD_APB_DATA_W-1:0] st_vote;
  input wire [31:0] err_cnt_resync;
  input wire err_mask_valid;
  input wire [RDD_CORE_W-1:0] err_mask_core;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ivl_target_recoverable;
  input wire err_uncorr;
  input wire rbk_switch_done;
  output reg [10:0] cfg_ivl_len;
  output reg [7:0] cfg_reserve;
  output reg [15:0] cfg_idle_close;
  output reg [7:0] cfg_esc_count;
  output reg [31:0] cfg_esc_window;
  output wire [3:0] cfg_irq_en;
  output reg cfg_split_en;
  output wire [RDD_XLEN-1:0] cfg_split_pc;
  output reg stc_mode_req;
  output reg stc_switch_irq;
  output reg lock;
  output reg st_request;
  output wire [3:0] fault_clear;

  // Write targets
  localparam WR_CTRL = 0;
  localparam WR_IVL_LEN = 1;
  localparam WR_RESERVE = 2;
  localparam WR_IDLE_CLOSE = 3;
  localparam WR_ESC_COUNT = 4;
  localparam WR_ESC_WINDOW = 5;
  localparam WR_IRQ_EN = 6;
  localparam WR_FAULT = 7;
  localparam WR_SPLIT_CFG = 8;
  localparam WR_SPLIT_PC_LO = 9;
  localparam WR_SPLIT_PC_HI = 10;
  localparam WR_MODE = 11;
  localparam WR_TARGETS = 12;

  localparam IRQ_EN_W = RDD_FAULT_BITS;
  localparam [IRQ_EN_W-1:0] IRQ_EN_RESET = 5'h0F;
  localparam ADDR_HI_W = RDD_PADDR_W - 32;

  reg rdd_stc_run_q;
  reg [RDD_APB_DATA_W-1:0] rdd_stc_rdata_q;
  reg rdd_stc_err_q;
  reg [WR_TARGETS-1:0] rdd_stc_wsel_q;

  reg [RDD_APB_DATA_W-1:0] rdd_stc_rdata_d;
  reg rdd_stc_err_d;
  reg [WR_TARGETS-1:0] rdd_stc_wsel_d;

  reg [IRQ_EN_W-1:0] rdd_stc_irq_en_q;
  reg [31:0] rdd_stc_split_pc_lo_q;
  reg [31:0] rdd_stc_split_pc_hi_q;
  reg rdd_stc_switch_done_q;
  reg [31:0] rdd_stc_cnt_switch_q;

  // Triple-build read decode, merged at the default of the main decode
  wire rdd_stc_triple_hit;
  wire [RDD_APB_DATA_W-1:0] rdd_stc_triple_rdata;

  generate
    if (RDD_CORES == 3) begin : g_triple
      localparam [1:0] CORE_COUNT = RDD_CORES;

      reg hit;
      reg [RDD_APB_DATA_W-1:0] rdata;

      always @* begin
        hit   = 1'b1;
        rdata = {RDD_APB_DATA_W{1'b0}};
        case (paddr)
          RDD_REG_CNT_RESYNC: rdata = err_cnt_resync;
          RDD_REG_CORES: begin
            rdata[1:0] = CORE_COUNT;
            rdata[8] = err_mask_valid;
            rdata[10:9] = err_mask_valid ? err_mask_core : RDD_CORE_MAIN;
          end
          RDD_REG_ST_VOTE: rdata = st_vote;
          default: hit = 1'b0;
        endcase
      end

      assign rdd_stc_triple_hit   = hit;
      assign rdd_stc_triple_rdata = rdata;
    end else begin : g_dual
      assign rdd_stc_triple_hit   = 1'b0;
      assign rdd_stc_triple_rdata = {RDD_APB_DATA_W{1'b0}};
    end
  endgenerate

  // Port out of reset
  // pready stays low until the first clock edge after reset, so a transfer that straddles the
  // release gets one wait state and is decoded in it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_stc_run_q <= 1'b0;
    end else begin
      rdd_stc_run_q <= 1'b1;
    end
  end

  wire rdd_stc_access = psel & penable & rdd_stc_run_q;
  wire rdd_stc_decode = psel & ~rdd_stc_access;
  wire rdd_stc_full_strobe = (pstrb == 4'hF);

  // Accepted write values
  wire rdd_stc_ivl_len_ok = (pwdata >= RDD_IVL_LEN_MIN) && (pwdata <= RDD_IVL_LEN_MAX);
  wire rdd_stc_reserve_ok = (pwdata <= RDD_RESERVE_MAX);
  wire rdd_stc_idle_close_ok = (pwdata[31:16] == 16'd0) && (pwdata[15:0] != 16'd0);
  wire rdd_stc_esc_count_ok = (pwdata[31:8] == 24'd0) && (pwdata[7:0] != 8'd0);
  wire rdd_stc_esc_window_ok = (pwdata != 32'd0);
  wire rdd_stc_irq_en_ok = (pwdata[31:IRQ_EN_W] == {(32 - IRQ_EN_W) {1'b0}});
  // Split mode exists only in the dual build
  wire rdd_stc_split_cfg_ok = (pwdata[31:1] == 31'd0) & (~pwdata[0] | (RDD_CORES == 2));
  wire rdd_stc_split_ok = (RDD_CORES == 2) & cfg_split_en & ivl_target_recoverable;

  // Address decode
  always @* begin
    rdd_stc_rdata_d = {RDD_APB_DATA_W{1'b0}};
    rdd_stc_err_d   = 1'b0;
    rdd_stc_wsel_d  = {WR_TARGETS{1'b0}};
    case (paddr)
      RDD_REG_ID: begin
        rdd_stc_rdata_d = RDD_ID_VALUE;
        rdd_stc_err_d   = pwrite;
      end
      RDD_REG_CTRL: begin
        rdd_stc_rdata_d[1] = lock;
        rdd_stc_err_d = pwrite & (~rdd_stc_full_strobe | (lock & pwdata[1]) |
                                  (stc_mode_req & pwdata[0]));
        rdd_stc_wsel_d[WR_CTRL] = pwrite;
      end
      RDD_REG_IVL_LEN: begin
        rdd_stc_rdata_d[10:0] = cfg_ivl_len;
        rdd_stc_err_d = pwrite & (~rdd_stc_full_strobe | lock | ~rdd_stc_ivl_len_ok);
        rdd_stc_wsel_d[WR_IVL_LEN] = pwrite;
      end
      RDD_REG_RESERVE: begin
        rdd_stc_rdata_d[7:0] = cfg_reserve;
        rdd_stc_err_d = pwrite & (~rdd_stc_full_strobe | lock | ~rdd_stc_reserve_ok);
        rdd_stc_wsel_d[WR_RESERVE] = pwrite;
      end
      RDD_REG_IDLE_CLOSE: begin
        rdd_stc_rdata_d[15:0] = cfg_idle_close;
        rdd_stc_err_d = pwrite & (~rdd_stc_full_strobe | lock | ~rdd_stc_idle_close_ok);
        rdd_stc_wsel_d[WR_IDLE_CLOSE] = pwrite;
      end
      RDD_REG_ESC_COUNT: begin
        rdd_stc_rdata_d[7:0] = cfg_esc_count;
        rdd_stc_err_d = pwrite & (~rdd_stc_full_strobe | lock | ~rdd_stc_esc_count_ok);
        rdd_stc_wsel_d[WR_ESC_COUNT] = pwrite;
      end
      RDD_REG_ESC_WINDOW: begin
        rdd_stc_rdata_d = cfg_esc_window;
        rdd_stc_err_d = pwrite & (~rdd_stc_full_strobe | lock | ~rdd_stc_esc_window_ok);
        rdd_stc_wsel_d[WR_ESC_WINDOW] = pwrite;
      end
      RDD_REG_IRQ_EN: begin
        rdd_stc_rdata_d[IRQ_EN_W-1:0] = rdd_stc_irq_en_q;
        rdd_stc_err_d = pwrite & (~rdd_stc_full_strobe | lock | ~rdd_stc_irq_en_ok);
        rdd_stc_wsel_d[WR_IRQ_EN] = pwrite;
      end
      RDD_REG_STATUS: begin
        rdd_stc_rdata_d = status;
        rdd_stc_err_d   = pwrite;
      end
      RDD_REG_FAULT: begin
        rdd_stc_rdata_d[3:0] = err_fault_status;
        rdd_stc_rdata_d[RDD_FAULT_SWITCH] = rdd_stc_switch_done_q;
        rdd_stc_err_d = pwrite & ~rdd_stc_full_strobe;
        rdd_stc_wsel_d[WR_FAULT] = pwrite;
      end
      RDD_REG_ST_RESULT: begin
        rdd_stc_rdata_d = st_result;
        rdd_stc_err_d   = pwrite;
      end
      RDD_REG_FIRST_INFO: begin
        rdd_stc_rdata_d = err_first_info;
        rdd_stc_err_d   = pwrite;
      end
      RDD_REG_FIRST_ADDR_LO: begin
        rdd_stc_rdata_d = err_first_addr[31:0];
        rdd_stc_err_d   = pwrite;
      end
      RDD_REG_FIRST_ADDR_HI: begin
        rdd_stc_rdata_d[ADDR_HI_W-1:0] = err_first_addr[RDD_PADDR_W-1:32];
        rdd_stc_err_d = pwrite;
      end
      RDD_REG_LAST_INFO: begin
        rdd_stc_rdata_d = err_last_info;
        rdd_stc_err_d   = pwrite;
      end
      RDD_REG_LAST_ADDR_LO: begin
        rdd_stc_rdata_d = err_last_addr[31:0];
        rdd_stc_err_d   = pwrite;
      end
      RDD_REG_LAST_ADDR_HI: begin
        rdd_stc_rdata_d[ADDR_HI_W-1:0] = err_last_addr[RDD_PADDR_W-1:32];
        rdd_stc_err_d = pwrite;
      end
      RDD_REG_CNT_ROLLBACK: begin
        rdd_stc_rdata_d = err_cnt_rollback;
        rdd_stc_err_d   = pwrite;
      end
      RDD_REG_CNT_MISMATCH: begin
        rdd_stc_rdata_d = err_cnt_mismatch;
        rdd_stc_err_d   = pwrite;
      end
      RDD_REG_CNT_AFTER: begin
        rdd_stc_rdata_d = err_cnt_after;
        rdd_stc_err_d   = pwrite;
      end
      RDD_REG_CNT_LATENT: begin
        rdd_stc_rdata_d = err_cnt_latent;
        rdd_stc_err_d   = pwrite;
      end
      RDD_REG_CNT_WRERR: begin
        rdd_stc_rdata_d = err_cnt_wrerr;
        rdd_stc_err_d   = pwrite;
      end
      RDD_REG_CNT_VICTIM: begin
        rdd_stc_rdata_d = err_cnt_victim;
        rdd_stc_err_d   = pwrite;
      end
      RDD_REG_CNT_CLOSE: begin
        rdd_stc_rdata_d = err_cnt_close;
        rdd_stc_err_d   = pwrite;
      end
      RDD_REG_SPLIT_CFG: begin
        rdd_stc_rdata_d[0] = cfg_split_en;
        rdd_stc_err_d = pwrite & (~rdd_stc_full_strobe | lock | ~rdd_stc_split_cfg_ok);
        rdd_stc_wsel_d[WR_SPLIT_CFG] = pwrite;
      end
      RDD_REG_SPLIT_PC_LO: begin
        rdd_stc_rdata_d = rdd_stc_split_pc_lo_q;
        rdd_stc_err_d = pwrite & (~rdd_stc_full_strobe | lock | pwdata[0]);
        rdd_stc_wsel_d[WR_SPLIT_PC_LO] = pwrite;
      end
      RDD_REG_SPLIT_PC_HI: begin
        rdd_stc_rdata_d = rdd_stc_split_pc_hi_q;
        rdd_stc_err_d = pwrite & (~rdd_stc_full_strobe | lock);
        rdd_stc_wsel_d[WR_SPLIT_PC_HI] = pwrite;
      end
      RDD_REG_MODE: begin
        rdd_stc_rdata_d[0] = stc_mode_req;
        rdd_stc_err_d = pwrite & (~rdd_stc_full_strobe | (pwdata[0] & ~rdd_stc_split_ok));
        rdd_stc_wsel_d[WR_MODE] = pwrite;
      end
      RDD_REG_CNT_SWITCH: begin
        rdd_stc_rdata_d = rdd_stc_cnt_switch_q;
        rdd_stc_err_d   = pwrite;
      end
      default: begin
        rdd_stc_rdata_d = rdd_stc_triple_rdata;
        rdd_stc_err_d   = ~rdd_stc_triple_hit | pwrite;
      end
    endcase
    if (pwrite) begin
      rdd_stc_rdata_d = {RDD_APB_DATA_W{1'b0}};
    end
    if (rdd_stc_err_d) begin
      rdd_stc_wsel_d = {WR_TARGETS{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_stc_rdata_q <= {RDD_APB_DATA_W{1'b0}};
      rdd_stc_err_q   <= 1'b0;
      rdd_stc_wsel_q  <= {WR_TARGETS{1'b0}};
    end else if (rdd_stc_decode) begin
      rdd_stc_rdata_q <= rdd_stc_rdata_d;
      rdd_stc_err_q   <= rdd_stc_err_d;
      rdd_stc_wsel_q  <= rdd_stc_wsel_d;
    end
  end

  // Access phase
  assign pready  = rdd_stc_access;
  assign pslverr = rdd_stc_access & rdd_stc_err_q;
  assign prdata  = (rdd_stc_access & ~pwrite) ? rdd_stc_rdata_q : {RDD_APB_DATA_W{1'b0}};

  wire [WR_TARGETS-1:0] rdd_stc_we = (rdd_stc_access & pwrite) ? rdd_stc_wsel_q : {WR_TARGETS{1'b0}};

  // Configuration and control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_ivl_len <= RDD_IVL_LEN_RESET[10:0];
      cfg_reserve <= RDD_RESERVE_RESET[7:0];
      cfg_idle_close <= RDD_IDLE_CLOSE_RESET[15:0];
      cfg_esc_count <= RDD_ESC_COUNT_RESET[7:0];
      cfg_esc_window <= RDD_ESC_WINDOW_RESET;
      rdd_stc_irq_en_q <= IRQ_EN_RESET;
      cfg_split_en <= 1'b0;
      rdd_stc_split_pc_lo_q <= 32'd0;
      rdd_stc_split_pc_hi_q <= 32'd0;
      stc_mode_req <= RDD_MODE_LOCKSTEP;
      lock <= 1'b0;
      st_request <= 1'b0;
    end else begin
      if (rdd_stc_we[WR_IVL_LEN]) begin
        cfg_ivl_len <= pwdata[10:0];
      end
      if (rdd_stc_we[WR_RESERVE]) begin
        cfg_reserve <= pwdata[7:0];
      end
      if (rdd_stc_we[WR_IDLE_CLOSE]) begin
        cfg_idle_close <= pwdata[15:0];
      end
      if (rdd_stc_we[WR_ESC_COUNT]) begin
        cfg_esc_count <= pwdata[7:0];
      end
      if (rdd_stc_we[WR_ESC_WINDOW]) begin
        cfg_esc_window <= pwdata;
      end
      if (rdd_stc_we[WR_IRQ_EN]) begin
        rdd_stc_irq_en_q <= pwdata[IRQ_EN_W-1:0];
      end
      if (rdd_stc_we[WR_SPLIT_CFG]) begin
        cfg_split_en <= pwdata[0];
      end
      if (rdd_stc_we[WR_SPLIT_PC_LO]) begin
        rdd_stc_split_pc_lo_q <= pwdata;
      end
      if (rdd_stc_we[WR_SPLIT_PC_HI]) begin
        rdd_stc_split_pc_hi_q <= pwdata;
      end
      // An uncorrectable pair accepts the write and keeps its request
      if (rdd_stc_we[WR_MODE] & ~err_uncorr) begin
        stc_mode_req <= pwdata[0];
      end
      if (rdd_stc_we[WR_CTRL] & pwdata[1]) begin
        lock <= 1'b1;
      end
      st_request <= rdd_stc_we[WR_CTRL] & pwdata[0];
    end
  end

  assign cfg_irq_en   = rdd_stc_irq_en_q[3:0];
  assign cfg_split_pc = {rdd_stc_split_pc_hi_q, rdd_stc_split_pc_lo_q};

  // The FAULT clear leaves in the access phase, so the status bits change on the same edge as a
  // configuration register and the read right behind the write already sees them cleared.
  assign fault_clear  = rdd_stc_we[WR_FAULT] ? pwdata[3:0] : 4'd0;

  // Switch done status, its counter and its interrupt
  // The bit follows the rule of the fault status bits in rdd_err: a set on the edge of a clear
  // wins, and the interrupt flop is loaded from the same next value.
  wire rdd_stc_switch_clear = rdd_stc_we[WR_FAULT] & pwdata[RDD_FAULT_SWITCH];
  wire rdd_stc_switch_done_d = (rdd_stc_switch_done_q & ~rdd_stc_switch_clear) | rbk_switch_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdd_stc_switch_done_q <= 1'b0;
      rdd_stc_cnt_switch_q <= 32'd0;
      stc_switch_irq <= 1'b0;
    end else begin
      rdd_stc_switch_done_q <= rdd_stc_switch_done_d;
      if (rbk_switch_done & ~(&rdd_stc_cnt_switch_q)) begin
        rdd_stc_cnt_switch_q <= rdd_stc_cnt_switch_q + 1'b1;
      end
      stc_switch_irq <= rdd_stc_switch_done_d & rdd_stc_irq_en_q[RDD_FAULT_SWITCH];
    end
  end

endmodule
