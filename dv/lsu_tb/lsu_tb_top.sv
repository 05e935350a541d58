module lsu_tb_top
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

    output logic [31:0] cfg_load_ids_o,
    output logic [31:0] cfg_index_regs_o,
    output logic [31:0] cfg_rsp_lines_o,
    output logic [31:0] cfg_coalesce_o,

    input  logic                    instr_valid_i,
    input  logic [             1:0] instr_form_i,
    input  logic                    instr_store_i,
    input  logic                    instr_fof_i,
    input  logic [             2:0] instr_nf_i,
    input  logic [             1:0] instr_eew_i,
    input  logic [             1:0] instr_idx_eew_i,
    input  logic [             1:0] instr_emul_i,
    input  logic [             1:0] instr_idx_emul_i,
    input  logic                    instr_masked_i,
    input  logic [        EvlW-1:0] instr_evl_i,
    input  logic [    ElemIdxW-1:0] instr_vstart_i,
    input  logic [            63:0] instr_base_i,
    input  logic [            63:0] instr_stride_i,
    output logic                    instr_ready_o,
    output logic [$bits(tag_t)-1:0] instr_tag_o,

    input logic                    commit_valid_i,
    input logic [$bits(tag_t)-1:0] commit_tag_i,
    input logic                    kill_valid_i,
    input logic [$bits(tag_t)-1:0] kill_tag_i,

    output logic                    cpl_valid_o,
    input  logic                    cpl_ready_i,
    output logic [$bits(tag_t)-1:0] cpl_tag_o,
    output logic [             1:0] cpl_outcome_o,
    output logic [   LsuCauseW-1:0] cpl_cause_o,
    output logic [            63:0] cpl_tval_o,
    output logic [    ElemIdxW-1:0] cpl_idx_o,

    output logic                    opreq_valid_o,
    input  logic                    opreq_ready_i,
    output logic [$bits(tag_t)-1:0] opreq_tag_o,
    output logic [             1:0] opreq_kind_o,
    output logic [     RegIdxW-1:0] opreq_vreg_o,

    input  logic                opdata_valid_i,
    output logic                opdata_ready_o,
    input  logic [VlenBits-1:0] opdata_i,

    output logic                    rfwr_valid_o,
    input  logic                    rfwr_ready_i,
    output logic [$bits(tag_t)-1:0] rfwr_tag_o,
    output logic [     RegIdxW-1:0] rfwr_vreg_o,
    output logic [    VlenBits-1:0] rfwr_data_o,
    output logic [   VlenBytes-1:0] rfwr_be_o,

    output logic                           elem_valid_o,
    input  logic                           elem_ready_i,
    output logic [       $bits(tag_t)-1:0] elem_tag_o,
    output logic                           elem_store_o,
    output logic                           elem_fof_o,
    output logic [                    1:0] elem_size_o,
    output logic                           elem_last_o,
    output logic [                    7:0] elem_active_o,
    output logic [               8*64-1:0] elem_va_o,
    output logic [8*$bits(elem_idx_t)-1:0] elem_idx_o,

    input  logic                           result_valid_i,
    output logic                           result_ready_o,
    input  logic [       $bits(tag_t)-1:0] result_tag_i,
    input  logic [                    7:0] result_lane_valid_i,
    input  logic [8*$bits(elem_idx_t)-1:0] result_idx_i,
    input  logic [                    7:0] result_squash_i,
    input  logic [      8*$bits(pa_t)-1:0] result_pa_i,
    input  logic [  8*$bits(pgsize_e)-1:0] result_psize_i,
    input  logic [                    7:0] result_straddle_i,
    input  logic [      8*$bits(pa_t)-1:0] result_pa2_i,
    input  logic [  8*$bits(pgsize_e)-1:0] result_psize2_i,

    input  logic                          fault_valid_i,
    output logic                          fault_ready_o,
    input  logic [      $bits(tag_t)-1:0] fault_tag_i,
    input  logic [  $bits(outcome_e)-1:0] fault_outcome_i,
    input  logic [    $bits(cause_e)-1:0] fault_cause_i,
    input  logic [                  63:0] fault_tval_i,
    input  logic [$bits(elem_idx_t)-1:0] fault_idx_i,

    output logic                 mem_req_valid_o,
    input  logic                 mem_req_ready_i,
    output logic                 mem_req_store_o,
    output logic [LineAddrW-1:0] mem_req_line_o,
    output logic [LineBytes-1:0] mem_req_be_o,
    output logic [ VlenBits-1:0] mem_req_data_o,
    output logic [     LidW-1:0] mem_req_lid_o,

    input  logic                mem_rsp_valid_i,
    output logic                mem_rsp_ready_o,
    input  logic [    LidW-1:0] mem_rsp_lid_i,
    input  logic [VlenBits-1:0] mem_rsp_data_i,
    input  logic                mem_rsp_err_i,

    output logic                 pmp_valid_o,
    output logic [$bits(pa_t)-1:0] pmp_pa_o,
    output logic [PmpCountW-1:0] pmp_count_o,
    output logic                 pmp_store_o,
    input  logic                 pmp_deny_i,

    input  logic [LsuSlots-1:0] ord_clear_i,
    output logic [LsuSlots-1:0] ord_pending_o
);

  localparam cvt_lsu_cfg_t TbCfg = '{
      load_ids: LoadIds,
      index_regs: IndexRegs,
      rsp_lines: RspLines,
      coalesce: Coalesce
  };

  assign cfg_load_ids_o   = TbCfg.load_ids;
  assign cfg_index_regs_o = TbCfg.index_regs;
  assign cfg_rsp_lines_o  = TbCfg.rsp_lines;
  assign cfg_coalesce_o   = TbCfg.coalesce;

  localparam int unsigned IdxW = $bits(elem_idx_t);
  localparam int unsigned PaW_ = $bits(pa_t);
  localparam int unsigned PsW = $bits(pgsize_e);

  lsu_instr_t   instr;
  lsu_cpl_t     cpl;
  lsu_opreq_t   opreq;
  lsu_opdata_t  opdata;
  lsu_rfwr_t    rfwr;
  elem_req_t    elem;
  result_t      result;
  fault_t       fault;
  lsu_mem_req_t mem_req;
  lsu_mem_rsp_t mem_rsp;
  lsu_pmp_req_t pmp;

  // lanes, one generate block each so every index is a constant
  result_lane_t [7:0]        result_lanes;
  logic         [7:0]        elem_active;
  logic         [8*64-1:0]   elem_va;
  logic         [8*IdxW-1:0] elem_idx;

  for (genvar i = 0; i < 8; i++) begin : g_lane
    always_comb begin
      result_lanes[i]          = '0;
      result_lanes[i].valid    = result_lane_valid_i[i];
      result_lanes[i].idx      = result_idx_i[i*IdxW+:IdxW];
      result_lanes[i].squash   = result_squash_i[i];
      result_lanes[i].pa       = result_pa_i[i*PaW_+:PaW_];
      result_lanes[i].psize    = pgsize_e'(result_psize_i[i*PsW+:PsW]);
      result_lanes[i].straddle = result_straddle_i[i];
      result_lanes[i].pa2      = result_pa2_i[i*PaW_+:PaW_];
      result_lanes[i].psize2   = pgsize_e'(result_psize2_i[i*PsW+:PsW]);
    end
    assign elem_active[i]         = elem.lane[i].active;
    assign elem_va[i*64+:64]      = elem.lane[i].va;
    assign elem_idx[i*IdxW+:IdxW] = elem.lane[i].idx;
  end

  // inputs into structs
  always_comb begin
    instr          = '0;
    instr.form     = lsu_form_e'(instr_form_i);
    instr.store    = instr_store_i;
    instr.fof      = instr_fof_i;
    instr.nf       = instr_nf_i;
    instr.eew      = instr_eew_i;
    instr.idx_eew  = instr_idx_eew_i;
    instr.emul     = instr_emul_i;
    instr.idx_emul = instr_idx_emul_i;
    instr.masked   = instr_masked_i;
    instr.evl      = instr_evl_i;
    instr.vstart   = instr_vstart_i;
    instr.base     = instr_base_i;
    instr.stride   = instr_stride_i;

    opdata.data    = opdata_i;

    result         = '0;
    result.tag     = tag_t'(result_tag_i);
    result.lane    = result_lanes;

    fault         = '0;
    fault.tag     = tag_t'(fault_tag_i);
    fault.outcome = outcome_e'(fault_outcome_i);
    fault.cause   = cause_e'(fault_cause_i);
    fault.tval    = fault_tval_i;
    fault.idx     = fault_idx_i;

    mem_rsp.lid   = mem_rsp_lid_i;
    mem_rsp.data  = mem_rsp_data_i;
    mem_rsp.err   = mem_rsp_err_i;
  end

  // structs out to fields
  always_comb begin
    cpl_tag_o       = cpl.tag;
    cpl_outcome_o   = 2'(cpl.outcome);
    cpl_cause_o     = LsuCauseW'(cpl.cause);
    cpl_tval_o      = cpl.tval;
    cpl_idx_o       = cpl.idx;

    opreq_tag_o     = opreq.tag;
    opreq_kind_o    = 2'(opreq.kind);
    opreq_vreg_o    = opreq.vreg;

    rfwr_tag_o      = rfwr.tag;
    rfwr_vreg_o     = rfwr.vreg;
    rfwr_data_o     = rfwr.data;
    rfwr_be_o       = rfwr.be;

    elem_tag_o      = elem.tag;
    elem_store_o    = elem.store;
    elem_fof_o      = elem.fof;
    elem_size_o     = 2'(elem.size);
    elem_last_o     = elem.last;
    elem_active_o   = elem_active;
    elem_va_o       = elem_va;
    elem_idx_o      = elem_idx;

    mem_req_store_o = mem_req.store;
    mem_req_line_o  = mem_req.line;
    mem_req_be_o    = mem_req.be;
    mem_req_data_o  = mem_req.data;
    mem_req_lid_o   = mem_req.lid;

    pmp_pa_o        = pmp.pa;
    pmp_count_o     = pmp.count;
    pmp_store_o     = pmp.store;
  end

  cvt_lsu_top #(
      .Cfg(TbCfg)
  ) u_lsu (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .instr_valid_i  (instr_valid_i),
      .instr_i        (instr),
      .instr_ready_o  (instr_ready_o),
      .instr_tag_o    (instr_tag_o),
      .commit_valid_i (commit_valid_i),
      .commit_tag_i   (tag_t'(commit_tag_i)),
      .kill_valid_i   (kill_valid_i),
      .kill_tag_i     (tag_t'(kill_tag_i)),
      .cpl_valid_o    (cpl_valid_o),
      .cpl_o          (cpl),
      .cpl_ready_i    (cpl_ready_i),
      .opreq_valid_o  (opreq_valid_o),
      .opreq_o        (opreq),
      .opreq_ready_i  (opreq_ready_i),
      .opdata_valid_i (opdata_valid_i),
      .opdata_i       (opdata),
      .opdata_ready_o (opdata_ready_o),
      .rfwr_valid_o   (rfwr_valid_o),
      .rfwr_o         (rfwr),
      .rfwr_ready_i   (rfwr_ready_i),
      .elem_valid_o   (elem_valid_o),
      .elem_o         (elem),
      .elem_ready_i   (elem_ready_i),
      .result_valid_i (result_valid_i),
      .result_i       (result),
      .result_ready_o (result_ready_o),
      .fault_valid_i  (fault_valid_i),
      .fault_i        (fault),
      .fault_ready_o  (fault_ready_o),
      .mem_req_valid_o(mem_req_valid_o),
      .mem_req_o      (mem_req),
      .mem_req_ready_i(mem_req_ready_i),
      .mem_rsp_valid_i(mem_rsp_valid_i),
      .mem_rsp_i      (mem_rsp),
      .mem_rsp_ready_o(mem_rsp_ready_o),
      .pmp_valid_o    (pmp_valid_o),
      .pmp_o          (pmp),
      .pmp_deny_i     (pmp_deny_i),
      .ord_clear_i    (ord_clear_i),
      .ord_pending_o  (ord_pending_o)
  );

endmodule
