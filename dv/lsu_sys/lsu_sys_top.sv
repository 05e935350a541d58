module lsu_sys_top
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // instruction, commit and kill
    input  logic        instr_valid_i,
    input  logic [ 1:0] instr_form_i,
    input  logic        instr_store_i,
    input  logic        instr_fof_i,
    input  logic [ 2:0] instr_nf_i,
    input  logic [ 1:0] instr_eew_i,
    input  logic [ 1:0] instr_idx_eew_i,
    input  logic [ 1:0] instr_emul_i,
    input  logic [ 1:0] instr_idx_emul_i,
    input  logic        instr_masked_i,
    input  logic [ 9:0] instr_evl_i,
    input  logic [ 8:0] instr_vstart_i,
    input  logic [63:0] instr_base_i,
    input  logic [63:0] instr_stride_i,
    output logic        instr_ready_o,
    output logic [ 1:0] instr_tag_o,

    input logic       commit_valid_i,
    input logic [1:0] commit_tag_i,
    input logic       kill_valid_i,
    input logic [1:0] kill_tag_i,

    // completion
    output logic        cpl_valid_o,
    output logic [ 1:0] cpl_tag_o,
    output logic [ 1:0] cpl_outcome_o,
    output logic [ 3:0] cpl_cause_o,
    output logic [63:0] cpl_tval_o,
    output logic [ 8:0] cpl_idx_o,
    input  logic        cpl_ready_i,

    // operands
    output logic         opreq_valid_o,
    output logic [  1:0] opreq_tag_o,
    output logic [  1:0] opreq_kind_o,
    output logic [  2:0] opreq_vreg_o,
    input  logic         opreq_ready_i,
    input  logic         opdata_valid_i,
    input  logic [511:0] opdata_i,
    output logic         opdata_ready_o,

    // register writes
    output logic         rfwr_valid_o,
    output logic [  1:0] rfwr_tag_o,
    output logic [  2:0] rfwr_vreg_o,
    output logic [511:0] rfwr_data_o,
    output logic [ 63:0] rfwr_be_o,
    input  logic         rfwr_ready_i,

    // data cache
    output logic         mem_req_valid_o,
    output logic         mem_req_store_o,
    output logic [ 49:0] mem_req_line_o,
    output logic [ 63:0] mem_req_be_o,
    output logic [511:0] mem_req_data_o,
    output logic [  4:0] mem_req_lid_o,
    input  logic         mem_req_ready_i,
    input  logic         mem_rsp_valid_i,
    input  logic [  4:0] mem_rsp_lid_i,
    input  logic [511:0] mem_rsp_data_i,
    input  logic         mem_rsp_err_i,
    output logic         mem_rsp_ready_o,

    // pmp and ordering
    output logic        pmp_valid_o,
    output logic [55:0] pmp_pa_o,
    output logic [ 6:0] pmp_count_o,
    output logic        pmp_store_o,
    input  logic        pmp_deny_i,
    input  logic [ 3:0] ord_clear_i,
    output logic [ 3:0] ord_pending_o,

    // translation context and fences from the core
    input  logic        ctx_valid_i,
    input  logic [ 3:0] ctx_mode_i,
    input  logic [15:0] ctx_asid_i,
    input  logic [43:0] ctx_root_i,
    input  logic [ 1:0] ctx_priv_i,
    input  logic        ctx_sum_i,
    input  logic        ctx_mxr_i,
    output logic        ctx_ready_o,
    input  logic        fence_valid_i,
    input  logic        fence_rs1_nz_i,
    input  logic [63:0] fence_va_i,
    input  logic        fence_rs2_nz_i,
    input  logic [15:0] fence_asid_i,
    output logic        fence_ready_o,
    output logic        fence_ack_o,

    // walker memory
    output logic        walk_req_valid_o,
    output logic [ 2:0] walk_req_tag_o,
    output logic        walk_req_cas_o,
    output logic [55:0] walk_req_addr_o,
    output logic [63:0] walk_req_cmp_o,
    output logic [63:0] walk_req_swap_o,
    input  logic        walk_req_ready_i,
    input  logic        walk_rsp_valid_i,
    input  logic [ 2:0] walk_rsp_tag_i,
    input  logic [63:0] walk_rsp_data_i,
    input  logic        walk_rsp_err_i,
    output logic        walk_rsp_ready_o,

    // translation ports, observed only
    output logic       xl_elem_valid_o,
    output logic       xl_elem_ready_o,
    output logic [1:0] xl_elem_tag_o,
    output logic       xl_elem_store_o,
    output logic       xl_elem_last_o,
    output logic [3:0] xl_elem_lanes_o,
    output logic       xl_result_valid_o,
    output logic       xl_result_ready_o,
    output logic       xl_fault_valid_o,
    output logic       xl_fault_ready_o,
    output logic [1:0] xl_fault_tag_o,
    output logic [1:0] xl_fault_outcome_o,
    output logic [8:0] xl_fault_idx_o
);

  lsu_instr_t   instr;
  lsu_cpl_t     cpl;
  lsu_opreq_t   opreq;
  lsu_opdata_t  opdata;
  lsu_rfwr_t    rfwr;
  lsu_mem_req_t mem_req;
  lsu_mem_rsp_t mem_rsp;
  lsu_pmp_req_t pmp;
  ctx_t         ctx;
  fence_t       fence;
  mem_req_t     walk_req;
  mem_rsp_t     walk_rsp;

  elem_req_t    elem;
  logic         elem_valid;
  logic         elem_ready;
  result_t      result;
  logic         result_valid;
  logic         result_ready;
  fault_t       fault;
  logic         fault_valid;
  logic         fault_ready;

  // ports to structs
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

    mem_rsp.lid    = mem_rsp_lid_i;
    mem_rsp.data   = mem_rsp_data_i;
    mem_rsp.err    = mem_rsp_err_i;

    ctx.mode       = satp_mode_e'(ctx_mode_i);
    ctx.asid       = ctx_asid_i;
    ctx.root_ppn   = ctx_root_i;
    ctx.priv       = priv_e'(ctx_priv_i);
    ctx.sum        = ctx_sum_i;
    ctx.mxr        = ctx_mxr_i;

    fence.rs1_nz   = fence_rs1_nz_i;
    fence.va       = fence_va_i;
    fence.rs2_nz   = fence_rs2_nz_i;
    fence.asid     = fence_asid_i;

    walk_rsp.tag   = walk_rsp_tag_i;
    walk_rsp.data  = walk_rsp_data_i;
    walk_rsp.err   = walk_rsp_err_i;
  end

  // structs to ports
  always_comb begin
    cpl_tag_o       = cpl.tag;
    cpl_outcome_o   = cpl.outcome;
    cpl_cause_o     = cpl.cause;
    cpl_tval_o      = cpl.tval;
    cpl_idx_o       = cpl.idx;

    opreq_tag_o     = opreq.tag;
    opreq_kind_o    = opreq.kind;
    opreq_vreg_o    = opreq.vreg;

    rfwr_tag_o      = rfwr.tag;
    rfwr_vreg_o     = rfwr.vreg;
    rfwr_data_o     = rfwr.data;
    rfwr_be_o       = rfwr.be;

    mem_req_store_o = mem_req.store;
    mem_req_line_o  = mem_req.line;
    mem_req_be_o    = mem_req.be;
    mem_req_data_o  = mem_req.data;
    mem_req_lid_o   = mem_req.lid;

    pmp_pa_o        = pmp.pa;
    pmp_count_o     = pmp.count;
    pmp_store_o     = pmp.store;

    walk_req_tag_o  = walk_req.tag;
    walk_req_cas_o  = walk_req.op == MemCas;
    walk_req_addr_o = walk_req.addr;
    walk_req_cmp_o  = walk_req.cmp;
    walk_req_swap_o = walk_req.swap;
  end

  // translation observation
  always_comb begin
    xl_elem_valid_o    = elem_valid;
    xl_elem_ready_o    = elem_ready;
    xl_elem_tag_o      = elem.tag;
    xl_elem_store_o    = elem.store;
    xl_elem_last_o     = elem.last;
    xl_elem_lanes_o    = '0;
    for (int i = 0; i < NumLanes; i++) xl_elem_lanes_o += 4'(elem.lane[i].active);
    xl_result_valid_o  = result_valid;
    xl_result_ready_o  = result_ready;
    xl_fault_valid_o   = fault_valid;
    xl_fault_ready_o   = fault_ready;
    xl_fault_tag_o     = fault.tag;
    xl_fault_outcome_o = fault.outcome;
    xl_fault_idx_o     = fault.idx;
  end

  cvt_lsu_top u_lsu (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .instr_valid_i  (instr_valid_i),
      .instr_i        (instr),
      .instr_ready_o  (instr_ready_o),
      .instr_tag_o    (instr_tag_o),
      .commit_valid_i (commit_valid_i),
      .commit_tag_i   (commit_tag_i),
      .kill_valid_i   (kill_valid_i),
      .kill_tag_i     (kill_tag_i),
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
      .elem_valid_o   (elem_valid),
      .elem_o         (elem),
      .elem_ready_i   (elem_ready),
      .result_valid_i (result_valid),
      .result_i       (result),
      .result_ready_o (result_ready),
      .fault_valid_i  (fault_valid),
      .fault_i        (fault),
      .fault_ready_o  (fault_ready),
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

  cvt_top u_vtlb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .elem_valid_i   (elem_valid),
      .elem_i         (elem),
      .elem_ready_o   (elem_ready),
      .result_valid_o (result_valid),
      .result_o       (result),
      .result_ready_i (result_ready),
      .fault_valid_o  (fault_valid),
      .fault_o        (fault),
      .fault_ready_i  (fault_ready),
      .ctx_valid_i    (ctx_valid_i),
      .ctx_i          (ctx),
      .ctx_ready_o    (ctx_ready_o),
      .fence_valid_i  (fence_valid_i),
      .fence_i        (fence),
      .fence_ready_o  (fence_ready_o),
      .fence_ack_o    (fence_ack_o),
      .mem_req_valid_o(walk_req_valid_o),
      .mem_req_o      (walk_req),
      .mem_req_ready_i(walk_req_ready_i),
      .mem_rsp_valid_i(walk_rsp_valid_i),
      .mem_rsp_i      (walk_rsp),
      .mem_rsp_ready_o(walk_rsp_ready_o)
  );

endmodule
