module cvt_page_walker
  import cvt_pkg::*;
#(
    parameter cvt_cfg_t Cfg = CvtDefaultCfg,
    parameter type mem_req_t = cvt_pkg::mem_req_t,
    parameter type mem_rsp_t = cvt_pkg::mem_rsp_t
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     req_valid_i,
    input  walk_req_t                req_i,
    output logic                     req_ready_o,
    output logic                     rsp_valid_o,
    output walk_rsp_t                rsp_o,
    input  logic                     rsp_ready_i,
    input  logic       [ MaxTrk-1:0] kill_i,
    input  logic                     grant_valid_i,
    input  trk_t                     grant_trk_i,
    input  gen_ctx_t   [NumGens-1:0] gen_ctx_i,
    input  logic       [NumGens-1:0] gen_tlb_ok_i,
    input  logic       [NumGens-1:0] gen_fill_ok_i,
    input  logic                     fence_mark_i,
    input  fence_cmd_t               fence_cmd_i,
    output logic                     mem_req_valid_o,
    output mem_req_t                 mem_req_o,
    input  logic                     mem_req_ready_i,
    input  logic                     mem_rsp_valid_i,
    input  mem_rsp_t                 mem_rsp_i,
    output logic                     mem_rsp_ready_o
);

  localparam int unsigned Slots = Cfg.walk_slots;

  typedef logic [1:0] level_t;

  typedef enum logic [2:0] {
    SlotFree  = 3'd0,
    SlotStart = 3'd1,
    SlotIssue = 3'd2,
    SlotWait  = 3'd3,
    SlotCheck = 3'd4,
    SlotDone  = 3'd5
  } slot_state_e;

  function automatic pa_t pte_address(ppn_t ppn, vpn_t vpn, level_t level);
    logic [8:0] index;
    case (level)
      2'd0:    index = vpn[8:0];
      2'd1:    index = vpn[17:9];
      2'd2:    index = vpn[26:18];
      default: index = vpn[35:27];
    endcase
    return {ppn, index, 3'b000};
  endfunction

  function automatic walk_tag_t round_robin(logic [Slots-1:0] request, walk_tag_t pointer);
    walk_tag_t choice;
    logic      found;
    choice = '0;
    found  = 1'b0;
    for (int unsigned i = 0; i < Slots; i++) begin
      if (!found && request[i] && walk_tag_t'(i) >= pointer) begin
        choice = walk_tag_t'(i);
        found  = 1'b1;
      end
    end
    for (int unsigned i = 0; i < Slots; i++) begin
      if (!found && request[i]) begin
        choice = walk_tag_t'(i);
        found  = 1'b1;
      end
    end
    return choice;
  endfunction

  function automatic walk_tag_t next_pointer(walk_tag_t slot);
    return (slot == walk_tag_t'(Slots - 1)) ? '0 : slot + 1'b1;
  endfunction

  // slot registers
  slot_state_e             state_q    [Slots];
  logic        [Slots-1:0] stale_q;
  trk_t                    trk_q      [Slots];
  vpn_t                    vpn_q      [Slots];
  logic        [Slots-1:0] gen_q;
  level_t                  level_q    [Slots];
  logic        [Slots-1:0] global_q;
  mem_op_e                 op_q       [Slots];
  logic        [Slots-1:0] dirty_q;
  pa_t                     addr_q     [Slots];
  pte_t                    pte_q      [Slots];
  res_t                    res_q      [Slots];

  logic        [Slots-1:0] slot_free;
  logic        [Slots-1:0] slot_issue;
  logic        [Slots-1:0] slot_done;

  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      slot_free[i]  = state_q[i] == SlotFree;
      slot_issue[i] = state_q[i] == SlotIssue && !stale_q[i];
      slot_done[i]  = state_q[i] == SlotDone && !kill_i[trk_q[i]];
    end
  end

  // walk start
  logic      start_valid_q;
  logic      start_stale_q;
  trk_t      start_trk_q;
  vpn_t      start_vpn_q;
  logic      start_gen_q;
  walk_tag_t start_slot_q;
  asid_t     start_asid_q;
  ppn_t      start_root_q;
  logic      start_sv48_q;

  walk_tag_t free_slot;
  logic      accept;
  logic      advance;
  logic      start_kill;

  always_comb begin
    free_slot = '0;
    for (int i = int'(Slots) - 1; i >= 0; i--) begin
      if (slot_free[i]) free_slot = walk_tag_t'(i);
    end
  end

  assign req_ready_o = rst_ni && !fence_mark_i && (|slot_free);
  assign accept      = req_valid_i && req_ready_o;
  assign advance     = start_valid_q && !fence_mark_i;
  assign start_kill  = start_stale_q || kill_i[start_trk_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_valid_q <= 1'b0;
      start_stale_q <= 1'b0;
    end else if (accept) begin
      start_valid_q <= 1'b1;
      start_stale_q <= kill_i[req_i.trk];
    end else if (advance) begin
      start_valid_q <= 1'b0;
    end else begin
      start_stale_q <= start_valid_q && start_kill;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      start_trk_q  <= req_i.trk;
      start_vpn_q  <= req_i.vpn;
      start_gen_q  <= req_i.gen;
      start_slot_q <= free_slot;
      start_asid_q <= gen_ctx_i[req_i.gen].asid;
      start_root_q <= gen_ctx_i[req_i.gen].root_ppn;
      start_sv48_q <= Cfg.sv48 && gen_ctx_i[req_i.gen].mode == SatpSv48;
    end
  end

  // walk cache lookup and first address
  // the context is taken at accept to keep the generation mux off the cache compare, which
  // is safe because a generation is rewritten only while released, and that kills the walk
  asid_t      start_asid;
  ppn_t       start_root;
  logic       start_sv48;
  logic       cache_hit;
  level_t     cache_level;
  ppn_t       cache_ppn;
  logic       cache_global;
  level_t     start_level;
  pa_t        start_addr;
  logic       start_global;

  assign start_asid = start_asid_q;
  assign start_root = start_root_q;
  assign start_sv48 = start_sv48_q;

  always_comb begin
    if (cache_hit) begin
      start_level  = cache_level - 1'b1;
      start_addr   = pte_address(cache_ppn, start_vpn_q, cache_level - 1'b1);
      start_global = cache_global;
    end else begin
      start_level  = start_sv48 ? 2'd3 : 2'd2;
      start_addr   = pte_address(start_root, start_vpn_q, start_level);
      start_global = 1'b0;
    end
  end

  // memory requests
  logic      lock_q;
  walk_tag_t lock_slot_q;
  walk_tag_t issue_rr_q;
  walk_tag_t issue_slot;
  logic      issue_fire;

  assign issue_slot      = lock_q ? lock_slot_q : round_robin(slot_issue, issue_rr_q);
  assign mem_req_valid_o = lock_q || (|slot_issue);
  assign issue_fire      = mem_req_valid_o && mem_req_ready_i;

  always_comb begin
    mem_req_o               = '0;
    mem_req_o.tag           = issue_slot;
    mem_req_o.op            = op_q[issue_slot];
    mem_req_o.addr          = addr_q[issue_slot];
    mem_req_o.cmp           = pte_q[issue_slot];
    mem_req_o.swap          = pte_q[issue_slot];
    mem_req_o.swap[PteBitA] = 1'b1;
    mem_req_o.swap[PteBitD] = pte_q[issue_slot][PteBitD] || dirty_q[issue_slot];
  end

  // a request shown without ready keeps its slot on the port, even after a kill
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q      <= 1'b0;
      lock_slot_q <= '0;
      issue_rr_q  <= '0;
    end else begin
      lock_q      <= mem_req_valid_o && !mem_req_ready_i;
      lock_slot_q <= issue_slot;
      if (issue_fire) issue_rr_q <= next_pointer(issue_slot);
    end
  end

  // memory responses
  logic rsp_take;

  assign mem_rsp_ready_o = rst_ni && !fence_mark_i;
  assign rsp_take = mem_rsp_valid_i && mem_rsp_ready_o &&
                    ({1'b0, mem_rsp_i.tag} < (WalkTagW + 1)'(Slots)) &&
                    state_q[mem_rsp_i.tag] == SlotWait;

  logic      check_valid_q;
  walk_tag_t check_slot_q;
  pte_t      check_data_q;
  logic      check_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= rsp_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_take) begin
      check_slot_q <= mem_rsp_i.tag;
      check_data_q <= mem_rsp_i.data;
      check_err_q  <= mem_rsp_i.err;
    end
  end

  // pte check
  walk_tag_t check_slot;
  logic      check_stale;
  logic      check_cas_won;
  pte_t      check_swap;
  pte_t      check_pte;
  priv_e     check_priv;
  logic      check_sum;
  logic      check_mxr;
  logic      check_grant;
  logic      pte_fault;
  logic      pte_next;
  logic      pte_update;
  logic      pte_update_dirty;
  xlate_t    pte_xlate;

  assign check_slot  = check_slot_q;
  assign check_stale = stale_q[check_slot] || kill_i[trk_q[check_slot]];
  assign check_priv  = gen_ctx_i[gen_q[check_slot]].priv;
  assign check_sum   = gen_ctx_i[gen_q[check_slot]].sum;
  assign check_mxr   = gen_ctx_i[gen_q[check_slot]].mxr;
  assign check_grant = grant_valid_i && grant_trk_i == trk_q[check_slot];

  always_comb begin
    check_swap          = pte_q[check_slot];
    check_swap[PteBitA] = 1'b1;
    check_swap[PteBitD] = pte_q[check_slot][PteBitD] || dirty_q[check_slot];
  end

  // a compare-and-swap that lost its race is checked again on the value it returned
  assign check_cas_won = op_q[check_slot] == MemCas && check_data_q == pte_q[check_slot];
  assign check_pte     = check_cas_won ? check_swap : check_data_q;

  cvt_page_walker_check #(
      .Cfg(Cfg)
  ) u_check (
      .pte_i         (check_pte),
      .level_i       (level_q[check_slot]),
      .global_i      (global_q[check_slot]),
      .priv_i        (check_priv),
      .sum_i         (check_sum),
      .mxr_i         (check_mxr),
      .grant_i       (check_grant),
      .fault_o       (pte_fault),
      .next_o        (pte_next),
      .update_o      (pte_update),
      .update_dirty_o(pte_update_dirty),
      .xlate_o       (pte_xlate)
  );

  logic   check_next;
  logic   check_update;
  logic   check_final;
  res_t   check_res;
  level_t check_next_level;
  pa_t    check_next_addr;

  assign check_next = check_valid_q && !check_stale && !check_err_q && pte_next;
  assign check_update = check_valid_q && !check_stale && !check_err_q && pte_update;
  assign check_final = check_valid_q && !check_stale && !check_next && !check_update;

  assign check_next_level = level_q[check_slot] - 1'b1;
  assign check_next_addr = pte_address(
      check_pte[PteBitPpnHi:PteBitPpnLo], vpn_q[check_slot], check_next_level
  );

  always_comb begin
    check_res      = '0;
    check_res.bare = 1'b0;
    if (check_err_q) begin
      check_res.kind = ResAccessFault;
    end else if (pte_fault) begin
      check_res.kind = ResPageFault;
    end else begin
      check_res.kind = ResOk;
      check_res.x    = pte_xlate;
    end
  end

  // result register
  logic      out_valid_q;
  walk_rsp_t out_q;
  logic      out_free;
  walk_tag_t done_rr_q;
  walk_tag_t done_slot;
  logic      done_take;
  logic      direct_take;

  // a result is withdrawn in the cycle its entry is killed, so the tracker never takes it
  assign rsp_valid_o = out_valid_q && !kill_i[out_q.trk];
  assign rsp_o       = out_q;
  assign out_free    = !out_valid_q || kill_i[out_q.trk] || rsp_ready_i;
  assign done_slot   = round_robin(slot_done, done_rr_q);
  assign done_take   = out_free && (|slot_done);
  assign direct_take = out_free && !(|slot_done) && check_final;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      done_rr_q   <= '0;
    end else if (done_take) begin
      out_valid_q <= 1'b1;
      done_rr_q   <= next_pointer(done_slot);
    end else if (direct_take) begin
      out_valid_q <= 1'b1;
    end else if (out_free) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_take) begin
      out_q.trk <= trk_q[done_slot];
      out_q.res <= res_q[done_slot];
    end else if (direct_take) begin
      out_q.trk <= trk_q[check_slot];
      out_q.res <= check_res;
    end
  end

  // walk cache fill, written one cycle after the check
  logic   fill_valid_q;
  level_t fill_level_q;
  vpn_t   fill_vpn_q;
  logic   fill_gen_q;
  trk_t   fill_trk_q;
  logic   fill_global_q;
  ppn_t   fill_ppn_q;
  logic   fill_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
    end else begin
      fill_valid_q <= check_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_next) begin
      fill_level_q  <= level_q[check_slot];
      fill_vpn_q    <= vpn_q[check_slot];
      fill_gen_q    <= gen_q[check_slot];
      fill_trk_q    <= trk_q[check_slot];
      fill_global_q <= global_q[check_slot] || check_pte[PteBitG];
      fill_ppn_q    <= check_pte[PteBitPpnHi:PteBitPpnLo];
    end
  end

  // a fill that falls in the fence mark cycle is dropped, which loses an entry but never
  // keeps one the fence covers
  assign fill_write = fill_valid_q && gen_fill_ok_i[fill_gen_q] && !fence_mark_i &&
                      !kill_i[fill_trk_q];

  satp_mode_e fill_mode;
  asid_t      fill_asid;
  assign fill_mode = gen_ctx_i[fill_gen_q].mode;
  assign fill_asid = gen_ctx_i[fill_gen_q].asid;

  cvt_page_walker_cache #(
      .Cfg(Cfg)
  ) u_cache (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_valid_i(start_valid_q && gen_tlb_ok_i[start_gen_q]),
      .lookup_vpn_i  (start_vpn_q),
      .lookup_sv48_i (start_sv48),
      .lookup_asid_i (start_asid),
      .hit_o         (cache_hit),
      .hit_level_o   (cache_level),
      .hit_ppn_o     (cache_ppn),
      .hit_global_o  (cache_global),
      .fill_valid_i  (fill_write),
      .fill_level_i  (fill_level_q),
      .fill_vpn_i    (fill_vpn_q),
      .fill_sv48_i   (Cfg.sv48 && fill_mode == SatpSv48),
      .fill_asid_i   (fill_asid),
      .fill_global_i (fill_global_q),
      .fill_ppn_i    (fill_ppn_q),
      .fence_mark_i  (fence_mark_i),
      .fence_cmd_i   (fence_cmd_i)
  );

  // slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < Slots; i++) state_q[i] <= SlotFree;
      stale_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Slots; i++) begin
        stale_q[i] <= !slot_free[i] && (stale_q[i] || kill_i[trk_q[i]]);
        case (state_q[i])
          SlotFree: begin
            if (accept && free_slot == walk_tag_t'(i)) state_q[i] <= SlotStart;
          end
          SlotStart: begin
            if (advance && start_slot_q == walk_tag_t'(i)) begin
              state_q[i] <= start_kill ? SlotFree : SlotIssue;
              stale_q[i] <= 1'b0;
            end
          end
          SlotIssue: begin
            if (issue_fire && issue_slot == walk_tag_t'(i)) begin
              state_q[i] <= SlotWait;
            end else if (stale_q[i] && !(lock_q && lock_slot_q == walk_tag_t'(i))) begin
              state_q[i] <= SlotFree;
            end
          end
          SlotWait: begin
            if (rsp_take && mem_rsp_i.tag == walk_tag_t'(i)) state_q[i] <= SlotCheck;
          end
          SlotCheck: begin
            if (check_stale) state_q[i] <= SlotFree;
            else if (check_next || check_update) state_q[i] <= SlotIssue;
            else if (direct_take) state_q[i] <= SlotFree;
            else state_q[i] <= SlotDone;
          end
          SlotDone: begin
            if (kill_i[trk_q[i]] || (done_take && done_slot == walk_tag_t'(i))) begin
              state_q[i] <= SlotFree;
            end
          end
          default: state_q[i] <= SlotFree;
        endcase
      end
    end
  end

  // slot data
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Slots; i++) begin
      if (advance && start_slot_q == walk_tag_t'(i)) begin
        trk_q[i]    <= start_trk_q;
        vpn_q[i]    <= start_vpn_q;
        gen_q[i]    <= start_gen_q;
        level_q[i]  <= start_level;
        global_q[i] <= start_global;
        op_q[i]     <= MemRead;
        dirty_q[i]  <= 1'b0;
        addr_q[i]   <= start_addr;
      end
      if (check_valid_q && check_slot == walk_tag_t'(i)) begin
        res_q[i] <= check_res;
        if (check_next) begin
          level_q[i]  <= check_next_level;
          global_q[i] <= global_q[i] || check_pte[PteBitG];
          op_q[i]     <= MemRead;
          addr_q[i]   <= check_next_addr;
        end
        if (check_update) begin
          op_q[i]    <= MemCas;
          pte_q[i]   <= check_pte;
          dirty_q[i] <= pte_update_dirty;
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic assert_off;
  assign assert_off = !rst_ni;

  logic [Slots-1:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Slots; i++) begin
        if (issue_fire && issue_slot == walk_tag_t'(i)) outstanding_q[i] <= 1'b1;
        else if (rsp_take && mem_rsp_i.tag == walk_tag_t'(i)) outstanding_q[i] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (assert_off)
                   mem_req_valid_o && !mem_req_ready_i |=> mem_req_valid_o && $stable(
      mem_req_o
  ))
  else $error("memory request dropped or changed before ready");

  assert property (@(posedge clk_i) disable iff (assert_off)
                   rsp_valid_o && !rsp_ready_i |=>
                   $stable(
      rsp_o
  ) && (rsp_valid_o || kill_i[rsp_o.trk]))
  else $error("walk result dropped or changed before ready");

  assert property (@(posedge clk_i) disable iff (assert_off)
                   issue_fire |-> ({1'b0, mem_req_o.tag} < (WalkTagW + 1)'(Slots)) &&
                   !outstanding_q[mem_req_o.tag])
  else $error("memory request on a slot with a request outstanding");

  assert property (@(posedge clk_i) disable iff (assert_off)
                   rsp_take |-> outstanding_q[mem_rsp_i.tag])
  else $error("memory response taken without a request outstanding");

  assert property (@(posedge clk_i) disable iff (assert_off)
                   fence_mark_i |-> !fill_write && !accept && !advance && !rsp_take)
  else $error("walk started, response taken or walk cache written in the fence mark cycle");

  assert property (@(posedge clk_i) disable iff (assert_off)
                   check_valid_q |-> state_q[check_slot] == SlotCheck)
  else $error("pte check on a slot that is not waiting for it");
`endif

endmodule
