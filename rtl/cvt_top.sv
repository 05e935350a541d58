module cvt_top
  import cvt_pkg::*;
#(
  parameter cvt_cfg_t Cfg = CvtDefaultCfg,
  parameter type elem_req_t = cvt_pkg::elem_req_t,
  parameter type result_t = cvt_pkg::result_t,
  parameter type fault_t = cvt_pkg::fault_t,
  parameter type ctx_t = cvt_pkg::ctx_t,
  parameter type fence_t = cvt_pkg::fence_t,
  parameter type mem_req_t = cvt_pkg::mem_req_t,
  parameter type mem_rsp_t = cvt_pkg::mem_rsp_t
) (
  input  logic      clk_i,
  input  logic      rst_ni,

  input  logic      elem_valid_i,
  input  elem_req_t elem_i,
  output logic      elem_ready_o,

  output logic      result_valid_o,
  output result_t   result_o,
  input  logic      result_ready_i,

  output logic      fault_valid_o,
  output fault_t    fault_o,
  input  logic      fault_ready_i,

  input  logic      ctx_valid_i,
  input  ctx_t      ctx_i,
  output logic      ctx_ready_o,

  input  logic      fence_valid_i,
  input  fence_t    fence_i,
  output logic      fence_ready_o,
  output logic      fence_ack_o,

  output logic      mem_req_valid_o,
  output mem_req_t  mem_req_o,
  input  logic      mem_req_ready_i,

  input  logic      mem_rsp_valid_i,
  input  mem_rsp_t  mem_rsp_i,
  output logic      mem_rsp_ready_o
);

  // generation contexts
  gen_ctx_t [NumGens-1:0] gen_ctx;
  logic                   cur_gen;
  logic [NumGens-1:0]     gen_tlb_ok;
  logic [NumGens-1:0]     gen_fill_ok;
  logic [NumGens-1:0]     gen_release;

  // fence sequence
  logic       fence_busy;
  logic       fence_mark;
  fence_cmd_t fence_cmd;
  logic       stlb_fence_done;

  // instruction tags
  logic [NumTags-1:0] tag_active;
  logic [NumTags-1:0] tag_gen;
  logic [NumTags-1:0] tag_squash;
  logic [NumTags-1:0] tag_done;
  logic               trap_window;

  // scoreboard allocation
  logic      sb_alloc_valid;
  sb_alloc_t sb_alloc;
  logic      sb_alloc_ready;
  sb_idx_t   sb_alloc_idx;

  // lookups
  logic      [NumPorts-1:0] lk_valid;
  lookup_t   [NumPorts-1:0] lk;
  logic      [NumPorts-1:0] t2_valid;
  vtlb_rsp_t [NumPorts-1:0] t2;
  logic      [NumPorts-1:0] t2_hit;
  logic      [CreditW-1:0]  credit_ret;

  // miss tracker to scoreboard
  logic     [NumPorts-1:0] m_wr_valid;
  slot_wr_t [NumPorts-1:0] m_wr;
  logic                    res_valid;
  resolve_t                res;
  logic     [MaxTrk-1:0]   trk_pending;
  logic                    grant_valid;
  trk_t                    grant_trk;
  logic     [MaxTrk-1:0]   kill;

  // fills
  logic       vtlb_fill_valid;
  vtlb_fill_t vtlb_fill;
  logic       stlb_fill_valid;
  stlb_fill_t stlb_fill;

  // shared tlb lookups
  logic      stlb_req_valid;
  stlb_req_t stlb_req;
  logic      stlb_req_ready;
  logic      stlb_rsp_valid;
  stlb_rsp_t stlb_rsp;

  // walks
  logic      walk_req_valid;
  walk_req_t walk_req;
  logic      walk_req_ready;
  logic      walk_rsp_valid;
  walk_rsp_t walk_rsp;
  logic      walk_rsp_ready;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      t2_hit[p] = t2_valid[p] && t2[p].hit;
    end
  end

  cvt_ctx_fence #(
    .Cfg    (Cfg),
    .ctx_t  (ctx_t),
    .fence_t(fence_t)
  ) u_ctx_fence (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ctx_valid_i      (ctx_valid_i),
    .ctx_i            (ctx_i),
    .ctx_ready_o      (ctx_ready_o),
    .fence_valid_i    (fence_valid_i),
    .fence_i          (fence_i),
    .fence_ready_o    (fence_ready_o),
    .fence_ack_o      (fence_ack_o),
    .tag_active_i     (tag_active),
    .tag_gen_i        (tag_gen),
    .gen_ctx_o        (gen_ctx),
    .cur_gen_o        (cur_gen),
    .gen_tlb_ok_o     (gen_tlb_ok),
    .gen_fill_ok_o    (gen_fill_ok),
    .gen_release_o    (gen_release),
    .fence_busy_o     (fence_busy),
    .fence_mark_o     (fence_mark),
    .fence_cmd_o      (fence_cmd),
    .stlb_fence_done_i(stlb_fence_done)
  );

  cvt_elem_frontend #(
    .Cfg       (Cfg),
    .elem_req_t(elem_req_t)
  ) u_elem_frontend (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .elem_valid_i    (elem_valid_i),
    .elem_i          (elem_i),
    .elem_ready_o    (elem_ready_o),
    .gen_ctx_i       (gen_ctx),
    .cur_gen_i       (cur_gen),
    .fence_busy_i    (fence_busy),
    .tag_active_o    (tag_active),
    .tag_gen_o       (tag_gen),
    .tag_squash_i    (tag_squash),
    .tag_done_i      (tag_done),
    .trap_window_i   (trap_window),
    .sb_alloc_valid_o(sb_alloc_valid),
    .sb_alloc_o      (sb_alloc),
    .sb_alloc_ready_i(sb_alloc_ready),
    .sb_alloc_idx_i  (sb_alloc_idx),
    .lk_valid_o      (lk_valid),
    .lk_o            (lk),
    .t2_hit_i        (t2_hit),
    .credit_ret_i    (credit_ret)
  );

  cvt_vtlb #(
    .Cfg(Cfg)
  ) u_vtlb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lk_valid_i  (lk_valid),
    .lk_i        (lk),
    .gen_ctx_i   (gen_ctx),
    .gen_tlb_ok_i(gen_tlb_ok),
    .rsp_valid_o (t2_valid),
    .rsp_o       (t2),
    .fill_valid_i(vtlb_fill_valid),
    .fill_i      (vtlb_fill),
    .fence_mark_i(fence_mark),
    .fence_cmd_i (fence_cmd)
  );

  cvt_miss_tracker #(
    .Cfg(Cfg)
  ) u_miss_tracker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .t2_valid_i       (t2_valid),
    .t2_i             (t2),
    .m_wr_valid_o     (m_wr_valid),
    .m_wr_o           (m_wr),
    .credit_ret_o     (credit_ret),
    .res_valid_o      (res_valid),
    .res_o            (res),
    .vtlb_fill_valid_o(vtlb_fill_valid),
    .vtlb_fill_o      (vtlb_fill),
    .stlb_req_valid_o (stlb_req_valid),
    .stlb_req_o       (stlb_req),
    .stlb_req_ready_i (stlb_req_ready),
    .stlb_rsp_valid_i (stlb_rsp_valid),
    .stlb_rsp_i       (stlb_rsp),
    .stlb_fill_valid_o(stlb_fill_valid),
    .stlb_fill_o      (stlb_fill),
    .walk_req_valid_o (walk_req_valid),
    .walk_req_o       (walk_req),
    .walk_req_ready_i (walk_req_ready),
    .walk_rsp_valid_i (walk_rsp_valid),
    .walk_rsp_i       (walk_rsp),
    .walk_rsp_ready_o (walk_rsp_ready),
    .kill_o           (kill),
    .trk_pending_i    (trk_pending),
    .grant_valid_i    (grant_valid),
    .grant_trk_i      (grant_trk),
    .gen_ctx_i        (gen_ctx),
    .gen_tlb_ok_i     (gen_tlb_ok),
    .gen_fill_ok_i    (gen_fill_ok),
    .gen_release_i    (gen_release),
    .fence_mark_i     (fence_mark),
    .fence_cmd_i      (fence_cmd)
  );

  cvt_stlb #(
    .Cfg(Cfg)
  ) u_stlb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_valid_i  (stlb_req_valid),
    .req_i        (stlb_req),
    .req_ready_o  (stlb_req_ready),
    .rsp_valid_o  (stlb_rsp_valid),
    .rsp_o        (stlb_rsp),
    .kill_i       (kill),
    .fill_valid_i (stlb_fill_valid),
    .fill_i       (stlb_fill),
    .fence_mark_i (fence_mark),
    .fence_cmd_i  (fence_cmd),
    .fence_done_o (stlb_fence_done)
  );

  cvt_page_walker #(
    .Cfg      (Cfg),
    .mem_req_t(mem_req_t),
    .mem_rsp_t(mem_rsp_t)
  ) u_page_walker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_valid_i    (walk_req_valid),
    .req_i          (walk_req),
    .req_ready_o    (walk_req_ready),
    .rsp_valid_o    (walk_rsp_valid),
    .rsp_o          (walk_rsp),
    .rsp_ready_i    (walk_rsp_ready),
    .kill_i         (kill),
    .grant_valid_i  (grant_valid),
    .grant_trk_i    (grant_trk),
    .gen_ctx_i      (gen_ctx),
    .gen_tlb_ok_i   (gen_tlb_ok),
    .gen_fill_ok_i  (gen_fill_ok),
    .fence_mark_i   (fence_mark),
    .fence_cmd_i    (fence_cmd),
    .mem_req_valid_o(mem_req_valid_o),
    .mem_req_o      (mem_req_o),
    .mem_req_ready_i(mem_req_ready_i),
    .mem_rsp_valid_i(mem_rsp_valid_i),
    .mem_rsp_i      (mem_rsp_i),
    .mem_rsp_ready_o(mem_rsp_ready_o)
  );

  cvt_fault_unit #(
    .Cfg     (Cfg),
    .result_t(result_t),
    .fault_t (fault_t)
  ) u_fault_unit (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .alloc_valid_i  (sb_alloc_valid),
    .alloc_i        (sb_alloc),
    .alloc_ready_o  (sb_alloc_ready),
    .alloc_idx_o    (sb_alloc_idx),
    .t2_valid_i     (t2_valid),
    .t2_i           (t2),
    .m_wr_valid_i   (m_wr_valid),
    .m_wr_i         (m_wr),
    .res_valid_i    (res_valid),
    .res_i          (res),
    .gen_ctx_i      (gen_ctx),
    .result_valid_o (result_valid_o),
    .result_o       (result_o),
    .result_ready_i (result_ready_i),
    .fault_valid_o  (fault_valid_o),
    .fault_o        (fault_o),
    .fault_ready_i  (fault_ready_i),
    .tag_squash_o   (tag_squash),
    .tag_done_o     (tag_done),
    .trap_window_o  (trap_window),
    .trk_pending_o  (trk_pending),
    .grant_valid_o  (grant_valid),
    .grant_trk_o    (grant_trk)
  );

endmodule
