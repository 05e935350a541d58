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

`ifndef SYNTHESIS
  // the assertions take the asynchronous reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  localparam int unsigned FenceAckBound = 300;
  localparam int unsigned FenceAgeW = $clog2(FenceAckBound + 1);
  localparam logic [FenceAgeW-1:0] FenceAgeMax = FenceAgeW'(FenceAckBound);
  localparam int unsigned NumElems = 1 << ElemIdxW;

  logic elem_take;
  logic result_take;
  logic fault_take;
  logic fence_take;

  assign elem_take   = elem_valid_i && elem_ready_o;
  assign result_take = result_valid_o && result_ready_i;
  assign fault_take  = fault_valid_o && fault_ready_i;
  assign fence_take  = fence_valid_i && fence_ready_o;

  // instructions seen at the ports
  logic                             beat_open_q;
  logic                             first_beat;
  logic [NumTags-1:0]               tag_open_q;
  logic [NumTags-1:0]               tag_last_q;
  logic [NumTags-1:0][NumElems-1:0] elem_wait_q;

  assign first_beat = elem_take && !beat_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_open_q <= 1'b0;
      tag_open_q  <= '0;
      tag_last_q  <= '0;
      elem_wait_q <= '0;
    end else begin
      if (elem_take) begin
        beat_open_q <= !elem_i.last;
      end

      if (fault_take) begin
        tag_open_q[fault_o.tag] <= 1'b0;
        tag_last_q[fault_o.tag] <= 1'b0;
      end
      if (first_beat) begin
        tag_open_q[elem_i.tag] <= 1'b1;
      end
      if (elem_take && elem_i.last) begin
        tag_last_q[elem_i.tag] <= 1'b1;
      end

      if (result_take) begin
        for (int l = 0; l < NumLanes; l++) begin
          if (result_o.lane[l].valid) begin
            elem_wait_q[result_o.tag][result_o.lane[l].idx] <= 1'b0;
          end
        end
      end
      if (elem_take) begin
        for (int l = 0; l < NumLanes; l++) begin
          if (elem_i.lane[l].active) begin
            elem_wait_q[elem_i.tag][elem_i.lane[l].idx] <= 1'b1;
          end
        end
      end
    end
  end

  // fence in progress
  logic                 fence_open_q;
  logic [FenceAgeW-1:0] fence_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_open_q <= 1'b0;
      fence_age_q  <= '0;
    end else if (fence_take) begin
      fence_open_q <= 1'b1;
      fence_age_q  <= FenceAgeW'(1);
    end else if (fence_ack_o) begin
      fence_open_q <= 1'b0;
    end else if (fence_open_q) begin
      fence_age_q <= fence_age_q + 1'b1;
    end
  end

  // inputs held until taken
  elem_held_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      elem_valid_i && !elem_ready_o |=> elem_valid_i && $stable(elem_i))
  else $error("cvt_top: element beat dropped or changed before it was taken");

  ctx_held_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_i && !ctx_ready_o |=> ctx_valid_i && $stable(ctx_i))
  else $error("cvt_top: context write dropped or changed before it was taken");

  fence_held_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      fence_valid_i && !fence_ready_o |=> fence_valid_i && $stable(fence_i))
  else $error("cvt_top: fence dropped or changed before it was taken");

  mem_rsp_held_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      mem_rsp_valid_i && !mem_rsp_ready_o |=> mem_rsp_valid_i && $stable(mem_rsp_i))
  else $error("cvt_top: memory response dropped or changed before it was taken");

  // outputs held until taken
  result_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o && !result_ready_i |=> result_valid_o && $stable(result_o))
  else $error("cvt_top: result group dropped or changed before it was taken");

  fault_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fault_valid_o && !fault_ready_i |=> fault_valid_o && $stable(fault_o))
  else $error("cvt_top: fault record dropped or changed before it was taken");

  mem_req_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_valid_o && !mem_req_ready_i |=> mem_req_valid_o && $stable(mem_req_o))
  else $error("cvt_top: memory request dropped or changed before it was taken");

  // quiet in reset
  reset_quiet_a :
  assert property (@(posedge clk_i) !rst_ni |->
      !elem_ready_o && !result_valid_o && !fault_valid_o && !ctx_ready_o &&
      !fence_ready_o && !fence_ack_o && !mem_req_valid_o && !mem_rsp_ready_o)
  else $error("cvt_top: valid or ready output high in reset");

  // one acknowledge per fence
  fence_one_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_take |-> !fence_open_q)
  else $error("cvt_top: fence accepted before the previous acknowledge");

  fence_ack_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_ack_o |-> fence_open_q)
  else $error("cvt_top: acknowledge without an accepted fence");

  fence_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fence_open_q && !fence_ack_o |-> fence_age_q < FenceAgeMax)
  else $error("cvt_top: fence not acknowledged within %0d cycles", FenceAckBound);

  // results only for waiting elements of open instructions
  result_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o |-> tag_open_q[result_o.tag])
  else $error("cvt_top: result group for tag %0d with no open instruction", result_o.tag);

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_check
    result_elem_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        result_valid_o && result_o.lane[l].valid |->
        elem_wait_q[result_o.tag][result_o.lane[l].idx])
    else $error("cvt_top: lane %0d answers element %0d of tag %0d, which is not waiting",
                l, result_o.lane[l].idx, result_o.tag);
  end

  // one lane per element in a group
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_unique
    for (genvar k = l + 1; k < NumLanes; k++) begin : g_other_lane
      result_idx_unique_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          result_valid_o && result_o.lane[l].valid && result_o.lane[k].valid |->
          result_o.lane[l].idx != result_o.lane[k].idx)
      else
        $error(
            "cvt_top: lanes %0d and %0d of tag %0d both answer element %0d",
            l,
            k,
            result_o.tag,
            result_o.lane[l].idx
        );
    end
  end

  // the record follows the last group of its instruction
  fault_after_results_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fault_valid_o |-> tag_open_q[fault_o.tag] && tag_last_q[fault_o.tag] &&
      elem_wait_q[fault_o.tag] == '0 && !(result_valid_o && result_o.tag == fault_o.tag))
  else $error("cvt_top: fault record for tag %0d before its last result group", fault_o.tag);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
