module cvt_lsu_load
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter cvt_lsu_cfg_t Cfg = LsuDefaultCfg,
    parameter type instr_t = cvt_lsu_pkg::lsu_instr_t,
    parameter type mem_rsp_t = cvt_lsu_pkg::lsu_mem_rsp_t,
    parameter type rfwr_t = cvt_lsu_pkg::lsu_rfwr_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     alloc_valid_i,
    input tag_t                     alloc_slot_i,
    input lsu_slot_t [LsuSlots-1:0] slot_i,
    input instr_t    [LsuSlots-1:0] slot_instr_i,
    input vreg_t     [LsuSlots-1:0] mask_i,
    input tag_mask_t                mask_valid_i,

    input  logic     mem_rsp_valid_i,
    input  mem_rsp_t mem_rsp_i,
    output logic     mem_rsp_ready_o,

    input  logic                    lid_wr_valid_i,
    input  lsu_req_t                lid_wr_i,
    output logic     [ MaxLids-1:0] lid_free_o,
    output logic     [         1:0] seg_credit_ret_o,
    input  rows_t    [LsuSlots-1:0] rows_closed_i,
    input  logic                    lid_drop_valid_i,
    input  lid_t                    lid_drop_i,

    output logic     [NumBanks-1:0] buf_wr_en_o,
    output tag_t     [NumBanks-1:0] buf_wr_slot_o,
    output vreg_t    [NumBanks-1:0] buf_wr_data_o,
    output vreg_be_t [NumBanks-1:0] buf_wr_be_o,
    output logic                    buf_rd_en_o,
    output tag_t                    buf_rd_slot_o,
    output reg_idx_t                buf_rd_row_o,
    input  vreg_t                   buf_rd_data_i,

    output logic  rfwr_valid_o,
    output rfwr_t rfwr_o,
    input  logic  rfwr_ready_i,

    output logic       ld_fault_valid_o,
    output lsu_fault_t ld_fault_o,
    output tag_mask_t  ld_idle_o
);

endmodule
