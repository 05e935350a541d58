module cvt_lsu_databuf
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    // the configuration sets no size of the buffer, but every unit takes it
    /* verilator lint_off UNUSEDPARAM */
    parameter cvt_lsu_cfg_t Cfg = LsuDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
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

  vreg_t    [NumBanks-1:0] rf_bank_data;
  reg_idx_t                rf_row_q;

  for (genvar r = 0; r < NumBanks; r++) begin : gen_bank
    cvt_lsu_buf_bank #(
        .Words(LsuSlots),
        .Width(VlenBits)
    ) u_bank (
        .clk_i    (clk_i),
        .wa_en_i  (sd_wr_valid_i && sd_wr_row_i == reg_idx_t'(r)),
        .wa_addr_i(sd_wr_slot_i),
        .wa_data_i(sd_wr_data_i),
        .wb_en_i  (ld_wr_en_i[r]),
        .wb_addr_i(ld_wr_slot_i[r]),
        .wb_data_i(ld_wr_data_i[r]),
        .wb_be_i  (ld_wr_be_i[r]),
        .ra_en_i  (st_rd_en_i[r]),
        .ra_addr_i(st_rd_slot_i[r]),
        .ra_data_o(st_rd_data_o[r]),
        .rb_en_i  (rf_rd_en_i && rf_rd_row_i == reg_idx_t'(r)),
        .rb_addr_i(rf_rd_slot_i),
        .rb_data_o(rf_bank_data[r])
    );
  end

  // register read row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rf_row_q <= '0;
    end else if (rf_rd_en_i) begin
      rf_row_q <= rf_rd_row_i;
    end
  end

  assign rf_rd_data_o = rf_bank_data[rf_row_q];

`ifndef SYNTHESIS
  // disable iff on the asynchronous reset is not a synchronous use of it
  // verilator lint_off SYNCASYNCNET

  // a slot holds either store data or load data, never both at once
  for (genvar r = 0; r < NumBanks; r++) begin : gen_wr_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sd_wr_valid_i && sd_wr_row_i == reg_idx_t'(r) && ld_wr_en_i[r] |->
        sd_wr_slot_i != ld_wr_slot_i[r])
    else $error("cvt_lsu_databuf: row %0d of slot %0d written by both ports", r, sd_wr_slot_i);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ld_wr_en_i[r] |-> 32'(ld_wr_slot_i[r]) < LsuSlots)
    else $error("cvt_lsu_databuf: load write slot %0d out of range", ld_wr_slot_i[r]);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        st_rd_en_i[r] |-> 32'(st_rd_slot_i[r]) < LsuSlots)
    else $error("cvt_lsu_databuf: store read slot %0d out of range", st_rd_slot_i[r]);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sd_wr_valid_i |-> 32'(sd_wr_slot_i) < LsuSlots && 32'(sd_wr_row_i) < NumBanks)
  else $error("cvt_lsu_databuf: store data address out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rf_rd_en_i |-> 32'(rf_rd_slot_i) < LsuSlots && 32'(rf_rd_row_i) < NumBanks)
  else $error("cvt_lsu_databuf: register read address out of range");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
