module cvt_lsu_operand
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter cvt_lsu_cfg_t Cfg = LsuDefaultCfg,
    parameter type instr_t = cvt_lsu_pkg::lsu_instr_t,
    parameter type opreq_t = cvt_lsu_pkg::lsu_opreq_t,
    parameter type opdata_t = cvt_lsu_pkg::lsu_opdata_t
) (
    input logic clk_i,
    input logic rst_ni,

    output logic    opreq_valid_o,
    output opreq_t  opreq_o,
    input  logic    opreq_ready_i,
    input  logic    opdata_valid_i,
    input  opdata_t opdata_i,
    output logic    opdata_ready_o,

    input logic                     alloc_valid_i,
    input tag_t                     alloc_slot_i,
    input logic                     free_valid_i,
    input tag_t                     free_slot_i,
    input lsu_slot_t [LsuSlots-1:0] slot_i,
    input instr_t    [LsuSlots-1:0] slot_instr_i,

    output vreg_t     [LsuSlots-1:0] mask_o,
    output tag_mask_t                mask_valid_o,

    output logic       idx_valid_o,
    output lsu_index_t idx_o,
    input  logic       idx_pop_i,

    output logic                    sd_wr_valid_o,
    output tag_t                    sd_wr_slot_o,
    output reg_idx_t                sd_wr_row_o,
    output vreg_t                   sd_wr_data_o,
    output rows_t    [LsuSlots-1:0] sd_rows_o,

    input  logic     tval_req_valid_i,
    input  tag_t     tval_req_slot_i,
    input  reg_idx_t tval_req_vreg_i,
    output logic     tval_req_ready_o,
    output logic     tval_rsp_valid_o,
    output vreg_t    tval_rsp_o,

    output tag_mask_t op_busy_o
);

endmodule
