module cvt_lsu_build
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter int unsigned LoadIds   = LsuDefaultCfg.load_ids,
    parameter int unsigned IndexRegs = LsuDefaultCfg.index_regs,
    parameter int unsigned RspLines  = LsuDefaultCfg.rsp_lines,
    parameter int unsigned Coalesce  = LsuDefaultCfg.coalesce
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       instr_valid_i,
    input  lsu_instr_t instr_i,
    output logic       instr_ready_o,
    output tag_t       instr_tag_o,

    input logic commit_valid_i,
    input tag_t commit_tag_i,

    input logic kill_valid_i,
    input tag_t kill_tag_i,

    output logic     cpl_valid_o,
    output lsu_cpl_t cpl_o,
    input  logic     cpl_ready_i,

    output logic       opreq_valid_o,
    output lsu_opreq_t opreq_o,
    input  logic       opreq_ready_i,

    input  logic        opdata_valid_i,
    input  lsu_opdata_t opdata_i,
    output logic        opdata_ready_o,

    output logic      rfwr_valid_o,
    output lsu_rfwr_t rfwr_o,
    input  logic      rfwr_ready_i,

    output logic      elem_valid_o,
    output elem_req_t elem_o,
    input  logic      elem_ready_i,

    input  logic    result_valid_i,
    input  result_t result_i,
    output logic    result_ready_o,

    input  logic   fault_valid_i,
    input  fault_t fault_i,
    output logic   fault_ready_o,

    output logic         mem_req_valid_o,
    output lsu_mem_req_t mem_req_o,
    input  logic         mem_req_ready_i,

    input  logic         mem_rsp_valid_i,
    input  lsu_mem_rsp_t mem_rsp_i,
    output logic         mem_rsp_ready_o,

    output logic         pmp_valid_o,
    output lsu_pmp_req_t pmp_o,
    input  logic         pmp_deny_i,

    input  tag_mask_t ord_clear_i,
    output tag_mask_t ord_pending_o
);

  localparam cvt_lsu_cfg_t BuildCfg = '{
      load_ids: LoadIds,
      index_regs: IndexRegs,
      rsp_lines: RspLines,
      coalesce: Coalesce
  };

  cvt_lsu_top #(
      .Cfg(BuildCfg)
  ) u_lsu (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .instr_valid_i  (instr_valid_i),
      .instr_i        (instr_i),
      .instr_ready_o  (instr_ready_o),
      .instr_tag_o    (instr_tag_o),
      .commit_valid_i (commit_valid_i),
      .commit_tag_i   (commit_tag_i),
      .kill_valid_i   (kill_valid_i),
      .kill_tag_i     (kill_tag_i),
      .cpl_valid_o    (cpl_valid_o),
      .cpl_o          (cpl_o),
      .cpl_ready_i    (cpl_ready_i),
      .opreq_valid_o  (opreq_valid_o),
      .opreq_o        (opreq_o),
      .opreq_ready_i  (opreq_ready_i),
      .opdata_valid_i (opdata_valid_i),
      .opdata_i       (opdata_i),
      .opdata_ready_o (opdata_ready_o),
      .rfwr_valid_o   (rfwr_valid_o),
      .rfwr_o         (rfwr_o),
      .rfwr_ready_i   (rfwr_ready_i),
      .elem_valid_o   (elem_valid_o),
      .elem_o         (elem_o),
      .elem_ready_i   (elem_ready_i),
      .result_valid_i (result_valid_i),
      .result_i       (result_i),
      .result_ready_o (result_ready_o),
      .fault_valid_i  (fault_valid_i),
      .fault_i        (fault_i),
      .fault_ready_o  (fault_ready_o),
      .mem_req_valid_o(mem_req_valid_o),
      .mem_req_o      (mem_req_o),
      .mem_req_ready_i(mem_req_ready_i),
      .mem_rsp_valid_i(mem_rsp_valid_i),
      .mem_rsp_i      (mem_rsp_i),
      .mem_rsp_ready_o(mem_rsp_ready_o),
      .pmp_valid_o    (pmp_valid_o),
      .pmp_o          (pmp_o),
      .pmp_deny_i     (pmp_deny_i),
      .ord_clear_i    (ord_clear_i),
      .ord_pending_o  (ord_pending_o)
  );

endmodule
