module cvt_build
  import cvt_pkg::*;
#(
    parameter bit Sv48 = 1'b1,
    parameter bit Napot = 1'b1,
    parameter bit HwAd = 1'b1,
    parameter int unsigned AsidWidth = CvtDefaultCfg.asid_width
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      elem_valid_i,
    input  elem_req_t elem_i,
    output logic      elem_ready_o,

    output logic    result_valid_o,
    output result_t result_o,
    input  logic    result_ready_i,

    output logic   fault_valid_o,
    output fault_t fault_o,
    input  logic   fault_ready_i,

    input  logic ctx_valid_i,
    input  ctx_t ctx_i,
    output logic ctx_ready_o,

    input  logic   fence_valid_i,
    input  fence_t fence_i,
    output logic   fence_ready_o,
    output logic   fence_ack_o,

    output logic     mem_req_valid_o,
    output mem_req_t mem_req_o,
    input  logic     mem_req_ready_i,

    input  logic     mem_rsp_valid_i,
    input  mem_rsp_t mem_rsp_i,
    output logic     mem_rsp_ready_o
);

  localparam cvt_cfg_t BuildCfg = '{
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

  cvt_top #(
      .Cfg(BuildCfg)
  ) u_top (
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
