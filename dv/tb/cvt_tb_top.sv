module cvt_tb_top
  import cvt_pkg::*;
#(
    parameter int unsigned AsidWidth = CvtDefaultCfg.asid_width,
    parameter bit HwAd  = 1'b1,
    parameter bit Sv48  = 1'b1,
    parameter bit Napot = 1'b1
) (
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

  localparam cvt_cfg_t TbCfg = '{
      lanes: CvtDefaultCfg.lanes,
      lookup_ports: CvtDefaultCfg.lookup_ports,
      vtlb_entries: CvtDefaultCfg.vtlb_entries,
      stlb_sets: CvtDefaultCfg.stlb_sets,
      stlb_ways: CvtDefaultCfg.stlb_ways,
      sp_entries: CvtDefaultCfg.sp_entries,
      trk_entries: CvtDefaultCfg.trk_entries,
      walk_slots: CvtDefaultCfg.walk_slots,
      wc_entries: CvtDefaultCfg.wc_entries,
      sb_entries: CvtDefaultCfg.sb_entries,
      asid_width: AsidWidth,
      sv48: Sv48,
      napot: Napot,
      hw_ad: HwAd
  };

  result_t  result;
  fault_t   fault;
  mem_req_t mem_req;

  assign result_o  = result;
  assign fault_o   = fault;
  assign mem_req_o = mem_req;

  cvt_top #(
      .Cfg(TbCfg)
  ) u_top (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .elem_valid_i   (elem_valid_i),
      .elem_i         (elem_req_t'(elem_i)),
      .elem_ready_o   (elem_ready_o),
      .result_valid_o (result_valid_o),
      .result_o       (result),
      .result_ready_i (result_ready_i),
      .fault_valid_o  (fault_valid_o),
      .fault_o        (fault),
      .fault_ready_i  (fault_ready_i),
      .ctx_valid_i    (ctx_valid_i),
      .ctx_i          (ctx_t'(ctx_i)),
      .ctx_ready_o    (ctx_ready_o),
      .fence_valid_i  (fence_valid_i),
      .fence_i        (fence_t'(fence_i)),
      .fence_ready_o  (fence_ready_o),
      .fence_ack_o    (fence_ack_o),
      .mem_req_valid_o(mem_req_valid_o),
      .mem_req_o      (mem_req),
      .mem_req_ready_i(mem_req_ready_i),
      .mem_rsp_valid_i(mem_rsp_valid_i),
      .mem_rsp_i      (mem_rsp_t'(mem_rsp_i)),
      .mem_rsp_ready_o(mem_rsp_ready_o)
  );

endmodule
