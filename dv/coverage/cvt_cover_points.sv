// verilator lint_off UNUSEDSIGNAL
module cvt_cover_points
  import cvt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic elem_valid_i,
    input logic elem_ready_o,
    input logic result_valid_o,
    input logic result_ready_i,
    input result_t result_o,
    input logic fault_valid_o,
    input logic fault_ready_i,
    input fault_t fault_o,
    input logic ctx_valid_i,
    input logic ctx_ready_o,
    input logic fence_valid_i,
    input logic fence_ready_o,
    input fence_t fence_i,
    input logic mem_req_valid_o,
    input logic mem_req_ready_i,
    input mem_req_t mem_req_o,
    input logic mem_rsp_valid_i,
    input logic mem_rsp_ready_o,
    input mem_rsp_t mem_rsp_i,

    input gen_ctx_t [NumGens-1:0] gen_ctx,
    input logic cur_gen,
    input logic [NumTags-1:0] tag_active,
    input logic [NumTags-1:0] tag_gen,
    input logic trap_window,
    input logic fence_mark,
    input logic [NumPorts-1:0] t2_hit,
    input logic [NumPorts-1:0] m_wr_valid,
    input slot_wr_t [NumPorts-1:0] m_wr,
    input logic [MaxTrk-1:0] trk_pending,
    input logic grant_valid,
    input logic [MaxTrk-1:0] kill,
    input logic stlb_rsp_valid,
    input stlb_rsp_t stlb_rsp,
    input logic stlb_fill_valid,
    input stlb_fill_t stlb_fill
);
  localparam int MemSlots = 1 << WalkTagW;

  logic result_fire;
  logic fault_fire;
  logic fence_fire;
  logic [4:0] size_seen;
  logic straddle_seen;
  logic merge_seen;
  logic [NumTags-1:0] tag_current;
  int outstanding;
  logic out_of_reset;
  logic was_busy;

  assign result_fire = result_valid_o && result_ready_i;
  assign fault_fire  = fault_valid_o && fault_ready_i;
  assign fence_fire  = fence_valid_i && fence_ready_o;
  assign tag_current = tag_active & ~(tag_gen ^{NumTags{cur_gen}});

  // delivered lanes
  always_comb begin
    size_seen = '0;
    straddle_seen = 1'b0;
    for (int i = 0; i < NumLanes; i++) begin
      if (result_o.lane[i].valid && !result_o.lane[i].squash) begin
        size_seen[result_o.lane[i].psize] = 1'b1;
        if (result_o.lane[i].straddle) straddle_seen = 1'b1;
      end
    end
  end

  // slot waits on a page that another slot already waits on
  always_comb begin
    merge_seen = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (m_wr_valid[p] && m_wr[p].pending && trk_pending[m_wr[p].trk]) merge_seen = 1'b1;
    end
  end

  // walker reads in flight, clamped because the testbench sends stray responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(mem_req_valid_o && mem_req_ready_i)
          - ((mem_rsp_valid_i && mem_rsp_ready_o && outstanding > 0) ? 1 : 0);
    end
  end

  // busy before a reset, ignoring the random state ahead of the first reset
  initial begin
    out_of_reset = 1'b0;
    was_busy = 1'b0;
  end

  always @(posedge clk_i) begin
    out_of_reset <= out_of_reset || rst_ni;
    was_busy <= out_of_reset && rst_ni && |tag_active;
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // translations delivered
  cov_page_4k :
  cover property (result_fire && size_seen[PgSize4K]);
  cov_page_64k :
  cover property (result_fire && size_seen[PgSize64K]);
  cov_page_2m :
  cover property (result_fire && size_seen[PgSize2M]);
  cov_page_1g :
  cover property (result_fire && size_seen[PgSize1G]);
  cov_page_512g :
  cover property (result_fire && size_seen[PgSize512G]);
  cov_straddle :
  cover property (result_fire && straddle_seen);
  cov_bare :
  cover property (result_fire && gen_ctx[cur_gen].mode == SatpBare);
  cov_sv48 :
  cover property (result_fire && gen_ctx[cur_gen].mode == SatpSv48);

  // fault records
  cov_complete :
  cover property (fault_fire && fault_o.outcome == OutcomeComplete);
  cov_trap_first :
  cover property (fault_fire && fault_o.outcome == OutcomeTrap && fault_o.idx == '0);
  cov_trap_above_first :
  cover property (fault_fire && fault_o.outcome == OutcomeTrap && fault_o.idx != '0);
  cov_trim :
  cover property (fault_fire && fault_o.outcome == OutcomeTrim);
  cov_flush :
  cover property (fault_fire && fault_o.outcome == OutcomeFlush);
  cov_load_page_fault :
  cover property (fault_fire && fault_o.cause == CauseLoadPage);
  cov_store_page_fault :
  cover property (fault_fire && fault_o.cause == CauseStorePage);
  cov_load_access_fault :
  cover property (fault_fire && fault_o.cause == CauseLoadAccess);
  cov_store_access_fault :
  cover property (fault_fire && fault_o.cause == CauseStoreAccess);
  cov_trap_window_beat :
  cover property (trap_window && elem_valid_i);

  // context and fence
  cov_switch_busy :
  cover property (ctx_valid_i && ctx_ready_o && |tag_current);
  cov_two_generations :
  cover property (|(tag_active & tag_gen) && |(tag_active & ~tag_gen));
  cov_shared_asid :
  cover property (|tag_active && gen_ctx[0].mode != SatpBare && gen_ctx[1].mode != SatpBare
      && gen_ctx[0].asid == gen_ctx[1].asid && gen_ctx[0].root_ppn != gen_ctx[1].root_ppn);
  cov_fence_all :
  cover property (fence_fire && !fence_i.rs1_nz && !fence_i.rs2_nz);
  cov_fence_asid :
  cover property (fence_fire && !fence_i.rs1_nz && fence_i.rs2_nz);
  cov_fence_va :
  cover property (fence_fire && fence_i.rs1_nz && !fence_i.rs2_nz);
  cov_fence_va_asid :
  cover property (fence_fire && fence_i.rs1_nz && fence_i.rs2_nz);
  cov_fence_pending_miss :
  cover property (fence_fire && |trk_pending);
  cov_fence_full_memory :
  cover property (fence_mark && outstanding == MemSlots);
  cov_mark_response :
  cover property (fence_mark && mem_rsp_valid_i);

  // lookups, misses and walks
  cov_vtlb_four_hits :
  cover property (&t2_hit);
  cov_merge :
  cover property (merge_seen);
  cov_stlb_hit :
  cover property (stlb_rsp_valid && stlb_rsp.hit && stlb_rsp.x.psize == PgSize4K);
  cov_stlb_superpage_hit :
  cover property (stlb_rsp_valid && stlb_rsp.hit && stlb_rsp.x.psize != PgSize4K);
  cov_stlb_fill_kept_way :
  cover property (stlb_fill_valid && stlb_fill.way_valid);
  cov_grant :
  cover property (grant_valid);
  cov_kill :
  cover property (|kill);
  cov_memory_full :
  cover property (outstanding == MemSlots);
  cov_cas :
  cover property (mem_req_valid_o && mem_req_ready_i && mem_req_o.op == MemCas);
  cov_memory_error :
  cover property (mem_rsp_valid_i && mem_rsp_ready_o && mem_rsp_i.err);

  // backpressure and reset
  cov_elem_stall :
  cover property (elem_valid_i && !elem_ready_o);
  cov_result_stall :
  cover property (result_valid_o && !result_ready_i);
  cov_fault_stall :
  cover property (fault_valid_o && !fault_ready_i);
  cov_mem_stall :
  cover property (mem_req_valid_o && !mem_req_ready_i);
  cov_reset_traffic :
  cover property (disable iff (1'b0) !rst_ni && was_busy);
endmodule

bind cvt_top cvt_cover_points u_cover_points (.*);
