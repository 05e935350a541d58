module cvt_lsu_databuf
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter cvt_lsu_cfg_t Cfg = LsuDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     sd_wr_valid_i,
    input tag_t     sd_wr_slot_i,
    input reg_idx_t sd_wr_row_i,
    input vreg_t    sd_wr_data_i,

    input logic     [NumBanks-1:0] ld_wr_en_i,
    input tag_t     [NumBanks-1:0] ld_wr_slot_i,
    input vreg_t    [NumBanks-1:0] ld_wr_data_i,
    input vreg_be_t [NumBanks-1:0] ld_wr_be_i,

    input  logic  [NumBanks-1:0] st_rd_en_i,
    input  tag_t  [NumBanks-1:0] st_rd_slot_i,
    output vreg_t [NumBanks-1:0] st_rd_data_o,

    input  logic     rf_rd_en_i,
    input  tag_t     rf_rd_slot_i,
    input  reg_idx_t rf_rd_row_i,
    output vreg_t    rf_rd_data_o
);

endmodule
