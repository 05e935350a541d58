module cvt_miss_tracker
  import cvt_pkg::*;
#(
  parameter cvt_cfg_t Cfg = CvtDefaultCfg
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic       [NumPorts-1:0] t2_valid_i,
  input  vtlb_rsp_t  [NumPorts-1:0] t2_i,
  output logic       [NumPorts-1:0] m_wr_valid_o,
  output slot_wr_t   [NumPorts-1:0] m_wr_o,
  output logic       [ CreditW-1:0] credit_ret_o,
  output logic                      res_valid_o,
  output resolve_t                  res_o,
  output logic                      vtlb_fill_valid_o,
  output vtlb_fill_t                vtlb_fill_o,
  output logic                      stlb_req_valid_o,
  output stlb_req_t                 stlb_req_o,
  input  logic                      stlb_req_ready_i,
  input  logic                      stlb_rsp_valid_i,
  input  stlb_rsp_t                 stlb_rsp_i,
  output logic                      stlb_fill_valid_o,
  output stlb_fill_t                stlb_fill_o,
  output logic                      walk_req_valid_o,
  output walk_req_t                 walk_req_o,
  input  logic                      walk_req_ready_i,
  input  logic                      walk_rsp_valid_i,
  input  walk_rsp_t                 walk_rsp_i,
  output logic                      walk_rsp_ready_o,
  output logic       [  MaxTrk-1:0] kill_o,
  input  logic       [  MaxTrk-1:0] trk_pending_i,
  input  logic                      grant_valid_i,
  input  trk_t                      grant_trk_i,
  input  gen_ctx_t   [ NumGens-1:0] gen_ctx_i,
  input  logic       [ NumGens-1:0] gen_tlb_ok_i,
  input  logic       [ NumGens-1:0] gen_fill_ok_i,
  input  logic       [ NumGens-1:0] gen_release_i,
  input  logic                      fence_mark_i,
  input  fence_cmd_t                fence_cmd_i
);

  localparam int unsigned NumEntries = Cfg.trk_entries;
  localparam int unsigned RankW = $clog2(NumPorts + 1);

  typedef enum logic [2:0] {
    StLookupPend   = 3'd0,
    StLookupFlight = 3'd1,
    StWalkPend     = 3'd2,
    StWalking      = 3'd3,
    StWaitHead     = 3'd4,
    StResolving    = 3'd5
  } entry_state_e;

  typedef struct packed {
    vpn_t vpn;
    logic gen;
  } entry_key_t;

  typedef logic [NumEntries-1:0] entry_vec_t;

  function automatic trk_t encode(entry_vec_t onehot);
    trk_t index;
    index = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (onehot[e]) begin
        index |= trk_t'(e);
      end
    end
    return index;
  endfunction

  // a store may use a d-clear translation only when its release check would fault it anyway
  function automatic logic resolves_stores(res_kind_e kind, logic w, logic u, logic d, priv_e priv,
                                           logic sum);
    logic user_ok;
    user_ok = (priv == PrivU) ? u : (!u || sum);
    return !Cfg.hw_ad || kind != ResOk || d || !(w && user_ok);
  endfunction

  // entry registers
  entry_vec_t                                    valid_q;
  entry_vec_t                                    valid_d;
  entry_state_e [NumEntries-1:0]                 state_q;
  entry_state_e [NumEntries-1:0]                 state_d;
  entry_key_t   [NumEntries-1:0]                 key_q;
  entry_key_t   [NumEntries-1:0]                 key_d;
  entry_vec_t                                    store_q;
  entry_vec_t                                    store_d;
  res_t         [NumEntries-1:0]                 res_q;
  res_t         [NumEntries-1:0]                 res_d;
  entry_vec_t                                    store_ok_q;
  entry_vec_t                                    store_ok_d;
  entry_vec_t                                    from_walk_q;
  entry_vec_t                                    from_walk_d;
  entry_vec_t                                    way_valid_q;
  entry_vec_t                                    way_valid_d;
  way_t         [NumEntries-1:0]                 way_q;
  way_t         [NumEntries-1:0]                 way_d;

  // older_q[i][j] is used for i < j only and is set when i was allocated before j
  logic         [NumEntries-1:0][NumEntries-1:0] older_q;
  logic         [NumEntries-1:0][NumEntries-1:0] older_d;

  // m stage registers
  logic         [  NumPorts-1:0]                 m_valid_q;
  lookup_t      [  NumPorts-1:0]                 m_lk_q;
  logic         [   CreditW-1:0]                 credit_q;
  logic         [   CreditW-1:0]                 credit_d;

  function automatic entry_vec_t pick_oldest(entry_vec_t cand,
                                             logic [NumEntries-1:0][NumEntries-1:0] older);
    entry_vec_t pick;
    pick = cand;
    for (int unsigned i = 0; i < NumEntries; i++) begin
      for (int unsigned j = 0; j < NumEntries; j++) begin
        if (j < i && cand[j] && older[j][i]) begin
          pick[i] = 1'b0;
        end
        if (j > i && cand[j] && !older[i][j]) begin
          pick[i] = 1'b0;
        end
      end
    end
    return pick;
  endfunction

  // kill mask
  logic       [NumGens-1:0] gen_covered;
  entry_vec_t               released;
  entry_vec_t               covered;
  entry_vec_t               kill;

  always_comb begin
    for (int unsigned g = 0; g < NumGens; g++) begin
      gen_covered[g] = fence_mark_i &&
          (!fence_cmd_i.asid_valid || gen_ctx_i[g].asid == fence_cmd_i.asid);
    end
    for (int unsigned e = 0; e < NumEntries; e++) begin
      released[e] = valid_q[e] && gen_release_i[key_q[e].gen];
      covered[e]  = valid_q[e] && gen_covered[key_q[e].gen];
      kill[e]     = released[e] || covered[e];
    end
  end

  always_comb begin
    kill_o = '0;
    kill_o[NumEntries-1:0] = kill;
  end

  // state decode
  entry_vec_t in_lookup_pend;
  entry_vec_t in_lookup_flight;
  entry_vec_t in_walk_pend;
  entry_vec_t in_walking;
  entry_vec_t in_wait;
  entry_vec_t in_resolving;

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      in_lookup_pend[e]   = valid_q[e] && state_q[e] == StLookupPend;
      in_lookup_flight[e] = valid_q[e] && state_q[e] == StLookupFlight;
      in_walk_pend[e]     = valid_q[e] && state_q[e] == StWalkPend;
      in_walking[e]       = valid_q[e] && state_q[e] == StWalking;
      in_wait[e]          = valid_q[e] && state_q[e] == StWaitHead;
      in_resolving[e]     = valid_q[e] && state_q[e] == StResolving;
    end
  end

  // arbitration, oldest first
  entry_vec_t lookup_sel;
  entry_vec_t walk_sel;
  entry_vec_t res_sel;

  assign lookup_sel = pick_oldest(in_lookup_pend & ~kill & {NumEntries{!fence_mark_i}}, older_q);
  assign walk_sel   = pick_oldest(in_walk_pend & ~kill & {NumEntries{!fence_mark_i}}, older_q);
  assign res_sel    = pick_oldest(in_resolving & ~kill & {NumEntries{!fence_mark_i}}, older_q);

  // shared tlb lookup
  entry_key_t lookup_key;
  logic       lookup_store;

  always_comb begin
    lookup_key   = '0;
    lookup_store = 1'b0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (lookup_sel[e]) begin
        lookup_key |= key_q[e];
        lookup_store |= store_q[e];
      end
    end
  end

  assign stlb_req_valid_o = |lookup_sel;
  assign stlb_req_o = '{
          vpn: lookup_key.vpn,
          asid: gen_ctx_i[lookup_key.gen].asid,
          match_ok: gen_tlb_ok_i[lookup_key.gen],
          store: lookup_store,
          trk: encode(lookup_sel)
      };

  // walk request
  entry_key_t walk_key;

  always_comb begin
    walk_key = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (walk_sel[e]) begin
        walk_key |= key_q[e];
      end
    end
  end

  assign walk_req_valid_o = |walk_sel;
  assign walk_req_o = '{trk: encode(walk_sel), vpn: walk_key.vpn, gen: walk_key.gen};

  // results arriving
  entry_vec_t stlb_arrive;
  entry_vec_t walk_arrive;

  assign walk_rsp_ready_o = rst_ni && !fence_mark_i;

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      stlb_arrive[e] = stlb_rsp_valid_i && stlb_rsp_i.trk == trk_t'(e) &&
          in_lookup_flight[e] && !kill[e];
      walk_arrive[e] = walk_rsp_valid_i && walk_rsp_ready_o && walk_rsp_i.trk == trk_t'(e) &&
          in_walking[e] && !kill[e];
    end
  end

  // resolve broadcast
  entry_key_t res_key;
  res_t       res_value;
  logic       res_store_ok;
  logic       res_from_walk;
  logic       res_way_valid;
  way_t       res_way;
  logic       res_fill;

  always_comb begin
    res_key       = '0;
    res_value     = '0;
    res_store_ok  = 1'b0;
    res_from_walk = 1'b0;
    res_way_valid = 1'b0;
    res_way       = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (res_sel[e]) begin
        res_key |= key_q[e];
        res_value |= res_q[e];
        res_store_ok |= store_ok_q[e];
        res_from_walk |= from_walk_q[e];
        res_way_valid |= way_valid_q[e];
        res_way |= way_q[e];
      end
    end
  end

  assign res_valid_o = |res_sel;
  assign res_o = '{res_trk: encode(res_sel), res: res_value, store_ok: res_store_ok};

  // fills, current generation only and never with the accessed bit clear
  assign res_fill = res_valid_o && res_value.kind == ResOk && res_value.x.a &&
      gen_fill_ok_i[res_key.gen];

  assign vtlb_fill_valid_o = res_fill;
  assign vtlb_fill_o = '{vpn: res_key.vpn, asid: gen_ctx_i[res_key.gen].asid, x: res_value.x};

  assign stlb_fill_valid_o = res_fill && res_from_walk;
  assign stlb_fill_o = '{
          vpn: res_key.vpn,
          asid: gen_ctx_i[res_key.gen].asid,
          x: res_value.x,
          way_valid: res_way_valid,
          way: res_way
      };

  // m stage match
  entry_vec_t [NumPorts-1:0] match;
  logic       [NumPorts-1:0] m_drop;
  logic       [NumPorts-1:0] m_live;
  logic       [NumPorts-1:0] m_hit;
  logic       [NumPorts-1:0] m_alloc;
  entry_vec_t                m_touch;

  always_comb begin
    m_touch = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        match[p][e] = valid_q[e] && key_q[e] == {m_lk_q[p].vpn, m_lk_q[p].gen};
      end
      m_drop[p]  = m_valid_q[p] && gen_release_i[m_lk_q[p].gen];
      m_live[p]  = m_valid_q[p] && !m_drop[p];
      m_hit[p]   = |match[p];
      m_alloc[p] = m_live[p] && !m_hit[p];
      if (m_live[p]) begin
        m_touch |= match[p];
      end
    end
  end

  // free entries, lowest first
  entry_vec_t [NumPorts-1:0] free_pick;

  always_comb begin
    logic [RankW-1:0] count;
    count     = '0;
    free_pick = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (!valid_q[e]) begin
        for (int unsigned k = 0; k < NumPorts; k++) begin
          if (count == RankW'(k)) begin
            free_pick[k][e] = 1'b1;
          end
        end
        if (count != RankW'(NumPorts)) begin
          count++;
        end
      end
    end
  end

  // allocation, one free entry per missing lookup in port order
  entry_vec_t [  NumPorts-1:0] alloc_pick;
  entry_vec_t                  alloc_hit;
  entry_vec_t                  alloc_store;
  entry_key_t [NumEntries-1:0] alloc_key;

  always_comb begin
    logic [RankW-1:0] rank;
    rank        = '0;
    alloc_pick  = '0;
    alloc_hit   = '0;
    alloc_store = '0;
    alloc_key   = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned k = 0; k < NumPorts; k++) begin
        if (rank == RankW'(k) && m_alloc[p]) begin
          alloc_pick[p] = free_pick[k];
        end
      end
      if (m_alloc[p]) begin
        rank++;
      end
      alloc_hit |= alloc_pick[p];
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (alloc_pick[p][e]) begin
          alloc_store[e] = m_lk_q[p].store;
          alloc_key[e]   = '{vpn: m_lk_q[p].vpn, gen: m_lk_q[p].gen};
        end
      end
    end
  end

  // m stage writes
  // A merge takes the result held by the matched entry, which is also the broadcast value when
  // that entry resolves, so the bypass adds no resolve mux to the match path.
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      logic hit_res;
      logic hit_wait;
      res_t hit_value;
      hit_res   = |(match[p] & res_sel);
      hit_wait  = |(match[p] & in_wait);
      hit_value = '0;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (match[p][e]) begin
          hit_value |= res_q[e];
        end
      end

      m_wr_valid_o[p] = m_live[p];
      m_wr_o[p].sb = m_lk_q[p].sb;
      m_wr_o[p].slot = m_lk_q[p].slot;
      m_wr_o[p].trk = m_hit[p] ? encode(match[p]) : encode(alloc_pick[p]);
      m_wr_o[p].res = hit_value;
      m_wr_o[p].pending = !((hit_res && (!m_lk_q[p].store || res_store_ok)) ||
                            (hit_wait && !m_lk_q[p].store));
    end
  end

  // entry next state
  entry_vec_t wait_free;
  entry_vec_t grant_hit;
  entry_vec_t merge_store;
  entry_vec_t freed;

  always_comb begin
    merge_store = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (m_live[p] && m_lk_q[p].store) begin
        merge_store |= match[p];
      end
    end
    for (int unsigned e = 0; e < NumEntries; e++) begin
      wait_free[e] = in_wait[e] && !trk_pending_i[e] && !m_touch[e];
      grant_hit[e] = in_wait[e] && grant_valid_i && grant_trk_i == trk_t'(e);
    end
  end

  always_comb begin
    valid_d     = valid_q;
    state_d     = state_q;
    store_d     = store_q | merge_store;
    way_valid_d = way_valid_q;

    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (alloc_hit[e]) begin
        valid_d[e]     = 1'b1;
        state_d[e]     = StLookupPend;
        store_d[e]     = alloc_store[e];
        way_valid_d[e] = 1'b0;
      end else if (released[e] || wait_free[e]) begin
        valid_d[e] = 1'b0;
      end else if (covered[e]) begin
        state_d[e]     = StLookupPend;
        way_valid_d[e] = 1'b0;
      end else begin
        unique case (state_q[e])
          StLookupPend: begin
            if (lookup_sel[e] && stlb_req_ready_i) begin
              state_d[e] = StLookupFlight;
            end
          end
          StLookupFlight: begin
            if (stlb_arrive[e]) begin
              way_valid_d[e] = stlb_rsp_i.way_valid;
              state_d[e] = stlb_rsp_i.hit ? StResolving : StWalkPend;
            end
          end
          StWalkPend: begin
            if (walk_sel[e] && walk_req_ready_i) begin
              state_d[e] = StWalking;
            end
          end
          StWalking: begin
            if (walk_arrive[e]) begin
              state_d[e] = StResolving;
            end
          end
          StResolving: begin
            if (res_sel[e]) begin
              if (store_ok_q[e]) begin
                valid_d[e] = 1'b0;
              end else begin
                state_d[e] = StWaitHead;
              end
            end
          end
          // A granted entry looks up the shared TLB again before it walks. Its own D-clear
          // fill has landed by then, so the store lookup returns that way for the next fill.
          StWaitHead: begin
            if (grant_hit[e]) begin
              state_d[e] = StLookupPend;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // keys of free entries are never compared, so the key register skips the allocation select
  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      key_d[e] = valid_q[e] ? key_q[e] : alloc_key[e];
    end
  end

  // result capture
  // An arriving entry is valid and not killed, so it can be neither allocated, freed nor
  // covered in the same cycle. The capture therefore skips the priority chain above, which
  // keeps the allocation logic off the enables of the wide result registers.
  always_comb begin
    res_d       = res_q;
    store_ok_d  = store_ok_q;
    from_walk_d = from_walk_q;
    way_d       = way_q;

    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (stlb_arrive[e]) begin
        way_d[e] = stlb_rsp_i.way;
      end
      if (stlb_arrive[e] && stlb_rsp_i.hit) begin
        res_d[e] = '{kind: ResOk, bare: 1'b0, x: stlb_rsp_i.x};
        store_ok_d[e] = resolves_stores(
          ResOk,
          stlb_rsp_i.x.w,
          stlb_rsp_i.x.u,
          stlb_rsp_i.x.d,
          gen_ctx_i[key_q[e].gen].priv,
          gen_ctx_i[key_q[e].gen].sum
        );
        from_walk_d[e] = 1'b0;
      end else if (walk_arrive[e]) begin
        res_d[e] = walk_rsp_i.res;
        store_ok_d[e] = resolves_stores(
          walk_rsp_i.res.kind,
          walk_rsp_i.res.x.w,
          walk_rsp_i.res.x.u,
          walk_rsp_i.res.x.d,
          gen_ctx_i[key_q[e].gen].priv,
          gen_ctx_i[key_q[e].gen].sum
        );
        from_walk_d[e] = 1'b1;
      end
    end
  end

  // age order
  always_comb begin
    older_d = older_q;
    for (int unsigned i = 0; i < NumEntries; i++) begin
      for (int unsigned j = i + 1; j < NumEntries; j++) begin
        if (alloc_hit[j]) begin
          older_d[i][j] = 1'b1;
        end else if (alloc_hit[i]) begin
          older_d[i][j] = 1'b0;
        end
      end
    end
  end

  // credit return, registered to keep the match off the front end credit path
  always_comb begin
    freed    = released | wait_free | (res_sel & store_ok_q);
    credit_d = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      credit_d += CreditW'(freed[e]);
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      credit_d += CreditW'(m_valid_q[p] && !m_alloc[p]);
    end
  end

  assign credit_ret_o = credit_q;

  // registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      state_q     <= {NumEntries{StLookupPend}};
      store_q     <= '0;
      store_ok_q  <= '0;
      from_walk_q <= '0;
      way_valid_q <= '0;
      older_q     <= '0;
      m_valid_q   <= '0;
      credit_q    <= '0;
    end else begin
      valid_q     <= valid_d;
      state_q     <= state_d;
      store_q     <= store_d;
      store_ok_q  <= store_ok_d;
      from_walk_q <= from_walk_d;
      way_valid_q <= way_valid_d;
      older_q     <= older_d;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        m_valid_q[p] <= t2_valid_i[p] && !t2_i[p].hit;
      end
      credit_q <= credit_d;
    end
  end

  always_ff @(posedge clk_i) begin
    key_q <= key_d;
    res_q <= res_d;
    way_q <= way_d;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      m_lk_q[p] <= t2_i[p].lk;
    end
  end

  // walks are covered by asid alone, so the address of a fence is not used here
  logic unused_fence_va;
  assign unused_fence_va = ^{fence_cmd_i.va_valid, fence_cmd_i.vpn};

  if (NumEntries < MaxTrk) begin : gen_unused_pending
    logic unused_pending;
    assign unused_pending = ^trk_pending_i[MaxTrk-1:NumEntries];
  end

`ifndef SYNTHESIS
  // the reset in disable iff is sampled by the checker flops, not by the design
  /* verilator lint_off SYNCASYNCNET */
  function automatic logic trk_in_range(trk_t trk);
    return {1'b0, trk} <= (TrkW + 1)'(NumEntries - 1);
  endfunction


  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_checks
    a_alloc_not_full :
    assert property (@(posedge clk_i) disable iff (!rst_ni) m_alloc[p] |-> |alloc_pick[p])
    else $error("miss tracker full at allocation, port %0d", p);

    for (genvar q = p + 1; q < NumPorts; q++) begin : gen_pair
      m_distinct :
      assume property (@(posedge clk_i) disable iff (!rst_ni)
          m_valid_q[p] && m_valid_q[q] |->
          {m_lk_q[p].vpn, m_lk_q[p].gen} != {m_lk_q[q].vpn, m_lk_q[q].gen});
    end
  end

  for (genvar e = 0; e < NumEntries; e++) begin : gen_entry_checks
    for (genvar f = e + 1; f < NumEntries; f++) begin : gen_pair
      a_unique_key :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(valid_q[e] && valid_q[f] && key_q[e] == key_q[f]))
      else $error("miss tracker entries %0d and %0d share a key", e, f);
    end

    a_free_not_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[e] && !valid_d[e] && !released[e] && !(res_sel[e] && store_ok_q[e]) |->
        !trk_pending_i[e])
    else $error("miss tracker entry %0d freed with slots pending", e);

    a_alloc_free_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_hit[e] |-> !valid_q[e]);

    a_grant_store :
    assert property (@(posedge clk_i) disable iff (!rst_ni) grant_hit[e] |-> store_q[e])
    else $error("miss tracker entry %0d granted without store intent", e);
  end

  a_one_resolve :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(res_sel));

  a_mark_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fence_mark_i |-> !res_valid_o && !vtlb_fill_valid_o && !stlb_fill_valid_o &&
      !stlb_req_valid_o && !walk_req_valid_o && !walk_rsp_ready_o);

  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_ret_o <= CreditW'(NumEntries));

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        m_wr_valid_o,
        res_valid_o,
        vtlb_fill_valid_o,
        stlb_fill_valid_o,
        stlb_req_valid_o,
        walk_req_valid_o,
        walk_rsp_ready_o,
        kill_o,
        credit_ret_o
      }
  ));

  // shared tlb and walker responses
  stlb_rsp_expected :
  assume property (@(posedge clk_i) disable iff (!rst_ni) stlb_rsp_valid_i |-> trk_in_range(
      stlb_rsp_i.trk
  ) && in_lookup_flight[stlb_rsp_i.trk] && !kill[stlb_rsp_i.trk]);

  walk_rsp_expected :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      walk_rsp_valid_i && walk_rsp_ready_o && !kill_o[walk_rsp_i.trk] |->
      trk_in_range(
      walk_rsp_i.trk
  ) && in_walking[walk_rsp_i.trk]);

  walk_rsp_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      walk_rsp_valid_i && !walk_rsp_ready_o && !kill_o[walk_rsp_i.trk] |=>
      walk_rsp_valid_i && $stable(
      walk_rsp_i
  ) || kill_o[$past(
      walk_rsp_i.trk
  )]);

  grant_expected :
  assume property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_i |-> trk_in_range(
      grant_trk_i
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
