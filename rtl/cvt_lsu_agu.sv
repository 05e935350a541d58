module cvt_lsu_agu
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter cvt_lsu_cfg_t Cfg = LsuDefaultCfg,
    parameter type instr_t = cvt_lsu_pkg::lsu_instr_t,
    parameter type elem_req_t = cvt_pkg::elem_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     alloc_valid_i,
    input tag_t                     alloc_slot_i,
    input lsu_slot_t [LsuSlots-1:0] slot_i,
    input instr_t    [LsuSlots-1:0] slot_instr_i,
    input logic                     first_hold_i,

    input  vreg_t      [LsuSlots-1:0] mask_i,
    input  tag_mask_t                 mask_valid_i,
    input  logic                      idx_valid_i,
    input  lsu_index_t                idx_i,
    output logic                      idx_pop_o,

    output logic      elem_valid_o,
    output elem_req_t elem_o,
    input  logic      elem_ready_i,

    output logic       beat_first_o,
    output tag_t       beat_first_slot_o,
    output tag_mask_t  agu_idle_o,
    output logic       agu_fault_valid_o,
    output lsu_fault_t agu_fault_o
);

endmodule
