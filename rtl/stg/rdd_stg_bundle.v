// Registered input bundle of both cores. Every core-side input is computed
// once into the bundle register, which the main core sees directly, and the
// checker sees the same word through two more registers. Response and
// invalidation registers hold their beat until the main core takes it, and
// the checker takes the same beat two cycles later. A third core sees the
// bundle through one more register, three cycles after the main core. In
// split mode the checker's word is formed from its own state in a register
// beside the main one, and a mux after the delay line selects it.
module rdd_stg_bundle (
    clk,
    rst_n,
    ret_ready_d,
    arready_d,
    awready_d,
    wready_d,
    resp_flush,
    r_head,
    r_empty,
    r_pop,
    b_head,
    b_empty,
    b_pop,
    inv_head,
    inv_empty,
    inv_pop,
    irq_d,
    st_drained_d,
    halt_d,
    dc_inv_d,
    rst_we_d,
    rst_class_d,
    rst_index_d,
    rst_value_d,
    resume_d,
    resume_pc_d,
    resume_excl_d,
    split,
    inv_block,
    chk_ret_ready_d,
    chk_arready_d,
    chk_awready_d,
    chk_wready_d,
    chk_r_head,
    chk_r_empty,
    chk_r_pop,
    chk_b_head,
    chk_b_empty,
    chk_b_pop,
    chk_inv_head,
    chk_inv_empty,
    chk_inv_pop,
    chk_irq_d,
    chk_st_drained_d,
    chk_resume_pc_d,
    chk_rready,
    chk_bready,
    chk_inv_ready,
    main_rready,
    main_bready,
    main_inv_ready,
    main_ret_ready,
    main_awready,
    main_wready,
    main_arready,
    main_bvalid,
    main_bid,
    main_bresp,
    main_rvalid,
    main_rid,
    main_rdata,
    main_rresp,
    main_rlast,
    main_inv_valid,
    main_inv_addr,
    main_irq,
    main_st_drained,
    main_halt,
    main_dc_inv,
    main_rst_we,
    main_rst_class,
    main_rst_index,
    main_rst_value,
    main_resume,
    main_resume_pc,
    main_resume_excl,
`ifdef RDD_TRIPLE
    third_ret_ready,
    third_awready,
    third_wready,
    third_arready,
    third_bvalid,
    third_bid,
    third_bresp,
    third_rvalid,
    third_rid,
    third_rdata,
    third_rresp,
    third_rlast,
    third_inv_valid,
    third_inv_addr,
    third_irq,
    third_st_drained,
    third_halt,
    third_dc_inv,
    third_rst_we,
    third_rst_class,
    third_rst_index,
    third_rst_value,
    third_resume,
    third_resume_pc,
    third_resume_excl,
`endif
    chk_ret_ready,
    chk_awready,
    chk_wready,
    chk_arready,
    chk_bvalid,
    chk_bid,
    chk_bresp,
    chk_rvalid,
    chk_rid,
    chk_rdata,
    chk_rresp,
    chk_rlast,
    chk_inv_valid,
    chk_inv_addr,
    chk_irq,
    chk_st_drained,
    chk_halt,
    chk_dc_inv,
    chk_rst_we,
    chk_rst_class,
    chk_rst_index,
    chk_rst_value,
    chk_resume,
    chk_resume_pc,
    chk_resume_excl
);

  `include "rdd_defs.vh"

  localparam R_W = RDD_CORE_ID_W + RDD_AXI_DATA_W + 3;
  localparam B_W = RDD_CORE_ID_W + 2;

  input wire clk;
  input wire rst_n;
  input wire ret_ready_d;
  input wire arready_d;
  input wire awready_d;
  input wire wready_d;
  input wire resp_flush;
  input wire [R_W-1:0] r_head;
  input wire r_empty;
  output wire r_pop;
  input wire [B_W-1:0] b_head;
  input wire b_empty;
  output wire b_pop;
  input wire [RDD_LINE_W-1:0] inv_head;
  input wire inv_empty;
  output wire inv_pop;
  input wire [RDD_IRQ_W-1:0] irq_d;
  input wire st_drained_d;
  input wire halt_d;
  input wire dc_inv_d;
  input wire [1:0] rst_we_d;
  input wire [3:0] rst_class_d;
  input wire [9:0] rst_index_d;
  input wire [2*RDD_XLEN-1:0] rst_value_d;
  input wire resume_d;
  input wire [RDD_XLEN-1:0] resume_pc_d;
  input wire resume_excl_d;
  input wire split;
  input wire inv_block;
  input wire chk_ret_ready_d;
  input wire chk_arready_d;
  input wire chk_awready_d;
  input wire chk_wready_d;
  input wire [R_W-1:0] chk_r_head;
  input wire chk_r_empty;
  output wire chk_r_pop;
  input wire [B_W-1:0] chk_b_head;
  input wire chk_b_empty;
  output wire chk_b_pop;
  input wire [RDD_LINE_W-1:0] chk_inv_head;
  input wire chk_inv_empty;
  output wire chk_inv_pop;
  input wire [RDD_IRQ_W-1:0] chk_irq_d;
  input wire chk_st_drained_d;
  input wire [RDD_XLEN-1:0] chk_resume_pc_d;
  input wire chk_rready;
  input wire chk_bready;
  input wire chk_inv_ready;
  input wire main_rready;
  input wire main_bready;
  input wire main_inv_ready;
  output wire main_ret_ready;
  output wire main_awready;
  output wire main_wready;
  output wire main_arready;
  output wire main_bvalid;
  output wire [RDD_CORE_ID_W-1:0] main_bid;
  output wire [1:0] main_bresp;
  output wire main_rvalid;
  output wire [RDD_CORE_ID_W-1:0] main_rid;
  output wire [RDD_AXI_DATA_W-1:0] main_rdata;
  output wire [1:0] main_rresp;
  output wire main_rlast;
  output wire main_inv_valid;
  output wire [RDD_LINE_W-1:0] main_inv_addr;
  output wire [RDD_IRQ_W-1:0] main_irq;
  output wire main_st_drained;
  output wire main_halt;
  output wire main_dc_inv;
  output wire [1:0] main_rst_we;
  output wire [3:0] main_rst_class;
  output wire [9:0] main_rst_index;
  output wire [2*RDD_XLEN-1:0] main_rst_value;
  output wire main_resume;
  output wire [RDD_XLEN-1:0] main_resume_pc;
  output wire main_resume_excl;
  output wire chk_ret_ready;
  output wire chk_awready;
  output wire chk_wready;
  output wire chk_arready;
  output wire chk_bvalid;
  output wire [RDD_CORE_ID_W-1:0] chk_bid;
  output wire [1:0] chk_bresp;
  output wire chk_rvalid;
  output wire [RDD_CORE_ID_W-1:0] chk_rid;
  output wire [RDD_AXI_DATA_W-1:0] chk_rdata;
  output wire [1:0] chk_rresp;
  output wire chk_rlast;
  output wire chk_inv_valid;
  output wire [RDD_LINE_W-1:0] chk_inv_addr;
  output wire [RDD_IRQ_W-1:0] chk_irq;
  output wire chk_st_drained;
  output wire chk_halt;
  output wire chk_dc_inv;
  output wire [1:0] chk_rst_we;
  output wire [3:0] chk_rst_class;
  output wire [9:0] chk_rst_index;
  output wire [2*RDD_XLEN-1:0] chk_rst_value;
  output wire chk_resume;
  output wire [RDD_XLEN-1:0] chk_resume_pc;
  output wire chk_resume_excl;
`ifdef RDD_TRIPLE
  output wire third_ret_ready;
  output wire third_awready;
  output wire third_wready;
  output wire third_arready;
  output wire third_bvalid;
  output wire [RDD_CORE_ID_W-1:0] third_bid;
  output wire [1:0] third_bresp;
  output wire third_rvalid;
  output wire [RDD_CORE_ID_W-1:0] third_rid;
  output wire [RDD_AXI_DATA_W-1:0] third_rdata;
  output wire [1:0] third_rresp;
  output wire third_rlast;
  output wire third_inv_valid;
  output wire [RDD_LINE_W-1:0] third_inv_addr;
  output wire [RDD_IRQ_W-1:0] third_irq;
  output wire third_st_drained;
  output wire third_halt;
  output wire third_dc_inv;
  output wire [1:0] third_rst_we;
  output wire [3:0] third_rst_class;
  output wire [9:0] third_rst_index;
  output wire [2*RDD_XLEN-1:0] third_rst_value;
  output wire third_resume;
  output wire [RDD_XLEN-1:0] third_resume_pc;
  output wire third_resume_excl;
