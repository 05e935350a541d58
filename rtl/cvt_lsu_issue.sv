module cvt_lsu_issue
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter cvt_lsu_cfg_t Cfg = LsuDefaultCfg,
    parameter type instr_t = cvt_lsu_pkg::lsu_instr_t,
    parameter type result_t = cvt_pkg::result_t,
    parameter type fault_t = cvt_pkg::fault_t,
    parameter type pmp_req_t = cvt_lsu_pkg::lsu_pmp_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     alloc_valid_i,
    input tag_t                     alloc_slot_i,
    input lsu_slot_t [LsuSlots-1:0] slot_i,
    input instr_t    [LsuSlots-1:0] slot_instr_i,
    input vreg_t     [LsuSlots-1:0] mask_i,
    input tag_mask_t                mask_valid_i,

    input  logic    result_valid_i,
    input  result_t result_i,
    output logic    result_ready_o,
    input  logic    fault_valid_i,
    input  fault_t  fault_i,
    output logic    fault_ready_o,

    output logic     pmp_valid_o,
    output pmp_req_t pmp_o,
    input  logic     pmp_deny_i,

    input tag_mask_t ord_clear_i,

    output logic     req_valid_o,
    output lsu_req_t req_o,
    input  logic     req_ready_i,

    output logic                    lid_wr_valid_o,
    output lsu_req_t                lid_wr_o,
    input  logic     [ MaxLids-1:0] lid_free_i,
    input  logic     [         1:0] seg_credit_ret_i,
    output rows_t    [LsuSlots-1:0] rows_closed_o,

    output logic       rec_valid_o,
    output fault_t     rec_o,
    output logic       iss_fault_valid_o,
    output lsu_fault_t iss_fault_o
);

endmodule
