module cvt_lsu_top
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter cvt_lsu_cfg_t Cfg = LsuDefaultCfg,
    parameter type instr_t = cvt_lsu_pkg::lsu_instr_t,
    parameter type cpl_t = cvt_lsu_pkg::lsu_cpl_t,
    parameter type opreq_t = cvt_lsu_pkg::lsu_opreq_t,
    parameter type opdata_t = cvt_lsu_pkg::lsu_opdata_t,
    parameter type rfwr_t = cvt_lsu_pkg::lsu_rfwr_t,
    parameter type mem_req_t = cvt_lsu_pkg::lsu_mem_req_t,
    parameter type mem_rsp_t = cvt_lsu_pkg::lsu_mem_rsp_t,
    parameter type pmp_req_t = cvt_lsu_pkg::lsu_pmp_req_t,
    parameter type elem_req_t = cvt_pkg::elem_req_t,
    parameter type result_t = cvt_pkg::result_t,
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

    output logic   opreq_valid_o,
    output opreq_t opreq_o,
    input  logic   opreq_ready_i,

    input  logic    opdata_valid_i,
    input  opdata_t opdata_i,
    output logic    opdata_ready_o,

    output logic  rfwr_valid_o,
    output rfwr_t rfwr_o,
    input  logic  rfwr_ready_i,

    output logic      elem_valid_o,
    output elem_req_t elem_o,
    input  logic      elem_ready_i,

    input  logic    result_valid_i,
    input  result_t result_i,
    output logic    result_ready_o,

    input  logic   fault_valid_i,
    input  fault_t fault_i,
    output logic   fault_ready_o,

    output logic     mem_req_valid_o,
    output mem_req_t mem_req_o,
    input  logic     mem_req_ready_i,

    input  logic     mem_rsp_valid_i,
    input  mem_rsp_t mem_rsp_i,
    output logic     mem_rsp_ready_o,

    output logic     pmp_valid_o,
    output pmp_req_t pmp_o,
    input  logic     pmp_deny_i,

    input  tag_mask_t ord_clear_i,
    output tag_mask_t ord_pending_o
);

  // slot state
  logic                      alloc_valid;
  tag_t                      alloc_slot;
  logic                      free_valid;
  tag_t                      free_slot;
  tag_t                      head;
  lsu_slot_t  [LsuSlots-1:0] slot;
  instr_t     [LsuSlots-1:0] slot_instr;
  logic                      first_hold;

  // masks and index registers
  vreg_t      [LsuSlots-1:0] mask;
  tag_mask_t                 mask_valid;
  logic                      idx_valid;
  lsu_index_t                idx;
  logic                      idx_pop;

  // store data
  logic                      sd_wr_valid;
  tag_t                      sd_wr_slot;
  reg_idx_t                  sd_wr_row;
  vreg_t                     sd_wr_data;
  rows_t      [LsuSlots-1:0] sd_rows;

  // tval index refetch
  logic                      tval_req_valid;
  tag_t                      tval_req_slot;
  reg_idx_t                  tval_req_vreg;
  logic                      tval_req_ready;
  logic                      tval_rsp_valid;
  vreg_t                     tval_rsp;

  // address generator
  logic                      beat_first;
  tag_t                      beat_first_slot;
  tag_mask_t                 agu_idle;
  logic                      agu_fault_valid;
  lsu_fault_t                agu_fault;

  // memory issue
  logic                      rec_valid;
  fault_t                    rec;
  logic                      iss_fault_valid;
  lsu_fault_t                iss_fault;
  logic                      deny_valid;
  tag_t                      deny_slot;
  elem_idx_t                 deny_k;
  logic                      check_valid;
  tag_t                      check_slot;
  elem_idx_t                 check_k;
  logic                      check_drop;
  logic                      check_trim;
  logic                      req_valid;
  lsu_req_t                  req;
  logic                      req_ready;
  logic                      req_direct;
  logic                      lid_wr_valid;
  lsu_req_t                  lid_wr;
  logic       [ MaxLids-1:0] lid_free;
  logic       [         1:0] seg_credit_ret;
  rows_t      [LsuSlots-1:0] rows_closed;
  tag_mask_t                 iss_limit_valid;
  evl_t       [LsuSlots-1:0] iss_limit_k;

  // store path
  tag_mask_t                 st_busy;
  logic                      lid_drop_valid;
  lid_t                      lid_drop;
  logic       [NumBanks-1:0] st_rd_en;
  tag_t       [NumBanks-1:0] st_rd_slot;
  vreg_t      [NumBanks-1:0] st_rd_data;

  // load path
  logic                      ld_fault_valid;
  lsu_fault_t                ld_fault;
  logic                      rsp_err_valid;
  tag_t                      rsp_err_slot;
  elem_idx_t                 rsp_err_k;
  tag_mask_t                 err_limit_valid;
  elem_idx_t  [LsuSlots-1:0] err_limit_k;
  tag_mask_t                 ld_idle;
  logic       [NumBanks-1:0] ld_wr_en;
  tag_t       [NumBanks-1:0] ld_wr_slot;
  vreg_t      [NumBanks-1:0] ld_wr_data;
  vreg_be_t   [NumBanks-1:0] ld_wr_be;
  logic                      rf_rd_en;
  tag_t                      rf_rd_slot;
  reg_idx_t                  rf_rd_row;
  vreg_t                     rf_rd_data;

  // operand fetch
  tag_mask_t                 op_busy;

  cvt_lsu_queue #(
      .Cfg    (Cfg),
      .instr_t(instr_t),
      .cpl_t  (cpl_t),
      .fault_t(fault_t)
  ) u_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .instr_valid_i    (instr_valid_i),
      .instr_i          (instr_i),
      .instr_ready_o    (instr_ready_o),
      .instr_tag_o      (instr_tag_o),
      .commit_valid_i   (commit_valid_i),
      .commit_tag_i     (commit_tag_i),
      .kill_valid_i     (kill_valid_i),
      .kill_tag_i       (kill_tag_i),
      .cpl_valid_o      (cpl_valid_o),
      .cpl_o            (cpl_o),
      .cpl_ready_i      (cpl_ready_i),
      .ord_pending_o    (ord_pending_o),
      .alloc_valid_o    (alloc_valid),
      .alloc_slot_o     (alloc_slot),
      .free_valid_o     (free_valid),
      .free_slot_o      (free_slot),
      .head_o           (head),
      .slot_o           (slot),
      .slot_instr_o     (slot_instr),
      .first_hold_o     (first_hold),
      .beat_first_i     (beat_first),
      .beat_first_slot_i(beat_first_slot),
      .agu_idle_i       (agu_idle),
      .agu_fault_valid_i(agu_fault_valid),
      .agu_fault_i      (agu_fault),
      .rec_valid_i      (rec_valid),
      .rec_i            (rec),
      .iss_fault_valid_i(iss_fault_valid),
      .iss_fault_i      (iss_fault),
      .ld_fault_valid_i (ld_fault_valid),
      .ld_fault_i       (ld_fault),
      .ld_idle_i        (ld_idle),
      .st_busy_i        (st_busy),
      .op_busy_i        (op_busy),
      .tval_req_valid_o (tval_req_valid),
      .tval_req_slot_o  (tval_req_slot),
      .tval_req_vreg_o  (tval_req_vreg),
      .tval_req_ready_i (tval_req_ready),
      .tval_rsp_valid_i (tval_rsp_valid),
      .tval_rsp_i       (tval_rsp)
  );

  cvt_lsu_operand #(
      .Cfg     (Cfg),
      .instr_t (instr_t),
      .opreq_t (opreq_t),
      .opdata_t(opdata_t)
  ) u_operand (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .opreq_valid_o   (opreq_valid_o),
      .opreq_o         (opreq_o),
      .opreq_ready_i   (opreq_ready_i),
      .opdata_valid_i  (opdata_valid_i),
      .opdata_i        (opdata_i),
      .opdata_ready_o  (opdata_ready_o),
      .alloc_valid_i   (alloc_valid),
      .alloc_slot_i    (alloc_slot),
      .free_valid_i    (free_valid),
      .free_slot_i     (free_slot),
      .slot_i          (slot),
      .slot_instr_i    (slot_instr),
      .mask_o          (mask),
      .mask_valid_o    (mask_valid),
      .idx_valid_o     (idx_valid),
      .idx_o           (idx),
      .idx_pop_i       (idx_pop),
      .sd_wr_valid_o   (sd_wr_valid),
      .sd_wr_slot_o    (sd_wr_slot),
      .sd_wr_row_o     (sd_wr_row),
      .sd_wr_data_o    (sd_wr_data),
      .sd_rows_o       (sd_rows),
      .tval_req_valid_i(tval_req_valid),
      .tval_req_slot_i (tval_req_slot),
      .tval_req_vreg_i (tval_req_vreg),
      .tval_req_ready_o(tval_req_ready),
      .tval_rsp_valid_o(tval_rsp_valid),
      .tval_rsp_o      (tval_rsp),
      .op_busy_o       (op_busy)
  );

  cvt_lsu_agu #(
      .Cfg       (Cfg),
      .instr_t   (instr_t),
      .elem_req_t(elem_req_t)
  ) u_agu (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid),
      .alloc_slot_i     (alloc_slot),
      .slot_i           (slot),
      .slot_instr_i     (slot_instr),
      .first_hold_i     (first_hold),
      .mask_i           (mask),
      .mask_valid_i     (mask_valid),
      .idx_valid_i      (idx_valid),
      .idx_i            (idx),
      .idx_pop_o        (idx_pop),
      .elem_valid_o     (elem_valid_o),
      .elem_o           (elem_o),
      .elem_ready_i     (elem_ready_i),
      .beat_first_o     (beat_first),
      .beat_first_slot_o(beat_first_slot),
      .agu_idle_o       (agu_idle),
      .agu_fault_valid_o(agu_fault_valid),
      .agu_fault_o      (agu_fault)
  );

  cvt_lsu_issue #(
      .Cfg      (Cfg),
      .instr_t  (instr_t),
      .result_t (result_t),
      .fault_t  (fault_t),
      .pmp_req_t(pmp_req_t)
  ) u_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid),
      .alloc_slot_i     (alloc_slot),
      .slot_i           (slot),
      .slot_instr_i     (slot_instr),
      .mask_i           (mask),
      .mask_valid_i     (mask_valid),
      .result_valid_i   (result_valid_i),
      .result_i         (result_i),
      .result_ready_o   (result_ready_o),
      .fault_valid_i    (fault_valid_i),
      .fault_i          (fault_i),
      .fault_ready_o    (fault_ready_o),
      .pmp_valid_o      (pmp_valid_o),
      .pmp_o            (pmp_o),
      .pmp_deny_i       (pmp_deny_i),
      .ord_clear_i      (ord_clear_i),
      .err_limit_valid_i(err_limit_valid),
      .err_limit_k_i    (err_limit_k),
      .req_valid_o      (req_valid),
      .req_o            (req),
      .req_ready_i      (req_ready),
      .req_direct_i     (req_direct),
      .lid_wr_valid_o   (lid_wr_valid),
      .lid_wr_o         (lid_wr),
      .lid_free_i       (lid_free),
      .seg_credit_ret_i (seg_credit_ret),
      .rows_closed_o    (rows_closed),
      .rec_valid_o      (rec_valid),
      .rec_o            (rec),
      .iss_fault_valid_o(iss_fault_valid),
      .iss_fault_o      (iss_fault),
      .deny_valid_o     (deny_valid),
      .deny_slot_o      (deny_slot),
      .deny_k_o         (deny_k),
      .check_valid_o    (check_valid),
      .check_slot_o     (check_slot),
      .check_k_o        (check_k),
      .check_drop_o     (check_drop),
      .check_trim_o     (check_trim),
      .iss_limit_valid_o(iss_limit_valid),
      .iss_limit_k_o    (iss_limit_k)
  );

  cvt_lsu_store #(
      .Cfg      (Cfg),
      .instr_t  (instr_t),
      .mem_req_t(mem_req_t)
  ) u_store (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slot_i          (slot),
      .slot_instr_i    (slot_instr),
      .sd_rows_i       (sd_rows),
      .rsp_err_valid_i (rsp_err_valid),
      .rsp_err_slot_i  (rsp_err_slot),
      .rsp_err_k_i     (rsp_err_k),
      .deny_valid_i    (deny_valid),
      .deny_slot_i     (deny_slot),
      .deny_k_i        (deny_k),
      .check_valid_i   (check_valid),
      .check_slot_i    (check_slot),
      .check_k_i       (check_k),
      .check_drop_i    (check_drop),
      .check_trim_i    (check_trim),
      .pmp_deny_i      (pmp_deny_i),
      .req_valid_i     (req_valid),
      .req_i           (req),
      .req_ready_o     (req_ready),
      .req_direct_o    (req_direct),
      .buf_rd_en_o     (st_rd_en),
      .buf_rd_slot_o   (st_rd_slot),
      .buf_rd_data_i   (st_rd_data),
      .mem_req_valid_o (mem_req_valid_o),
      .mem_req_o       (mem_req_o),
      .mem_req_ready_i (mem_req_ready_i),
      .st_busy_o       (st_busy),
      .lid_drop_valid_o(lid_drop_valid),
      .lid_drop_o      (lid_drop)
  );

  cvt_lsu_load #(
      .Cfg      (Cfg),
      .instr_t  (instr_t),
      .mem_rsp_t(mem_rsp_t),
      .rfwr_t   (rfwr_t)
  ) u_load (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid),
      .alloc_slot_i     (alloc_slot),
      .head_i           (head),
      .slot_i           (slot),
      .slot_instr_i     (slot_instr),
      .mask_i           (mask),
      .mask_valid_i     (mask_valid),
      .mem_rsp_valid_i  (mem_rsp_valid_i),
      .mem_rsp_i        (mem_rsp_i),
      .mem_rsp_ready_o  (mem_rsp_ready_o),
      .lid_wr_valid_i   (lid_wr_valid),
      .lid_wr_i         (lid_wr),
      .lid_free_o       (lid_free),
      .seg_credit_ret_o (seg_credit_ret),
      .rows_closed_i    (rows_closed),
      .lid_drop_valid_i (lid_drop_valid),
      .lid_drop_i       (lid_drop),
      .limit_valid_i    (iss_limit_valid),
      .limit_k_i        (iss_limit_k),
      .buf_wr_en_o      (ld_wr_en),
      .buf_wr_slot_o    (ld_wr_slot),
      .buf_wr_data_o    (ld_wr_data),
      .buf_wr_be_o      (ld_wr_be),
      .buf_rd_en_o      (rf_rd_en),
      .buf_rd_slot_o    (rf_rd_slot),
      .buf_rd_row_o     (rf_rd_row),
      .buf_rd_data_i    (rf_rd_data),
      .rfwr_valid_o     (rfwr_valid_o),
      .rfwr_o           (rfwr_o),
      .rfwr_ready_i     (rfwr_ready_i),
      .ld_fault_valid_o (ld_fault_valid),
      .ld_fault_o       (ld_fault),
      .ld_idle_o        (ld_idle),
      .rsp_err_valid_o  (rsp_err_valid),
      .rsp_err_slot_o   (rsp_err_slot),
      .rsp_err_k_o      (rsp_err_k),
      .err_limit_valid_o(err_limit_valid),
      .err_limit_k_o    (err_limit_k)
  );

  cvt_lsu_databuf #(
      .Cfg(Cfg)
  ) u_databuf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sd_wr_valid_i(sd_wr_valid),
      .sd_wr_slot_i (sd_wr_slot),
      .sd_wr_row_i  (sd_wr_row),
      .sd_wr_data_i (sd_wr_data),
      .ld_wr_en_i   (ld_wr_en),
      .ld_wr_slot_i (ld_wr_slot),
      .ld_wr_data_i (ld_wr_data),
      .ld_wr_be_i   (ld_wr_be),
      .st_rd_en_i   (st_rd_en),
      .st_rd_slot_i (st_rd_slot),
      .st_rd_data_o (st_rd_data),
      .rf_rd_en_i   (rf_rd_en),
      .rf_rd_slot_i (rf_rd_slot),
      .rf_rd_row_i  (rf_rd_row),
      .rf_rd_data_o (rf_rd_data)
  );

