// APB4 host
module rdd_tb_apb
  import rdd_tb_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    output logic                      psel,
    output logic                      penable,
    output logic                      pwrite,
    output logic [RDD_APB_ADDR_W-1:0] paddr,
    output logic [RDD_APB_DATA_W-1:0] pwdata,
    output logic [               3:0] pstrb,
    output logic [               2:0] pprot,
    input  logic [RDD_APB_DATA_W-1:0] prdata,
    input  logic                      pready,
    input  logic                      pslverr
);

  int unsigned timeout = 64;
  int unsigned errors = 0;

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  task automatic access (input bit write, input logic [RDD_APB_ADDR_W-1:0] addr,
                         input logic [RDD_APB_DATA_W-1:0] wdata, input logic [3:0] strb,
                         output logic [RDD_APB_DATA_W-1:0] rdata, output bit error);
    int unsigned waited;
    @(posedge clk);
    psel <= 1;
    penable <= 0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= write ? wdata : '0;
    pstrb <= write ? strb : 4'b0000;
    pprot <= 3'b000;
    @(posedge clk);
    penable <= 1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!pready && waited < timeout);
    if (!pready) begin
      errors++;
      $display("ERROR apb: no PREADY at 0x%03h", addr);
    end
    rdata = prdata;
    error = pslverr;
    psel <= 0;
    penable <= 0;
    pwrite <= 0;
  endtask

  task automatic write(input logic [RDD_APB_ADDR_W-1:0] addr, input logic [RDD_APB_DATA_W-1:0] data,
                       output bit error);
    logic [RDD_APB_DATA_W-1:0] unused;
    access (1, addr, data, 4'b1111, unused, error);
  endtask

  task automatic write_strb(input logic [RDD_APB_ADDR_W-1:0] addr,
                            input logic [RDD_APB_DATA_W-1:0] data, input logic [3:0] strb,
                            output bit error);
    logic [RDD_APB_DATA_W-1:0] unused;
    access (1, addr, data, strb, unused, error);
  endtask

  task automatic read(input logic [RDD_APB_ADDR_W-1:0] addr, output logic [RDD_APB_DATA_W-1:0] data,
                      output bit error);
    access (0, addr, '0, 4'b0000, data, error);
  endtask
endmodule
