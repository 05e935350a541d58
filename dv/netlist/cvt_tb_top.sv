module cvt_tb_top
  import cvt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                         elem_valid_i,
    input  logic [$bits(elem_req_t)-1:0] elem_i,
    output logic                         elem_ready_o,

    output logic                       result_valid_o,
    output logic [$bits(result_t)-1:0] result_o,
    input  logic                       result_ready_i,

    output logic                      fault_valid_o,
    output logic [$bits(fault_t)-1:0] fault_o,
    input  logic                      fault_ready_i,

    input  logic                    ctx_valid_i,
    input  logic [$bits(ctx_t)-1:0] ctx_i,
    output logic                    ctx_ready_o,

    input  logic                      fence_valid_i,
    input  logic [$bits(fence_t)-1:0] fence_i,
    output logic                      fence_ready_o,
    output logic                      fence_ack_o,

    output logic                        mem_req_valid_o,
    output logic [$bits(mem_req_t)-1:0] mem_req_o,
    input  logic                        mem_req_ready_i,

    input  logic                        mem_rsp_valid_i,
    input  logic [$bits(mem_rsp_t)-1:0] mem_rsp_i,
    output logic                        mem_rsp_ready_o
);

  // the synthesized netlist is the default build with its ports flattened
  cvt_top u_top (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .elem_valid_i   (elem_valid_i),
      .elem_i         (elem_i),
      .elem_ready_o   (elem_ready_o),
      .result_valid_o (result_valid_o),
      .result_o       (result_o),
      .result_ready_i (result_ready_i),
      .fault_valid_o  (fault_valid_o),
      .fault_o        (fault_o),
      .fault_ready_i  (fault_ready_i),
      .ctx_valid_i    (ctx_valid_i),
      .ctx_i          (ctx_i),
      .ctx_ready_o    (ctx_ready_o),
      .fence_valid_i  (fence_valid_i),
      .fence_i        (fence_i),
      .fence_ready_o  (fence_ready_o),
      .fence_ack_o    (fence_ack_o),
      .mem_req_valid_o(mem_req_valid_o),
      .mem_req_o      (mem_req_o),
      .mem_req_ready_i(mem_req_ready_i),
      .mem_rsp_valid_i(mem_rsp_valid_i),
      .mem_rsp_i      (mem_rsp_i),
      .mem_rsp_ready_o(mem_rsp_ready_o)
  );

endmodule
