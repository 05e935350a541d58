// the wrappers sample the reset in their assumptions as well as in their models
/* verilator lint_off SYNCASYNCNET */
module cvt_fence_fill_formal
  import cvt_pkg::*;
#(
    localparam int unsigned Ports = 2,
    localparam int unsigned PageW = 3
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               ctx_valid_i,
    input logic                               ctx_sv48_i,
    input logic                               ctx_asid_i,
    input logic                               ctx_root_i,
    input priv_e                              ctx_priv_i,
    input logic                               ctx_sum_i,
    input logic                               ctx_mxr_i,
    input logic                               fence_valid_i,
    input logic                               fence_rs1_i,
    input logic                               fence_rs2_i,
    input logic      [  PageW-1:0]            fence_page_i,
    input logic                               fence_asid_i,
    input logic      [NumTags-1:0]            tag_active_i,
    input logic      [NumTags-1:0]            tag_gen_i,
    input logic      [  Ports-1:0]            issue_valid_i,
    input logic      [  Ports-1:0]            issue_store_i,
    input logic      [  Ports-1:0][PageW-1:0] issue_page_i,
    input logic                               issue_gen_i,
    input logic      [ MaxTrk-1:0]            trk_pending_i,
    input logic                               grant_valid_i,
    input trk_t                               grant_trk_i,
    input logic                               mem_req_ready_i,
    input logic                               mem_rsp_valid_i,
    input walk_tag_t                          mem_rsp_tag_i,
    input logic      [        9:0]            mem_rsp_flags_i,
    input logic      [        1:0]            mem_rsp_ppn_i,
    input logic                               mem_rsp_err_i
);

  localparam cvt_cfg_t Cfg = '{
      lanes: 2,
      lookup_ports: Ports,
      vtlb_entries: 4,
      stlb_sets: 4,
      stlb_ways: 4,
      sp_entries: 2,
      trk_entries: 4,
      walk_slots: 2,
      wc_entries: 2,
      sb_entries: 4,
      asid_width: 16,
      sv48: 1'b1,
      napot: 1'b1,
      hw_ad: 1'b1
  };
  localparam int unsigned Entries = Cfg.trk_entries;
  localparam int unsigned Slots = Cfg.walk_slots;
  localparam int unsigned CountW = $clog2(NumPorts + 1);

  // a page code selects the low two index bits and one bit of the level 1 index
  function automatic vpn_t page_vpn(logic [PageW-1:0] page);
    vpn_t vpn;
    vpn = '0;
    vpn[1:0] = page[1:0];
    vpn[9] = page[2];
    return vpn;
  endfunction

  // context and fence control
  ctx_t                      ctx;
  logic                      ctx_ready;
  fence_t                    fence;
  logic                      fence_ready;
  logic                      fence_ack;
  gen_ctx_t   [ NumGens-1:0] gen_ctx;
  logic                      cur_gen;
  logic       [ NumGens-1:0] gen_tlb_ok;
  logic       [ NumGens-1:0] gen_fill_ok;
  logic       [ NumGens-1:0] gen_release;
  logic                      fence_busy;
  logic                      fence_mark;
  fence_cmd_t                fence_cmd;
  logic                      stlb_fence_done;

  // lookups
  logic       [NumPorts-1:0] lk_valid;
  lookup_t    [NumPorts-1:0] lk;
  logic       [NumPorts-1:0] t2_valid;
  vtlb_rsp_t  [NumPorts-1:0] t2;
  logic       [ CreditW-1:0] credit_ret;

  // miss tracker outputs
  logic       [NumPorts-1:0] m_wr_valid;
  slot_wr_t   [NumPorts-1:0] m_wr;
  logic                      res_valid;
  resolve_t                  res;
  logic       [  MaxTrk-1:0] kill;
  logic                      vtlb_fill_valid;
  vtlb_fill_t                vtlb_fill;
  logic                      stlb_fill_valid;
  stlb_fill_t                stlb_fill;

  // shared tlb and walker
  logic                      stlb_req_valid;
  stlb_req_t                 stlb_req;
  logic                      stlb_req_ready;
  logic                      stlb_rsp_valid;
  stlb_rsp_t                 stlb_rsp;
  logic                      walk_req_valid;
  walk_req_t                 walk_req;
  logic                      walk_req_ready;
  logic                      walk_rsp_valid;
  walk_rsp_t                 walk_rsp;
  logic                      walk_rsp_ready;
  logic                      mem_req_valid;
  mem_req_t                  mem_req;
  mem_rsp_t                  mem_rsp;
  logic                      mem_rsp_ready;

  // reset in the first cycle; the formal flow starts this register from its declared value
  /* verilator lint_off PROCASSINIT */
  logic                      started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // context and fence requests, held until taken
  logic   ctx_wait_q;
  ctx_t   ctx_held_q;
  logic   fence_wait_q;
  fence_t fence_held_q;

  always_comb begin
    ctx          = '0;
    ctx.mode     = ctx_sv48_i ? SatpSv48 : SatpSv39;
    ctx.asid     = asid_t'(ctx_asid_i);
    ctx.root_ppn = ppn_t'(ctx_root_i);
    ctx.priv     = ctx_priv_i;
    ctx.sum      = ctx_sum_i;
    ctx.mxr      = ctx_mxr_i;
    fence        = '0;
    fence.rs1_nz = fence_rs1_i;
    fence.va     = va_t'(page_vpn(fence_page_i)) << PgOffW;
    fence.rs2_nz = fence_rs2_i;
    fence.asid   = asid_t'(fence_asid_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_wait_q   <= 1'b0;
      fence_wait_q <= 1'b0;
    end else begin
      ctx_wait_q   <= ctx_valid_i && !ctx_ready;
      fence_wait_q <= fence_valid_i && !fence_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    ctx_held_q   <= ctx;
    fence_held_q <= fence;
  end

  always_comb begin
    if (rst_ni) begin
      assume (ctx_priv_i != 2'd2);
      if (ctx_wait_q) assume (ctx_valid_i && ctx == ctx_held_q);
      if (fence_wait_q) assume (fence_valid_i && fence == fence_held_q);
    end
  end

  cvt_ctx_fence #(
      .Cfg(Cfg)
  ) u_ctx_fence (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ctx_valid_i      (ctx_valid_i),
      .ctx_i            (ctx),
      .ctx_ready_o      (ctx_ready),
      .fence_valid_i    (fence_valid_i),
      .fence_i          (fence),
      .fence_ready_o    (fence_ready),
      .fence_ack_o      (fence_ack),
      .tag_active_i     (tag_active_i),
      .tag_gen_i        (tag_gen_i),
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

  // front end lookups at E2, within the credits and of one busy generation
  logic [CreditW-1:0] credit_q;
  logic [ CountW-1:0] issue_count;
  logic [ CountW-1:0] hit_count;
  logic               gen_busy;

  always_comb begin
    issue_count = '0;
    hit_count   = '0;
    for (int unsigned p = 0; p < Ports; p++) begin
      issue_count += CountW'(issue_valid_i[p]);
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      hit_count += CountW'(t2_valid[p] && t2[p].hit);
    end
    gen_busy = 1'b0;
    for (int unsigned t = 0; t < NumTags; t++) begin
      if (tag_active_i[t] && tag_gen_i[t] == issue_gen_i) gen_busy = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(Entries);
    end else begin
      credit_q <= credit_q - CreditW'(issue_count) + CreditW'(hit_count) + credit_ret;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (CreditW'(issue_count) <= credit_q);
      if (|issue_valid_i) assume (gen_busy);
      if (&issue_valid_i) assume (issue_page_i[0] != issue_page_i[1]);
      assume ({1'b0, grant_trk_i} < (TrkW + 1)'(Entries));
    end
  end

  always_comb begin
    lk_valid = '0;
    lk       = '0;
    for (int unsigned p = 0; p < Ports; p++) begin
      lk_valid[p] = issue_valid_i[p];
      lk[p].vpn   = page_vpn(issue_page_i[p]);
      lk[p].gen   = issue_gen_i;
      lk[p].store = issue_store_i[p];
      lk[p].slot  = slot_t'(p);
    end
  end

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
      .trk_pending_i    (trk_pending_i),
      .grant_valid_i    (grant_valid_i),
      .grant_trk_i      (grant_trk_i),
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
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (stlb_req_valid),
      .req_i       (stlb_req),
      .req_ready_o (stlb_req_ready),
      .rsp_valid_o (stlb_rsp_valid),
      .rsp_o       (stlb_rsp),
      .kill_i      (kill),
      .fill_valid_i(stlb_fill_valid),
      .fill_i      (stlb_fill),
      .fence_mark_i(fence_mark),
      .fence_cmd_i (fence_cmd),
      .fence_done_o(stlb_fence_done)
  );

  // memory answers only outstanding requests and holds a response until it is taken
  logic     [Slots-1:0] outstanding_q;
  logic                 rsp_wait_q;
  mem_rsp_t             rsp_held_q;

  always_comb begin
    mem_rsp                      = '0;
    mem_rsp.tag                  = mem_rsp_tag_i;
    mem_rsp.err                  = mem_rsp_err_i;
    mem_rsp.data[9:0]            = mem_rsp_flags_i;
    mem_rsp.data[PteBitPpnLo+:2] = mem_rsp_ppn_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      rsp_wait_q    <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < Slots; i++) begin
        if (mem_req_valid && mem_req_ready_i && mem_req.tag == walk_tag_t'(i)) begin
          outstanding_q[i] <= 1'b1;
        end else if (mem_rsp_valid_i && mem_rsp_ready && mem_rsp.tag == walk_tag_t'(i)) begin
          outstanding_q[i] <= 1'b0;
        end
      end
      rsp_wait_q <= mem_rsp_valid_i && !mem_rsp_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_held_q <= mem_rsp;
  end

  always_comb begin
    if (rst_ni && mem_rsp_valid_i) begin
      assume ({1'b0, mem_rsp_tag_i} < (WalkTagW + 1)'(Slots));
      assume (outstanding_q[mem_rsp_tag_i[0]]);
    end
    if (rst_ni && rsp_wait_q) assume (mem_rsp_valid_i && mem_rsp == rsp_held_q);
  end

  cvt_page_walker #(
      .Cfg(Cfg)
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
      .grant_valid_i  (grant_valid_i),
      .grant_trk_i    (grant_trk_i),
      .gen_ctx_i      (gen_ctx),
      .gen_tlb_ok_i   (gen_tlb_ok),
      .gen_fill_ok_i  (gen_fill_ok),
      .fence_mark_i   (fence_mark),
      .fence_cmd_i    (fence_cmd),
      .mem_req_valid_o(mem_req_valid),
      .mem_req_o      (mem_req),
      .mem_req_ready_i(mem_req_ready_i),
      .mem_rsp_valid_i(mem_rsp_valid_i),
      .mem_rsp_i      (mem_rsp),
      .mem_rsp_ready_o(mem_rsp_ready)
  );

  cvt_fence_fill_props #(
      .Cfg(Cfg)
  ) u_props (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fence_mark_i     (fence_mark),
      .fence_cmd_i      (fence_cmd),
      .gen_ctx_i        (gen_ctx),
      .stlb_req_valid_i (stlb_req_valid),
      .stlb_req_i       (stlb_req),
      .stlb_req_ready_i (stlb_req_ready),
      .stlb_rsp_valid_i (stlb_rsp_valid),
      .stlb_rsp_i       (stlb_rsp),
      .walk_req_valid_i (walk_req_valid),
      .walk_req_i       (walk_req),
      .walk_req_ready_i (walk_req_ready),
      .walk_rsp_valid_i (walk_rsp_valid),
      .walk_rsp_i       (walk_rsp),
      .walk_rsp_ready_i (walk_rsp_ready),
      .res_valid_i      (res_valid),
      .res_i            (res),
      .m_wr_valid_i     (m_wr_valid),
      .m_wr_i           (m_wr),
      .vtlb_fill_valid_i(vtlb_fill_valid),
      .stlb_fill_valid_i(stlb_fill_valid),
      .walk_slot        (u_page_walker.free_slot),
      .check_valid      (u_page_walker.check_valid_q),
      .check_slot       (u_page_walker.check_slot_q),
      .done_take        (u_page_walker.done_take),
      .done_slot        (u_page_walker.done_slot),
      .direct_take      (u_page_walker.direct_take),
      .cache_fill       (u_page_walker.fill_write)
  );

  // helper invariants for the induction
  localparam logic [2:0] EntryFlight = 3'd1;
  localparam logic [2:0] EntryWalking = 3'd3;
  localparam logic [2:0] EntryWaitHead = 3'd4;
  localparam logic [2:0] EntryResolving = 3'd5;
  localparam logic [2:0] SlotStart = 3'd1;
  localparam logic [2:0] SlotCheck = 3'd4;

  logic  [MaxTrk-1:0] walking;
  logic  [MaxTrk-1:0] in_flight;
  asid_t [MaxTrk-1:0] entry_asid;
  logic  [ Slots-1:0] slot_live;
  logic  [ Slots-1:0] slot_in_start;
  logic  [ Slots-1:0] slot_in_check;
  trk_t  [ Slots-1:0] slot_trk;
  logic               start_live;
  logic               out_valid;
  trk_t               out_trk;
  logic               stlb_s1;
  logic               stlb_s2;
  trk_t               stlb_s1_trk;
  trk_t               stlb_s2_trk;
  asid_t              stlb_s1_asid;

  always_comb begin
    walking    = '0;
    in_flight  = '0;
    entry_asid = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      walking[e] = u_miss_tracker.valid_q[e] && u_miss_tracker.state_q[e] == EntryWalking;
      in_flight[e] = u_miss_tracker.valid_q[e] && u_miss_tracker.state_q[e] == EntryFlight;
      entry_asid[e] = gen_ctx[u_miss_tracker.key_q[e].gen].asid;
    end
    for (int unsigned s = 0; s < Slots; s++) begin
      slot_in_start[s] = u_page_walker.state_q[s] == SlotStart;
      slot_in_check[s] = u_page_walker.state_q[s] == SlotCheck;
      slot_live[s] = u_page_walker.state_q[s] > SlotStart && !u_page_walker.stale_q[s];
      slot_trk[s] = u_page_walker.trk_q[s];
    end
    start_live   = u_page_walker.start_valid_q && !u_page_walker.start_stale_q;
    out_valid    = u_page_walker.out_valid_q;
    out_trk      = u_page_walker.out_q.trk;
    stlb_s1      = u_stlb.s1_lookup_q;
    stlb_s2      = u_stlb.s2_lookup_q;
    stlb_s1_trk  = u_stlb.s1_req_q.trk;
    stlb_s2_trk  = u_stlb.s2_req_q.trk;
    stlb_s1_asid = u_stlb.s1_req_q.asid;
  end

  always_comb begin
    if (rst_ni) begin
      // walker structure
      for (int unsigned s = 0; s < Slots; s++) begin
        assert (u_page_walker.state_q[s] <= 3'd5);
        assert (outstanding_q[s] == (u_page_walker.state_q[s] == 3'd3));
        assert (!slot_in_start[s] ||
                (u_page_walker.start_valid_q && u_page_walker.start_slot_q == walk_tag_t'(s)));
        assert (!slot_in_check[s] ||
                (u_page_walker.check_valid_q && u_page_walker.check_slot_q == walk_tag_t'(s)));
      end
      if (u_page_walker.start_valid_q) begin
        assert (u_page_walker.start_slot_q < walk_tag_t'(Slots));
        assert (slot_in_start[u_page_walker.start_slot_q[0]]);
      end
      if (u_page_walker.lock_q) begin
        assert (u_page_walker.lock_slot_q < walk_tag_t'(Slots));
        assert (u_page_walker.state_q[u_page_walker.lock_slot_q[0]] == 3'd2);
      end
      if (u_page_walker.check_valid_q) begin
        assert (u_page_walker.check_slot_q < walk_tag_t'(Slots));
        assert (slot_in_check[u_page_walker.check_slot_q[0]]);
      end

      // a live walk belongs to a walking entry of the recorded address space
      if (start_live) begin
        assert (!u_props.slot_stale_q[u_page_walker.start_slot_q[0]]);
        assert (walking[u_page_walker.start_trk_q]);
        assert (entry_asid[u_page_walker.start_trk_q] ==
                u_props.slot_asid_q[u_page_walker.start_slot_q[0]]);
      end
      for (int unsigned s = 0; s < Slots; s++) begin
        if (slot_live[s]) begin
          assert (!u_props.slot_stale_q[s]);
          assert (walking[slot_trk[s]]);
          assert (entry_asid[slot_trk[s]] == u_props.slot_asid_q[s]);
        end
      end
      if (out_valid) begin
        assert (!u_props.out_stale_q);
        assert (walking[out_trk]);
        assert (entry_asid[out_trk] == u_props.out_asid_q);
      end
      if (u_page_walker.fill_valid_q) assert (!u_props.wc_stale_q);

      // one live walk per entry
      for (int unsigned s = 0; s < Slots; s++) begin
        if (slot_live[s] && start_live) assert (slot_trk[s] != u_page_walker.start_trk_q);
        if (slot_live[s] && out_valid) assert (slot_trk[s] != out_trk);
        for (int unsigned r = s + 1; r < Slots; r++) begin
          if (slot_live[s] && slot_live[r]) assert (slot_trk[s] != slot_trk[r]);
        end
      end
      if (start_live && out_valid) assert (u_page_walker.start_trk_q != out_trk);

      // shared tlb lookups in flight
      if (stlb_s1) begin
        assert (u_props.stlb_s1_q && u_props.stlb_s1_trk_q == stlb_s1_trk);
        assert (!u_props.stlb_s1_stale_q && u_props.stlb_s1_asid_q == stlb_s1_asid);
        assert (in_flight[stlb_s1_trk] && entry_asid[stlb_s1_trk] == stlb_s1_asid);
      end
      if (stlb_s2) begin
        assert (u_props.stlb_s2_q && u_props.stlb_s2_trk_q == stlb_s2_trk);
        assert (!u_props.stlb_s2_stale_q);
        assert (in_flight[stlb_s2_trk] && entry_asid[stlb_s2_trk] == u_props.stlb_s2_asid_q);
      end
      if (stlb_s1 && stlb_s2) assert (stlb_s1_trk != stlb_s2_trk);

      // lookup groups keep distinct keys, and tracker keys stay unique
      for (int unsigned p = Ports; p < NumPorts; p++) begin
        assert (!t2_valid[p] && !u_miss_tracker.m_valid_q[p]);
      end
      if (t2_valid[0] && t2_valid[1]) begin
        assert (t2[0].lk.vpn != t2[1].lk.vpn && t2[0].lk.gen == t2[1].lk.gen);
      end
      if (u_miss_tracker.m_valid_q[0] && u_miss_tracker.m_valid_q[1]) begin
        assert (u_miss_tracker.m_lk_q[0].vpn != u_miss_tracker.m_lk_q[1].vpn &&
                u_miss_tracker.m_lk_q[0].gen == u_miss_tracker.m_lk_q[1].gen);
      end
      for (int unsigned e = 0; e < Entries; e++) begin
        for (int unsigned f = e + 1; f < Entries; f++) begin
          if (u_miss_tracker.valid_q[e] && u_miss_tracker.valid_q[f]) begin
            assert (u_miss_tracker.key_q[e] != u_miss_tracker.key_q[f]);
          end
        end
      end

      // a held translation is clean and of the entry's address space
      for (int unsigned e = 0; e < Entries; e++) begin
        if (u_miss_tracker.valid_q[e]) begin
          assert (u_miss_tracker.state_q[e] <= EntryResolving);
          if (u_miss_tracker.state_q[e] == EntryResolving ||
              u_miss_tracker.state_q[e] == EntryWaitHead) begin
            assert (!u_props.held_stale_q[e]);
            assert (u_props.held_asid_q[e] == entry_asid[e]);
          end
        end
      end
    end
  end

  // reach of the environment
  logic [Entries-1:0] reissued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reissued_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (fence_mark && kill[e] && walking[e]) begin
          reissued_q[e] <= 1'b1;
        end else if (!u_miss_tracker.valid_q[e]) begin
          reissued_q[e] <= 1'b0;
        end
      end
    end
  end

  logic stale_return;
  logic live_walk_killed;
  logic kept_merge_in_mark;

  always_comb begin
    stale_return = u_page_walker.rsp_take && u_page_walker.stale_q[mem_rsp_tag_i[0]];
    live_walk_killed = fence_mark && start_live && kill[u_page_walker.start_trk_q];
    for (int unsigned s = 0; s < Slots; s++) begin
      if (slot_live[s] && kill[slot_trk[s]] && fence_mark) live_walk_killed = 1'b1;
    end
    kept_merge_in_mark = 1'b0;
    for (int unsigned p = 0; p < Ports; p++) begin
      if (fence_mark && m_wr_valid[p] && !m_wr[p].pending) kept_merge_in_mark = 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (walk_rsp_valid && walk_rsp_ready);
      cover (live_walk_killed);
      cover (stale_return);
      cover (u_page_walker.fill_write);
      cover (vtlb_fill_valid);
      cover (stlb_fill_valid);
      cover (stlb_rsp_valid && stlb_rsp.hit);
      cover (kept_merge_in_mark);
      cover (fence_ack);
      cover (walk_rsp_valid && walk_rsp_ready && reissued_q[walk_rsp.trk[1:0]]);
    end
  end

  // outputs that no property reads
  logic unused;
  assign unused = ^{ctx_ready, fence_ack, cur_gen, fence_busy, mem_req, vtlb_fill, stlb_fill};

endmodule