`endif

  // Restore fields below halt: dc_inv, rst_we, class, index, value, resume, pc, excl
  localparam BELOW_HALT_W = 1 + 2 + 4 + 10 + 2 * RDD_XLEN + 1 + RDD_XLEN + 1;
  localparam BUNDLE_W = 4 + (1 + B_W) + (1 + R_W) + (1 + RDD_LINE_W) + RDD_IRQ_W + 1 + 1
                        + BELOW_HALT_W;
  localparam [BUNDLE_W-1:0] BUNDLE_RESET = {{(BUNDLE_W - 1) {1'b0}}, 1'b1} << BELOW_HALT_W;

  reg [BUNDLE_W-1:0] bundle_q;
  reg [BUNDLE_W-1:0] delay1_q;
  reg [BUNDLE_W-1:0] delay2_q;

  // Response registers toward the main core
  wire r_take = !main_rvalid | main_rready;
  wire b_take = !main_bvalid | main_bready;
  wire inv_take = !main_inv_valid | main_inv_ready;

  assign r_pop   = !resp_flush & r_take & !r_empty;
  assign b_pop   = !resp_flush & b_take & !b_empty;
  assign inv_pop = !inv_block & inv_take & !inv_empty;

  wire [R_W:0] r_cur = {main_rvalid, main_rid, main_rdata, main_rresp, main_rlast};
  wire [B_W:0] b_cur = {main_bvalid, main_bid, main_bresp};
  wire [RDD_LINE_W:0] inv_cur = {main_inv_valid, main_inv_addr};

  wire [R_W:0] r_d = resp_flush ? {(R_W + 1) {1'b0}} :
                     !r_take ? r_cur :
                     r_empty ? {(R_W + 1) {1'b0}} : {1'b1, r_head};
  wire [B_W:0] b_d = resp_flush ? {(B_W + 1) {1'b0}} :
                     !b_take ? b_cur :
                     b_empty ? {(B_W + 1) {1'b0}} : {1'b1, b_head};
  wire [RDD_LINE_W:0] inv_d = inv_block ? {(RDD_LINE_W + 1) {1'b0}} :
                              !inv_take ? inv_cur :
                              inv_empty ? {(RDD_LINE_W + 1) {1'b0}} : {1'b1, inv_head};

  wire [BUNDLE_W-1:0] bundle_d = {
    ret_ready_d,
    awready_d,
    wready_d,
    arready_d,
    b_d,
    r_d,
    inv_d,
    irq_d,
    st_drained_d,
    halt_d,
    dc_inv_d,
    rst_we_d,
    rst_class_d,
    rst_index_d,
    rst_value_d,
    resume_d,
    resume_pc_d,
    resume_excl_d
  };

  // Checker's own word of split mode, with the same restore fields except
  // the resume PC and a resume_excl of 0
  reg [BUNDLE_W-1:0] chk_bundle_q;

  wire [B_W:0] chk_b_cur;
  wire [R_W:0] chk_r_cur;
  wire [RDD_LINE_W:0] chk_inv_cur;
  // Only the response and invalidation registers are read back
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] own_readies;
  wire [RDD_IRQ_W+2+BELOW_HALT_W-1:0] own_rest;
  /* verilator lint_on UNUSEDSIGNAL */

  assign {own_readies, chk_b_cur, chk_r_cur, chk_inv_cur, own_rest} = chk_bundle_q;

  wire own_rvalid = chk_r_cur[R_W];
  wire own_bvalid = chk_b_cur[B_W];
  wire own_inv_valid = chk_inv_cur[RDD_LINE_W];
  wire chk_r_take = !own_rvalid | chk_rready;
  wire chk_b_take = !own_bvalid | chk_bready;
  wire chk_inv_take = !own_inv_valid | chk_inv_ready;

  assign chk_r_pop   = !resp_flush & chk_r_take & !chk_r_empty;
  assign chk_b_pop   = !resp_flush & chk_b_take & !chk_b_empty;
  assign chk_inv_pop = !inv_block & chk_inv_take & !chk_inv_empty;

  wire [R_W:0] chk_r_d = resp_flush ? {(R_W + 1) {1'b0}} :
                         !chk_r_take ? chk_r_cur :
                         chk_r_empty ? {(R_W + 1) {1'b0}} : {1'b1, chk_r_head};
  wire [B_W:0] chk_b_d = resp_flush ? {(B_W + 1) {1'b0}} :
                         !chk_b_take ? chk_b_cur :
                         chk_b_empty ? {(B_W + 1) {1'b0}} : {1'b1, chk_b_head};
  wire [RDD_LINE_W:0] chk_inv_d = inv_block ? {(RDD_LINE_W + 1) {1'b0}} :
                                  !chk_inv_take ? chk_inv_cur :
                                  chk_inv_empty ? {(RDD_LINE_W + 1) {1'b0}} :
                                  {1'b1, chk_inv_head};

  wire [BUNDLE_W-1:0] chk_bundle_d = {
    chk_ret_ready_d,
    chk_awready_d,
    chk_wready_d,
    chk_arready_d,
    chk_b_d,
    chk_r_d,
    chk_inv_d,
    chk_irq_d,
    chk_st_drained_d,
    halt_d,
    dc_inv_d,
    rst_we_d,
    rst_class_d,
    rst_index_d,
    rst_value_d,
    resume_d,
    chk_resume_pc_d,
    1'b0
  };

  // Bundle and checker delay line
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bundle_q <= BUNDLE_RESET;
      chk_bundle_q <= BUNDLE_RESET;
      delay1_q <= BUNDLE_RESET;
      delay2_q <= BUNDLE_RESET;
    end else begin
      bundle_q <= bundle_d;
      chk_bundle_q <= chk_bundle_d;
      delay1_q <= bundle_q;
      delay2_q <= delay1_q;
    end
  end

  wire [BUNDLE_W-1:0] chk_word = split ? chk_bundle_q : delay2_q;

  assign {
    main_ret_ready,
    main_awready,
    main_wready,
    main_arready,
    main_bvalid,
    main_bid,
    main_bresp,
    main_rvalid,
    main_rid,
    main_rdata,
    main_rresp,
    main_rlast,
    main_inv_valid,
    main_inv_addr,
    main_irq,
    main_st_drained,
    main_halt,
    main_dc_inv,
    main_rst_we,
    main_rst_class,
    main_rst_index,
    main_rst_value,
    main_resume,
    main_resume_pc,
    main_resume_excl
  } = bundle_q;

  assign {
    chk_ret_ready,
    chk_awready,
    chk_wready,
    chk_arready,
    chk_bvalid,
    chk_bid,
    chk_bresp,
    chk_rvalid,
    chk_rid,
    chk_rdata,
    chk_rresp,
    chk_rlast,
    chk_inv_valid,
    chk_inv_addr,
    chk_irq,
    chk_st_drained,
    chk_halt,
    chk_dc_inv,
    chk_rst_we,
    chk_rst_class,
    chk_rst_index,
    chk_rst_value,
    chk_resume,
    chk_resume_pc,
    chk_resume_excl
  } = chk_word;

  // Third core tap
  generate
    if (RDD_CORES == 3) begin : g_third
      reg [BUNDLE_W-1:0] delay3_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          delay3_q <= BUNDLE_RESET;
        end else begin
          delay3_q <= delay2_q;
        end
      end

`ifdef RDD_TRIPLE
      assign {
        third_ret_ready,
        third_awready,
        third_wready,
        third_arready,
        third_bvalid,
        third_bid,
        third_bresp,
        third_rvalid,
        third_rid,
        third_rdata,
        third_rresp,
        third_rlast,
        third_inv_valid,
        third_inv_addr,
        third_irq,
        third_st_drained,
        third_halt,
        third_dc_inv,
        third_rst_we,
        third_rst_class,
        third_rst_index,
        third_rst_value,
        third_resume,
        third_resume_pc,
        third_resume_excl
      } = delay3_q;
`endif
    end
  endgenerate

endmodule
