module cvt_lsu_queue
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter cvt_lsu_cfg_t Cfg = LsuDefaultCfg,
    parameter type instr_t = cvt_lsu_pkg::lsu_instr_t,
    parameter type cpl_t = cvt_lsu_pkg::lsu_cpl_t,
    parameter type fault_t = cvt_pkg::fault_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic   instr_valid_i,
    input  instr_t instr_i,
    output logic   instr_ready_o,
    output tag_t   instr_tag_o,

    input logic commit_valid_i,
    input tag_t commit_tag_i,
    input logic kill_valid_i,
    input tag_t kill_tag_i,

    output logic cpl_valid_o,
    output cpl_t cpl_o,
    input  logic cpl_ready_i,

    output tag_mask_t ord_pending_o,

    output logic                     alloc_valid_o,
    output tag_t                     alloc_slot_o,
    output logic                     free_valid_o,
    output tag_t                     free_slot_o,
    output lsu_slot_t [LsuSlots-1:0] slot_o,
    output instr_t    [LsuSlots-1:0] slot_instr_o,
    output logic                     first_hold_o,

    input logic       beat_first_i,
    input tag_t       beat_first_slot_i,
    input tag_mask_t  agu_idle_i,
    input logic       agu_fault_valid_i,
    input lsu_fault_t agu_fault_i,

    input logic       rec_valid_i,
    input fault_t     rec_i,
    input logic       iss_fault_valid_i,
    input lsu_fault_t iss_fault_i,

    input logic       ld_fault_valid_i,
    input lsu_fault_t ld_fault_i,
    input tag_mask_t  ld_idle_i,

    input tag_mask_t st_busy_i,

    input  tag_mask_t op_busy_i,
    output logic      tval_req_valid_o,
    output tag_t      tval_req_slot_o,
    output reg_idx_t  tval_req_vreg_o,
    input  logic      tval_req_ready_i,
    input  logic      tval_rsp_valid_i,
    input  vreg_t     tval_rsp_i
);

endmodule
