// Miter of the output hold and comparator with and without mutant m34
module m34_miter (
    clk,
    rst_n,
    flush,
    main_arvalid,
    main_arready,
    main_ar_req,
    main_awvalid,
    main_awready,
    main_aw_req,
    main_wvalid,
    main_wready,
    main_w_req,
    main_rready,
    main_bready,
    main_ret_valid,
    main_halt_ack,
    main_restore_ack,
    main_inv_ready,
    chk_arvalid,
    chk_ar_req,
    chk_awvalid,
    chk_aw_req,
    chk_wvalid,
    chk_w_req,
    chk_rready,
    chk_bready,
    chk_ret_valid,
    chk_halt_ack,
    chk_restore_ack,
    chk_inv_ready,
    stg_cmp_third,
    stc_cmp_inject,
    stc_cmp_inject_core,
    err_mask_valid,
    err_mask_core
);

  `include "rdd_defs.vh"

  localparam AR_REQ_W = RDD_CMP_AR_W - 1;
  localparam AW_REQ_W = RDD_CMP_AW_W - 1;
  localparam W_REQ_W = RDD_CMP_W_W - 1;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire main_arvalid;
  input wire main_arready;
  input wire [AR_REQ_W-1:0] main_ar_req;
  input wire main_awvalid;
  input wire main_awready;
  input wire [AW_REQ_W-1:0] main_aw_req;
  input wire main_wvalid;
  input wire main_wready;
  input wire [W_REQ_W-1:0] main_w_req;
  input wire main_rready;
  input wire main_bready;
  input wire [1:0] main_ret_valid;
  input wire main_halt_ack;
  input wire main_restore_ack;
  input wire main_inv_ready;
  input wire chk_arvalid;
  input wire [AR_REQ_W-1:0] chk_ar_req;
  input wire chk_awvalid;
  input wire [AW_REQ_W-1:0] chk_aw_req;
  input wire chk_wvalid;
  input wire [W_REQ_W-1:0] chk_w_req;
  input wire chk_rready;
  input wire chk_bready;
  input wire [1:0] chk_ret_valid;
  input wire chk_halt_ack;
  input wire chk_restore_ack;
  input wire chk_inv_ready;
  input wire [RDD_CMP_W-1:0] stg_cmp_third;
  input wire [RDD_CMP_GROUPS-1:0] stc_cmp_inject;
  input wire [RDD_CORE_W-1:0] stc_cmp_inject_core;
  input wire err_mask_valid;
  input wire [RDD_CORE_W-1:0] err_mask_core;

  wire orig_rst_n;
  wire [RDD_CMP_W-1:0] orig_stg_cmp_main_h2;
  wire [RDD_CMP_W-1:0] orig_stg_cmp_chk;
  wire orig_ar_out_valid;
  wire [AR_REQ_W-1:0] orig_ar_out_req;
  wire orig_aw_out_valid;
  wire [AW_REQ_W-1:0] orig_aw_out_req;
  wire orig_w_out_valid;
  wire [W_REQ_W-1:0] orig_w_out_req;
  wire [2:0] orig_ar_hold_cnt;
  wire [2:0] orig_aw_hold_cnt;
  wire [2:0] orig_w_hold_cnt;
  wire [RDD_CMP_GROUPS-1:0] orig_cmp_mismatch_q;
  wire [RDD_CMP_GROUPS-1:0] orig_cmp_main_out_q;
  wire [1:0] orig_cmp_vote_q;
  wire [RDD_CORE_W-1:0] orig_cmp_vote_core_q;

  wire mut_rst_n;
  wire [RDD_CMP_W-1:0] mut_stg_cmp_main_h2;
  wire [RDD_CMP_W-1:0] mut_stg_cmp_chk;
  wire mut_ar_out_valid;
  wire [AR_REQ_W-1:0] mut_ar_out_req;
  wire mut_aw_out_valid;
  wire [AW_REQ_W-1:0] mut_aw_out_req;
  wire mut_w_out_valid;
  wire [W_REQ_W-1:0] mut_w_out_req;
  wire [2:0] mut_ar_hold_cnt;
  wire [2:0] mut_aw_hold_cnt;
  wire [2:0] mut_w_hold_cnt;
  wire [RDD_CMP_GROUPS-1:0] mut_cmp_mismatch_q;
  wire [RDD_CMP_GROUPS-1:0] mut_cmp_main_out_q;
  wire [1:0] mut_cmp_vote_q;
  wire [RDD_CORE_W-1:0] mut_cmp_vote_core_q;

  // Unit reset stage of rdd_stg, so the hold pipeline leaves reset with the comparator
  rdd_rst_stage u_orig_rst_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(orig_rst_n)
  );

  rdd_rst_stage u_mut_rst_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(mut_rst_n)
  );

  rdd_stg_hold u_orig_hold (
      .clk(clk),
      .rst_n(orig_rst_n),
      .flush(flush),
      .main_arvalid(main_arvalid),
      .main_arready(main_arready),
      .main_ar_req(main_ar_req),
      .main_awvalid(main_awvalid),
      .main_awready(main_awready),
      .main_aw_req(main_aw_req),
      .main_wvalid(main_wvalid),
      .main_wready(main_wready),
      .main_w_req(main_w_req),
      .main_rready(main_rready),
      .main_bready(main_bready),
      .main_ret_valid(main_ret_valid),
      .main_halt_ack(main_halt_ack),
      .main_restore_ack(main_restore_ack),
      .main_inv_ready(main_inv_ready),
      .chk_arvalid(chk_arvalid),
      .chk_ar_req(chk_ar_req),
      .chk_awvalid(chk_awvalid),
      .chk_aw_req(chk_aw_req),
      .chk_wvalid(chk_wvalid),
      .chk_w_req(chk_w_req),
      .chk_rready(chk_rready),
      .chk_bready(chk_bready),
      .chk_ret_valid(chk_ret_valid),
      .chk_halt_ack(chk_halt_ack),
      .chk_restore_ack(chk_restore_ack),
      .chk_inv_ready(chk_inv_ready),
      .cmp_main_out_q(orig_cmp_main_out_q),
      .stg_cmp_main_h2(orig_stg_cmp_main_h2),
      .stg_cmp_chk(orig_stg_cmp_chk),
      .ar_out_valid(orig_ar_out_valid),
      .ar_out_req(orig_ar_out_req),
      .aw_out_valid(orig_aw_out_valid),
      .aw_out_req(orig_aw_out_req),
      .w_out_valid(orig_w_out_valid),
      .w_out_req(orig_w_out_req),
      .ar_hold_cnt(orig_ar_hold_cnt),
      .aw_hold_cnt(orig_aw_hold_cnt),
      .w_hold_cnt(orig_w_hold_cnt)
  );

  rdd_cmp u_orig_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .stg_cmp_main_h2(orig_stg_cmp_main_h2),
      .stg_cmp_chk(orig_stg_cmp_chk),
      .stg_cmp_third(stg_cmp_third),
      .stc_cmp_inject(stc_cmp_inject),
      .stc_cmp_inject_core(stc_cmp_inject_core),
      .err_vote_mask_valid(err_mask_valid),
      .err_mask_core(err_mask_core),
      .rbk_split_q(1'b0),
      .cmp_mismatch_q(orig_cmp_mismatch_q),
      .cmp_main_out_q(orig_cmp_main_out_q),
      .cmp_vote_q(orig_cmp_vote_q),
      .cmp_vote_core_q(orig_cmp_vote_core_q)
  );

  rdd_stg_hold_m34 u_mut_hold (
      .clk(clk),
      .rst_n(mut_rst_n),
      .flush(flush),
      .main_arvalid(main_arvalid),
      .main_arready(main_arready),
      .main_ar_req(main_ar_req),
      .main_awvalid(main_awvalid),
      .main_awready(main_awready),
      .main_aw_req(main_aw_req),
      .main_wvalid(main_wvalid),
      .main_wready(main_wready),
      .main_w_req(main_w_req),
      .main_rready(main_rready),
      .main_bready(main_bready),
      .main_ret_valid(main_ret_valid),
      .main_halt_ack(main_halt_ack),
      .main_restore_ack(main_restore_ack),
      .main_inv_ready(main_inv_ready),
      .chk_arvalid(chk_arvalid),
      .chk_ar_req(chk_ar_req),
      .chk_awvalid(chk_awvalid),
      .chk_aw_req(chk_aw_req),
      .chk_wvalid(chk_wvalid),
      .chk_w_req(chk_w_req),
      .chk_rready(chk_rready),
      .chk_bready(chk_bready),
      .chk_ret_valid(chk_ret_valid),
      .chk_halt_ack(chk_halt_ack),
      .chk_restore_ack(chk_restore_ack),
      .chk_inv_ready(chk_inv_ready),
      .cmp_main_out_q(mut_cmp_main_out_q),
      .stg_cmp_main_h2(mut_stg_cmp_main_h2),
      .stg_cmp_chk(mut_stg_cmp_chk),
      .ar_out_valid(mut_ar_out_valid),
      .ar_out_req(mut_ar_out_req),
      .aw_out_valid(mut_aw_out_valid),
      .aw_out_req(mut_aw_out_req),
      .w_out_valid(mut_w_out_valid),
      .w_out_req(mut_w_out_req),
      .ar_hold_cnt(mut_ar_hold_cnt),
      .aw_hold_cnt(mut_aw_hold_cnt),
      .w_hold_cnt(mut_w_hold_cnt)
  );

  rdd_cmp u_mut_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .stg_cmp_main_h2(mut_stg_cmp_main_h2),
      .stg_cmp_chk(mut_stg_cmp_chk),
      .stg_cmp_third(stg_cmp_third),
      .stc_cmp_inject(stc_cmp_inject),
      .stc_cmp_inject_core(stc_cmp_inject_core),
      .err_vote_mask_valid(err_mask_valid),
      .err_mask_core(err_mask_core),
      .rbk_split_q(1'b0),
      .cmp_mismatch_q(mut_cmp_mismatch_q),
      .cmp_main_out_q(mut_cmp_main_out_q),
      .cmp_vote_q(mut_cmp_vote_q),
      .cmp_vote_core_q(mut_cmp_vote_core_q)
  );

  // Reset in the first cycle, free after it
  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  always @(*) begin
    if (first) assume (!rst_n);
  end

  // Every output read outside the pair, request words while their valid is high. The held
  // main vector is left out because the mutant does change it right after reset, in cycles
  // where the comparator still loads its checker copies from it.
  always @(*) begin
    assert (orig_cmp_mismatch_q == mut_cmp_mismatch_q);
    assert (orig_cmp_main_out_q == mut_cmp_main_out_q);
    assert (orig_cmp_vote_q == mut_cmp_vote_q);
    assert (orig_cmp_vote_core_q == mut_cmp_vote_core_q);
    assert (orig_ar_out_valid == mut_ar_out_valid);
    assert (orig_aw_out_valid == mut_aw_out_valid);
    assert (orig_w_out_valid == mut_w_out_valid);
    assert (orig_ar_hold_cnt == mut_ar_hold_cnt);
    assert (orig_aw_hold_cnt == mut_aw_hold_cnt);
    assert (orig_w_hold_cnt == mut_w_hold_cnt);
    if (orig_ar_out_valid) assert (orig_ar_out_req == mut_ar_out_req);
    if (orig_aw_out_valid) assert (orig_aw_out_req == mut_aw_out_req);
    if (orig_w_out_valid) assert (orig_w_out_req == mut_w_out_req);
  end

endmodule
