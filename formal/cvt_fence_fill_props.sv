module cvt_fence_fill_props
  import cvt_pkg::*;
#(
    parameter cvt_cfg_t Cfg = CvtDefaultCfg,
    localparam int unsigned Slots = Cfg.walk_slots,
    localparam int unsigned Entries = Cfg.trk_entries,
    localparam int unsigned SlotIndexW = (Slots > 1) ? $clog2(Slots) : 1
) (
    // a checker reads only the fields it checks
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      fence_mark_i,
    input fence_cmd_t                fence_cmd_i,
    input gen_ctx_t   [ NumGens-1:0] gen_ctx_i,
    input logic                      stlb_req_valid_i,
    input stlb_req_t                 stlb_req_i,
    input logic                      stlb_req_ready_i,
    input logic                      stlb_rsp_valid_i,
    input stlb_rsp_t                 stlb_rsp_i,
    input logic                      walk_req_valid_i,
    input walk_req_t                 walk_req_i,
    input logic                      walk_req_ready_i,
    input logic                      walk_rsp_valid_i,
    input walk_rsp_t                 walk_rsp_i,
    input logic                      walk_rsp_ready_i,
    input logic                      res_valid_i,
    input resolve_t                  res_i,
    input logic       [NumPorts-1:0] m_wr_valid_i,
    input slot_wr_t   [NumPorts-1:0] m_wr_i,
    input logic                      vtlb_fill_valid_i,
    input logic                      stlb_fill_valid_i,
    input logic       [WalkTagW-1:0] walk_slot,
    input logic                      check_valid,
    input logic       [WalkTagW-1:0] check_slot,
    input logic                      done_take,
    input logic       [WalkTagW-1:0] done_slot,
    input logic                      direct_take,
    input logic                      cache_fill
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic  fence_all;
  asid_t fence_asid;

  assign fence_all  = !fence_cmd_i.asid_valid;
  assign fence_asid = fence_cmd_i.asid;

  function automatic logic fence_covers(logic mark, logic all, asid_t cmd_asid, asid_t asid);
    return mark && (all || cmd_asid == asid);
  endfunction

  // walks in the walker, by slot
  logic              walk_accept;
  asid_t [Slots-1:0] slot_asid_q;
  logic  [Slots-1:0] slot_stale_q;
  logic  [Slots-1:0] slot_stale;

  assign walk_accept = walk_req_valid_i && walk_req_ready_i;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      slot_stale[s] = slot_stale_q[s] ||
          fence_covers(fence_mark_i, fence_all, fence_asid, slot_asid_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_stale_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (walk_accept && walk_slot == WalkTagW'(s)) begin
          slot_stale_q[s] <=
              fence_covers(fence_mark_i, fence_all, fence_asid, gen_ctx_i[walk_req_i.gen].asid);
        end else begin
          slot_stale_q[s] <= slot_stale[s];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < Slots; s++) begin
      if (walk_accept && walk_slot == WalkTagW'(s)) begin
        slot_asid_q[s] <= gen_ctx_i[walk_req_i.gen].asid;
      end
    end
  end

  // walk cache write stage and walk result register
  logic  [SlotIndexW-1:0] check_index;
  logic  [SlotIndexW-1:0] out_index;
  logic                   out_load;
  asid_t                  wc_asid_q;
  logic                   wc_stale_q;
  logic                   wc_stale;
  asid_t                  out_asid_q;
  logic                   out_stale_q;
  logic                   out_stale;

  assign check_index = check_slot[SlotIndexW-1:0];
  assign out_index   = done_take ? done_slot[SlotIndexW-1:0] : check_slot[SlotIndexW-1:0];
  assign out_load    = done_take || direct_take;
  assign wc_stale    = wc_stale_q || fence_covers(fence_mark_i, fence_all, fence_asid, wc_asid_q);
  assign out_stale   = out_stale_q || fence_covers(fence_mark_i, fence_all, fence_asid, out_asid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wc_stale_q  <= 1'b0;
      out_stale_q <= 1'b0;
    end else begin
      wc_stale_q <= check_valid && slot_stale[check_index];
      if (out_load) begin
        out_stale_q <= slot_stale[out_index];
      end else begin
        out_stale_q <= out_stale;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    wc_asid_q <= slot_asid_q[check_index];
    if (out_load) begin
      out_asid_q <= slot_asid_q[out_index];
    end
  end

  // shared tlb lookups, answered two cycles after they are taken
  logic  stlb_s1_q;
  trk_t  stlb_s1_trk_q;
  asid_t stlb_s1_asid_q;
  logic  stlb_s1_stale_q;
  logic  stlb_s2_q;
  trk_t  stlb_s2_trk_q;
  asid_t stlb_s2_asid_q;
  logic  stlb_s2_stale_q;
  logic  stlb_s2_stale;

  assign stlb_s2_stale = stlb_s2_stale_q || fence_covers(
      fence_mark_i, fence_all, fence_asid, stlb_s2_asid_q
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stlb_s1_q <= 1'b0;
      stlb_s2_q <= 1'b0;
      stlb_s1_stale_q <= 1'b0;
      stlb_s2_stale_q <= 1'b0;
    end else begin
      stlb_s1_q <= stlb_req_valid_i && stlb_req_ready_i;
      stlb_s1_stale_q <= fence_covers(fence_mark_i, fence_all, fence_asid, stlb_req_i.asid);
      stlb_s2_q <= stlb_s1_q;
      stlb_s2_stale_q <= stlb_s1_stale_q || fence_covers(
          fence_mark_i, fence_all, fence_asid, stlb_s1_asid_q
      );
    end
  end

  always_ff @(posedge clk_i) begin
    stlb_s1_trk_q  <= stlb_req_i.trk;
    stlb_s1_asid_q <= stlb_req_i.asid;
    stlb_s2_trk_q  <= stlb_s1_trk_q;
    stlb_s2_asid_q <= stlb_s1_asid_q;
  end

  // translation held by each tracker entry
  asid_t [Entries-1:0] held_asid_q;
  logic  [Entries-1:0] held_stale_q;
  logic  [Entries-1:0] held_stale;
  logic  [Entries-1:0] stlb_take;
  logic  [Entries-1:0] walk_take;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      stlb_take[e] = stlb_rsp_valid_i && stlb_rsp_i.hit && stlb_rsp_i.trk == trk_t'(e);
      walk_take[e] = walk_rsp_valid_i && walk_rsp_ready_i && walk_rsp_i.trk == trk_t'(e);
      held_stale[e] = held_stale_q[e] ||
          fence_covers(fence_mark_i, fence_all, fence_asid, held_asid_q[e]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_stale_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (stlb_take[e]) begin
          held_stale_q[e] <= stlb_s2_stale;
        end else if (walk_take[e]) begin
          held_stale_q[e] <= out_stale;
        end else begin
          held_stale_q[e] <= held_stale[e];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (stlb_take[e]) begin
        held_asid_q[e] <= stlb_s2_asid_q;
      end else if (walk_take[e]) begin
        held_asid_q[e] <= out_asid_q;
      end
    end
  end

  // checks
  logic                trk_ok;
  logic                res_stale;
  logic                stlb_rsp_fresh;
  logic                fill_fresh;
  logic [NumPorts-1:0] merge_fresh;

  assign trk_ok = {1'b0, res_i.res_trk} < (TrkW + 1)'(Entries);
  assign res_stale = !trk_ok || held_stale[res_i.res_trk[$clog2(Entries)-1:0]];
  assign stlb_rsp_fresh = stlb_s2_q && stlb_s2_trk_q == stlb_rsp_i.trk && !stlb_s2_stale;
  assign fill_fresh = res_valid_i && !res_stale;

  // a merge in the mark cycle itself may take a kept translation, because its element came
  // before the fence, so the merge check uses the coverage up to the previous cycle
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      merge_fresh[p] = m_wr_i[p].pending || ({1'b0, m_wr_i[p].trk} < (TrkW + 1)'(Entries) &&
                                             !held_stale_q[m_wr_i[p].trk[$clog2(Entries)-1:0]]);
    end
  end

`ifdef FORMAL
  logic merge_ok;

  assign merge_ok = ((m_wr_valid_i & ~merge_fresh) == '0);

  stlb_rsp_fresh_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !stlb_rsp_valid_i || stlb_rsp_fresh);
  walk_rsp_fresh_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !walk_rsp_valid_i || !out_stale);
  resolve_fresh_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !res_valid_i || !res_stale);
  merge_fresh_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_ok);
  vtlb_fill_fresh_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !vtlb_fill_valid_i || fill_fresh);
  stlb_fill_fresh_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !stlb_fill_valid_i || fill_fresh);
  cache_fill_fresh_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cache_fill || !wc_stale);
`else
  stlb_rsp_fresh_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stlb_rsp_valid_i |-> stlb_rsp_fresh)
  else $error("fence fill: shared TLB answer for entry %0d from a covered lookup", stlb_rsp_i.trk);
  walk_rsp_fresh_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_rsp_valid_i |-> !out_stale)
  else $error("fence fill: walk result for entry %0d from a covered walk", walk_rsp_i.trk);
  resolve_fresh_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_i |-> !res_stale)
  else $error("fence fill: entry %0d resolved with a covered translation", res_i.res_trk);
  for (genvar p = 0; p < NumPorts; p++) begin : g_merge
    merge_fresh_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) m_wr_valid_i[p] |-> merge_fresh[p])
    else $error("fence fill: merge on port %0d took a covered translation", p);
  end
  vtlb_fill_fresh_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vtlb_fill_valid_i |-> fill_fresh)
  else $error("fence fill: vector TLB filled from a covered walk or lookup");
  stlb_fill_fresh_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stlb_fill_valid_i |-> fill_fresh)
  else $error("fence fill: shared TLB filled from a covered walk");
  cache_fill_fresh_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cache_fill |-> !wc_stale)
  else $error("fence fill: walk cache written by a covered walk");
`endif

endmodule
