module cvt_lsu_store
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter cvt_lsu_cfg_t Cfg = LsuDefaultCfg,
    parameter type instr_t = cvt_lsu_pkg::lsu_instr_t,
    parameter type mem_req_t = cvt_lsu_pkg::lsu_mem_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    input lsu_slot_t [LsuSlots-1:0] slot_i,
    input instr_t    [LsuSlots-1:0] slot_instr_i,
    input rows_t     [LsuSlots-1:0] sd_rows_i,

    input  logic     req_valid_i,
    input  lsu_req_t req_i,
    output logic     req_ready_o,

    output logic  [NumBanks-1:0] buf_rd_en_o,
    output tag_t  [NumBanks-1:0] buf_rd_slot_o,
    input  vreg_t [NumBanks-1:0] buf_rd_data_i,

    output logic     mem_req_valid_o,
    output mem_req_t mem_req_o,
    input  logic     mem_req_ready_i,

    output tag_mask_t st_busy_o,
    output logic      lid_drop_valid_o,
    output lid_t      lid_drop_o
);

endmodule
