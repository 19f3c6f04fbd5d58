// Compare vectors of the cores and the hold pipeline of main core requests.
// The main vector is registered twice to meet the checker's vector of the
// same transfer, and every accepted main request rides along to stage 4,
// where the compare result of its checker copy is known. Requests whose
// cycle left the main core out of the majority are dropped there, the others
// move on to the issue queues. With a third core the vote waits one more
// cycle, so the main vector is held three cycles, the checker's one, and the
// release moves to stage 5.
module rdd_stg_hold (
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
    cmp_main_out_q,
    stg_cmp_main_h2,
    stg_cmp_chk,
    ar_out_valid,
    ar_out_req,
    aw_out_valid,
    aw_out_req,
    w_out_valid,
    w_out_req,
    ar_hold_cnt,
    aw_hold_cnt,
    w_hold_cnt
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
  input wire [RDD_CMP_GROUPS-1:0] cmp_main_out_q;
  output wire [RDD_CMP_W-1:0] stg_cmp_main_h2;
  output wire [RDD_CMP_W-1:0] stg_cmp_chk;
  output wire ar_out_valid;
  output wire [AR_REQ_W-1:0] ar_out_req;
  output wire aw_out_valid;
  output wire [AW_REQ_W-1:0] aw_out_req;
  output wire w_out_valid;
  output wire [W_REQ_W-1:0] w_out_req;
  output wire [2:0] ar_hold_cnt;
  output wire [2:0] aw_hold_cnt;
  output wire [2:0] w_hold_cnt;

  // Compare vectors, valid in the lowest bit of each group
  wire [RDD_CMP_W-1:0] main_vec = {
    main_inv_ready,
    main_halt_ack,
    main_restore_ack,
    main_ret_valid,
    main_rready,
    main_bready,
    main_wvalid ? {main_w_req, 1'b1} : {RDD_CMP_W_W{1'b0}},
    main_awvalid ? {main_aw_req, 1'b1} : {RDD_CMP_AW_W{1'b0}},
    main_arvalid ? {main_ar_req, 1'b1} : {RDD_CMP_AR_W{1'b0}}
  };

  wire [RDD_CMP_W-1:0] chk_vec = {
    chk_inv_ready,
    chk_halt_ack,
    chk_restore_ack,
    chk_ret_valid,
    chk_rready,
    chk_bready,
    chk_wvalid ? {chk_w_req, 1'b1} : {RDD_CMP_W_W{1'b0}},
    chk_awvalid ? {chk_aw_req, 1'b1} : {RDD_CMP_AW_W{1'b0}},
    chk_arvalid ? {chk_ar_req, 1'b1} : {RDD_CMP_AR_W{1'b0}}
  };

  reg [RDD_CMP_W-1:0] vec_h1;
  reg [RDD_CMP_W-1:0] vec_h2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_h1 <= {RDD_CMP_W{1'b0}};
      vec_h2 <= {RDD_CMP_W{1'b0}};
    end else begin
      vec_h1 <= main_vec;
      vec_h2 <= vec_h1;
    end
  end

  // Accepted requests up to the release stage
  localparam RELEASE = (RDD_CORES == 3) ? 5 : 4;

  reg [RELEASE:1] ar_acc_h;
  reg [RELEASE:1] aw_acc_h;
  reg [RELEASE:1] w_acc_h;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_acc_h <= {RELEASE{1'b0}};
      aw_acc_h <= {RELEASE{1'b0}};
      w_acc_h  <= {RELEASE{1'b0}};
    end else if (flush) begin
      ar_acc_h <= {RELEASE{1'b0}};
      aw_acc_h <= {RELEASE{1'b0}};
      w_acc_h  <= {RELEASE{1'b0}};
    end else begin
      ar_acc_h <= {ar_acc_h[RELEASE-1:1], main_arvalid & main_arready};
      aw_acc_h <= {aw_acc_h[RELEASE-1:1], main_awvalid & main_awready};
      w_acc_h  <= {w_acc_h[RELEASE-1:1], main_wvalid & main_wready};
    end
  end

  // Request words after the compare vector registers
  generate
    if (RDD_CORES == 3) begin : g_vote3
      reg [RDD_CMP_W-1:0] vec_h3;
      reg [RDD_CMP_W-1:0] chk_h1;
      reg [ AR_REQ_W-1:0] ar_h4;
      reg [ AR_REQ_W-1:0] ar_h5;
      reg [ AW_REQ_W-1:0] aw_h4;
      reg [ AW_REQ_W-1:0] aw_h5;
      reg [  W_REQ_W-1:0] w_h4;
      reg [  W_REQ_W-1:0] w_h5;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          vec_h3 <= {RDD_CMP_W{1'b0}};
          chk_h1 <= {RDD_CMP_W{1'b0}};
        end else begin
          vec_h3 <= vec_h2;
          chk_h1 <= chk_vec;
        end
      end

      always @(posedge clk) begin
        ar_h4 <= vec_h3[RDD_CMP_AR_LSB+1+:AR_REQ_W];
        ar_h5 <= ar_h4;
        aw_h4 <= vec_h3[RDD_CMP_AW_LSB+1+:AW_REQ_W];
        aw_h5 <= aw_h4;
        w_h4  <= vec_h3[RDD_CMP_W_LSB+1+:W_REQ_W];
        w_h5  <= w_h4;
      end

      assign stg_cmp_main_h2 = vec_h3;
      assign stg_cmp_chk = chk_h1;
      assign ar_out_req = ar_h5;
      assign aw_out_req = aw_h5;
      assign w_out_req = w_h5;
      assign ar_hold_cnt = {2'b00, ar_acc_h[1]} + {2'b00, ar_acc_h[2]} + {2'b00, ar_acc_h[3]}
                           + {2'b00, ar_acc_h[4]} + {2'b00, ar_acc_h[5]};
      assign aw_hold_cnt = {2'b00, aw_acc_h[1]} + {2'b00, aw_acc_h[2]} + {2'b00, aw_acc_h[3]}
                           + {2'b00, aw_acc_h[4]} + {2'b00, aw_acc_h[5]};
      assign w_hold_cnt = {2'b00, w_acc_h[1]} + {2'b00, w_acc_h[2]} + {2'b00, w_acc_h[3]}
                          + {2'b00, w_acc_h[4]} + {2'b00, w_acc_h[5]};
    end else begin : g_vote2
      reg [AR_REQ_W-1:0] ar_h3;
      reg [AR_REQ_W-1:0] ar_h4;
      reg [AW_REQ_W-1:0] aw_h3;
      reg [AW_REQ_W-1:0] aw_h4;
      reg [ W_REQ_W-1:0] w_h3;
      reg [ W_REQ_W-1:0] w_h4;

      always @(posedge clk) begin
        ar_h3 <= vec_h2[RDD_CMP_AR_LSB+1+:AR_REQ_W];
        ar_h4 <= ar_h3;
        aw_h3 <= vec_h2[RDD_CMP_AW_LSB+1+:AW_REQ_W];
        aw_h4 <= aw_h3;
        w_h3  <= vec_h2[RDD_CMP_W_LSB+1+:W_REQ_W];
        w_h4  <= w_h3;
      end

      assign stg_cmp_main_h2 = vec_h2;
      assign stg_cmp_chk = chk_vec;
      assign ar_out_req = ar_h4;
      assign aw_out_req = aw_h4;
      assign w_out_req = w_h4;
      assign ar_hold_cnt = {2'b00, ar_acc_h[1]} + {2'b00, ar_acc_h[2]} + {2'b00, ar_acc_h[3]}
                           + {2'b00, ar_acc_h[4]};
      assign aw_hold_cnt = {2'b00, aw_acc_h[1]} + {2'b00, aw_acc_h[2]} + {2'b00, aw_acc_h[3]}
                           + {2'b00, aw_acc_h[4]};
      assign w_hold_cnt = {2'b00, w_acc_h[1]} + {2'b00, w_acc_h[2]} + {2'b00, w_acc_h[3]}
                          + {2'b00, w_acc_h[4]};
    end
  endgenerate

  // Release stage
  wire clean = ~|cmp_main_out_q;

  assign ar_out_valid = ar_acc_h[RELEASE] & clean & !flush;
  assign aw_out_valid = aw_acc_h[RELEASE] & clean & !flush;
  assign w_out_valid  = w_acc_h[RELEASE] & clean & !flush;

endmodule