`ifndef SYNTHESIS
  // the assertions take the asynchronous reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  localparam int unsigned SeqW = 8;

  logic instr_take;
  logic cpl_take;
  logic opreq_take;
  logic opdata_take;
  logic mem_req_take;
  logic mem_rsp_take;

  assign instr_take   = instr_valid_i && instr_ready_o;
  assign cpl_take     = cpl_valid_o && cpl_ready_i;
  assign opreq_take   = opreq_valid_o && opreq_ready_i;
  assign opdata_take  = opdata_valid_i && opdata_ready_o;
  assign mem_req_take = mem_req_valid_o && mem_req_ready_i;
  assign mem_rsp_take = mem_rsp_valid_i && mem_rsp_ready_o;

  // instructions seen at the ports
  logic [LsuSlots-1:0]           tag_open_q;
  logic [LsuSlots-1:0]           tag_committed_q;
  logic [LsuSlots-1:0]           tag_killed_q;
  logic [LsuSlots-1:0][SeqW-1:0] tag_seq_q;
  logic [    SeqW-1:0]           seq_q;
  logic [LsuSlots-1:0]           kill_set;
  logic [LsuSlots-1:0]           commit_older;
  logic                          cpl_held_q;
  logic                          rfwr_held_q;
  logic [ MaxLids-1:0]           lid_busy_q;

  always_comb begin
    kill_set     = '0;
    commit_older = '0;
    for (int t = 0; t < LsuSlots; t++) begin
      kill_set[t] = kill_valid_i && tag_open_q[t] &&
          (tag_seq_q[t] - tag_seq_q[kill_tag_i]) < SeqW'(LsuSlots);
      commit_older[t] = tag_open_q[t] && !tag_committed_q[t] && !tag_killed_q[t] &&
          t != int'(commit_tag_i) &&
          (tag_seq_q[commit_tag_i] - tag_seq_q[t]) < SeqW'(LsuSlots);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_open_q      <= '0;
      tag_committed_q <= '0;
      tag_killed_q    <= '0;
      tag_seq_q       <= '0;
      seq_q           <= '0;
      cpl_held_q      <= 1'b0;
      rfwr_held_q     <= 1'b0;
      lid_busy_q      <= '0;
    end else begin
      cpl_held_q  <= cpl_valid_o && !cpl_ready_i;
      rfwr_held_q <= rfwr_valid_o && !rfwr_ready_i;
      if (commit_valid_i) begin
        tag_committed_q[commit_tag_i] <= 1'b1;
      end
      tag_killed_q <= tag_killed_q | kill_set;
      if (cpl_take) begin
        tag_open_q[cpl_o.tag] <= 1'b0;
      end
      if (instr_take) begin
        tag_open_q[instr_tag_o]      <= 1'b1;
        tag_committed_q[instr_tag_o] <= 1'b0;
        tag_killed_q[instr_tag_o]    <= 1'b0;
        tag_seq_q[instr_tag_o]       <= seq_q;
        seq_q                        <= seq_q + 1'b1;
      end
      if (mem_req_take && !mem_req_o.store) begin
        lid_busy_q[mem_req_o.lid] <= 1'b1;
      end
      if (mem_rsp_take) begin
        lid_busy_q[mem_rsp_i.lid] <= 1'b0;
      end
    end
  end

  // inputs held until taken
  instr_held_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      instr_valid_i && !instr_ready_o |=> instr_valid_i && $stable(
      instr_i
  ))
  else $error("cvt_lsu_top: instruction dropped or changed before it was taken");

  opdata_held_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      opdata_valid_i && !opdata_ready_o |=> opdata_valid_i && $stable(
      opdata_i
  ))
  else $error("cvt_lsu_top: operand data dropped or changed before it was taken");

  result_held_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_i && !result_ready_o |=> result_valid_i && $stable(
      result_i
  ))
  else $error("cvt_lsu_top: result group dropped or changed before it was taken");

  fault_held_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      fault_valid_i && !fault_ready_o |=> fault_valid_i && $stable(
      fault_i
  ))
  else $error("cvt_lsu_top: fault record dropped or changed before it was taken");

  mem_rsp_held_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      mem_rsp_valid_i && !mem_rsp_ready_o |=> mem_rsp_valid_i && $stable(
      mem_rsp_i
  ))
  else $error("cvt_lsu_top: memory response dropped or changed before it was taken");

  // outputs held until taken
  cpl_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(
      cpl_o
  ))
  else $error("cvt_lsu_top: completion record dropped or changed before it was taken");

  opreq_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      opreq_valid_o && !opreq_ready_i |=> opreq_valid_o && $stable(
      opreq_o
  ))
  else $error("cvt_lsu_top: operand request dropped or changed before it was taken");

  rfwr_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rfwr_valid_o && !rfwr_ready_i |=> rfwr_valid_o && $stable(
      rfwr_o
  ))
  else $error("cvt_lsu_top: register write dropped or changed before it was taken");

  elem_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      elem_valid_o && !elem_ready_i |=> elem_valid_o && $stable(
      elem_o
  ))
  else $error("cvt_lsu_top: element beat dropped or changed before it was taken");

  mem_req_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_valid_o && !mem_req_ready_i |=> mem_req_valid_o && $stable(
      mem_req_o
  ))
  else $error("cvt_lsu_top: memory request dropped or changed before it was taken");

  // quiet in reset
  reset_quiet_a :
  assert property (@(posedge clk_i) !rst_ni |->
      !instr_ready_o && !cpl_valid_o && !opreq_valid_o && !opdata_ready_o && !rfwr_valid_o &&
      !elem_valid_o && !result_ready_o && !fault_ready_o && !mem_req_valid_o &&
      !mem_rsp_ready_o && !pmp_valid_o && ord_pending_o == '0)
  else $error("cvt_lsu_top: valid or ready output high in reset");

  // legal encodings
  instr_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      instr_valid_i |->
      ((32'(instr_i.nf) + 1) << instr_i.emul) <= GroupRegs &&
      32'(instr_i.evl) * (32'(instr_i.nf) + 1) <= 32'(1 << ElemIdxW) &&
      (32'(instr_i.evl) << instr_i.eew) <= (VlenBytes << instr_i.emul) &&
      (instr_i.form inside {FormUnit, FormStrided} ||
       (32'(instr_i.evl) << instr_i.idx_eew) <= (VlenBytes << instr_i.idx_emul)) &&
      !(instr_i.fof && (instr_i.store || instr_i.form != FormUnit)))
  else $error("cvt_lsu_top: illegal instruction encoding");

  // commit and kill
  commit_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid_i |-> tag_open_q[commit_tag_i] && !tag_committed_q[commit_tag_i] &&
      !tag_killed_q[commit_tag_i] && commit_older == '0)
  else $error("cvt_lsu_top: commit of tag %0d out of program order", commit_tag_i);

  kill_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      kill_valid_i |-> tag_open_q[kill_tag_i] && !tag_committed_q[kill_tag_i] &&
      !tag_killed_q[kill_tag_i] && !(commit_valid_i && commit_tag_i == kill_tag_i))
  else $error("cvt_lsu_top: kill of tag %0d, which is committed or not in flight", kill_tag_i);

  // records and writes only for live instructions
  cpl_live_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_o && !cpl_held_q |-> tag_open_q[cpl_o.tag] && !tag_killed_q[cpl_o.tag])
  else
    $error(
        "cvt_lsu_top: completion record for tag %0d, which is killed or not in flight", cpl_o.tag
    );

  rfwr_live_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rfwr_valid_o && !rfwr_held_q |-> tag_open_q[rfwr_o.tag] && !tag_killed_q[rfwr_o.tag])
  else
    $error("cvt_lsu_top: register write for tag %0d, which is killed or not in flight", rfwr_o.tag);

  // no store translation before commit
  store_commit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      elem_valid_o && elem_o.store |-> tag_committed_q[elem_o.tag])
  else $error("cvt_lsu_top: store beat of tag %0d before its commit", elem_o.tag);

  // load identifiers
  lid_unique_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_take && !mem_req_o.store |-> !lid_busy_q[mem_req_o.lid])
  else $error("cvt_lsu_top: load identifier %0d reused while outstanding", mem_req_o.lid);

  lid_known_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      mem_rsp_valid_i |-> lid_busy_q[mem_rsp_i.lid])
  else
    $error(
        "cvt_lsu_top: response for load identifier %0d, which is not outstanding", mem_rsp_i.lid
    );

  // operand data only against requests
  logic [5:0] op_out_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_out_q <= '0;
    end else begin
      op_out_q <= op_out_q + 6'(opreq_take) - 6'(opdata_take);
    end
  end

  opdata_known_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) opdata_valid_i |-> op_out_q != '0)
  else $error("cvt_lsu_top: operand data with no request outstanding");
  /* verilator lint_on SYNCASYNCNET */
`endif

  // configuration checks
  if (Cfg.load_ids < 1 || Cfg.load_ids > MaxLids) begin : g_load_ids_check
    $fatal(1, "cvt_lsu_top: load_ids is %0d and must be 1 to %0d", Cfg.load_ids, MaxLids);
  end
  if (Cfg.index_regs < 1) begin : g_index_regs_check
    $fatal(1, "cvt_lsu_top: index_regs is %0d and must be at least 1", Cfg.index_regs);
  end
  if (Cfg.rsp_lines < 2 || Cfg.rsp_lines > MaxRspLines) begin : g_rsp_lines_check
    $fatal(1, "cvt_lsu_top: rsp_lines is %0d and must be 2 to %0d", Cfg.rsp_lines, MaxRspLines);
  end
  if (Cfg.coalesce < 1 || Cfg.coalesce > MaxParts) begin : g_coalesce_check
    $fatal(1, "cvt_lsu_top: coalesce is %0d and must be 1 to %0d", Cfg.coalesce, MaxParts);
  end

endmodule
