package trk_model_pkg;
  import cvt_pkg::*;

  typedef enum int {
    MLookupPend,
    MLookupFlight,
    MWalkPend,
    MWalking,
    MWaitHead,
    MResolving
  } mstate_e;

  typedef struct {
    bit      valid;
    mstate_e state;
    vpn_t    vpn;
    bit      gen;
    bit      store;
    res_t    res;
    bit      from_walk;
    bit      way_valid;
    way_t    way;
    longint  age;
  } mentry_t;

  typedef struct packed {
    logic [NumPorts-1:0]      t2_valid;
    vtlb_rsp_t [NumPorts-1:0] t2;
    logic                     stlb_req_ready;
    logic                     stlb_rsp_valid;
    stlb_rsp_t                stlb_rsp;
    logic                     walk_req_ready;
    logic                     walk_rsp_valid;
    walk_rsp_t                walk_rsp;
    logic [MaxTrk-1:0]        trk_pending;
    logic                     grant_valid;
    trk_t                     grant_trk;
    gen_ctx_t [NumGens-1:0]   gen_ctx;
    logic [NumGens-1:0]       gen_tlb_ok;
    logic [NumGens-1:0]       gen_fill_ok;
    logic [NumGens-1:0]       gen_release;
    logic                     fence_mark;
    fence_cmd_t               fence_cmd;
  } trk_in_t;

  typedef struct packed {
    logic [NumPorts-1:0]     m_wr_valid;
    slot_wr_t [NumPorts-1:0] m_wr;
    logic [CreditW-1:0]      credit_ret;
    logic                    res_valid;
    resolve_t                res;
    logic                    vtlb_fill_valid;
    vtlb_fill_t              vtlb_fill;
    logic                    stlb_req_valid;
    stlb_req_t               stlb_req;
    logic                    stlb_fill_valid;
    stlb_fill_t              stlb_fill;
    logic                    walk_req_valid;
    walk_req_t               walk_req;
    logic                    walk_rsp_ready;
    logic [MaxTrk-1:0]       kill;
  } trk_out_t;

  // permission rule of the release check for a store (W, and U against privilege and SUM)
  function automatic bit store_permitted(xlate_t x, gen_ctx_t ctx);
    bit user_ok;
    if (ctx.priv == PrivU) user_ok = x.u;
    else user_ok = !x.u || ctx.sum;
    return x.w && user_ok;
  endfunction

  // stores take a translation only when it is final for them
  function automatic bit store_ok_rule(res_t r, gen_ctx_t ctx, bit hw_ad);
    if (!hw_ad) return 1;
    if (r.kind != ResOk) return 1;
    if (r.x.d) return 1;
    return !store_permitted(r.x, ctx);
  endfunction

  class trk_model;
    int unsigned entries;
    bit          hw_ad;
    mentry_t     ent         [  MaxTrk];
    bit          m_valid     [NumPorts];
    lookup_t     m_lk        [NumPorts];
    int unsigned credit_q;
    longint      next_age;
    trk_out_t    out;
    mentry_t     past        [       3] [MaxTrk];
    bit          allocated   [NumPorts];
    int unsigned cov[string];
    string       errors      [       $];

    function new(int unsigned entries, bit hw_ad);
      this.entries = entries;
      this.hw_ad   = hw_ad;
      reset();
    endfunction

    function void reset();
      foreach (ent[e]) ent[e].valid = 0;
      foreach (m_valid[p]) m_valid[p] = 0;
      credit_q = 0;
      next_age = 0;
      foreach (past[i]) begin
        foreach (past[i][e]) past[i][e].valid = 0;
      end
    endfunction

    function void hit(string name);
      if (cov.exists(name)) cov[name]++;
      else cov[name] = 1;
    endfunction

    function void error(string text);
      errors.push_back(text);
    endfunction

    function bit key_equal(int e, vpn_t vpn, bit gen);
      return ent[e].valid && ent[e].vpn == vpn && ent[e].gen == gen;
    endfunction

    function bit [MaxTrk-1:0] kill_mask(trk_in_t in);
      bit [MaxTrk-1:0] mask;
      mask = '0;
      for (int e = 0; e < entries; e++) begin
        if (!ent[e].valid) continue;
        if (in.gen_release[ent[e].gen]) mask[e] = 1;
        if (in.fence_mark && (!in.fence_cmd.asid_valid ||
                              in.gen_ctx[ent[e].gen].asid == in.fence_cmd.asid))
          mask[e] = 1;
      end
      return mask;
    endfunction

    function int oldest(bit [MaxTrk-1:0] cand);
      int pick;
      pick = -1;
      for (int e = 0; e < entries; e++) begin
        if (cand[e] && (pick < 0 || ent[e].age < ent[pick].age)) pick = e;
      end
      return pick;
    endfunction

    function int count_free();
      int n;
      n = 0;
      for (int e = 0; e < entries; e++) if (!ent[e].valid) n++;
      return n;
    endfunction

    function string state_name(mstate_e s);
      case (s)
        MLookupPend:   return "lookup_pend";
        MLookupFlight: return "lookup_flight";
        MWalkPend:     return "walk_pend";
        MWalking:      return "walking";
        MWaitHead:     return "wait_head";
        default:       return "resolving";
      endcase
    endfunction

    // one clock cycle: outputs from the state at the start of the cycle, then the next state
    function void step(trk_in_t in, trk_t dut_trk[NumPorts]);
      bit      [MaxTrk-1:0] kill;
      bit      [MaxTrk-1:0] cand;
      int                   lookup_e;
      int                   walk_e;
      int                   res_e;
      bit                   res_store_ok;
      bit                   live         [NumPorts];
      int                   match_e      [NumPorts];
      bit                   touched      [  MaxTrk];
      bit                   taken        [  MaxTrk];
      int                   allocs;
      int                   merges;
      int                   free_start;
      int                   credits;
      bit                   freed        [  MaxTrk];
      mentry_t              nxt          [  MaxTrk];
      int                   freed_count;

      out = '0;
      kill = kill_mask(in);
      out.kill = kill;
      free_start = count_free();
      foreach (touched[e]) begin
        touched[e] = 0;
        taken[e]   = 0;
        freed[e]   = 0;
      end

      // shared tlb lookup, walk and resolution, oldest first, none in the mark cycle
      cand = '0;
      for (int e = 0; e < entries; e++)
      cand[e] = ent[e].valid && ent[e].state == MLookupPend && !kill[e] && !in.fence_mark;
      lookup_e = oldest(cand);
      cand = '0;
      for (int e = 0; e < entries; e++)
      cand[e] = ent[e].valid && ent[e].state == MWalkPend && !kill[e] && !in.fence_mark;
      walk_e = oldest(cand);
      cand   = '0;
      for (int e = 0; e < entries; e++)
      cand[e] = ent[e].valid && ent[e].state == MResolving && !kill[e] && !in.fence_mark;
      res_e = oldest(cand);

      if (lookup_e >= 0) begin
        out.stlb_req_valid    = 1;
        out.stlb_req.vpn      = ent[lookup_e].vpn;
        out.stlb_req.asid     = in.gen_ctx[ent[lookup_e].gen].asid;
        out.stlb_req.match_ok = in.gen_tlb_ok[ent[lookup_e].gen];
        out.stlb_req.store    = ent[lookup_e].store;
        out.stlb_req.trk      = trk_t'(lookup_e);
      end
      if (walk_e >= 0) begin
        out.walk_req_valid = 1;
        out.walk_req.trk   = trk_t'(walk_e);
        out.walk_req.vpn   = ent[walk_e].vpn;
        out.walk_req.gen   = ent[walk_e].gen;
      end
      out.walk_rsp_ready = !in.fence_mark;

      res_store_ok = 0;
      if (res_e >= 0) begin
        mentry_t r;
        r                = ent[res_e];
        res_store_ok     = store_ok_rule(r.res, in.gen_ctx[r.gen], hw_ad);
        out.res_valid    = 1;
        out.res.res_trk  = trk_t'(res_e);
        out.res.res      = r.res;
        out.res.store_ok = res_store_ok;
        if (r.res.kind == ResOk && r.res.x.a && in.gen_fill_ok[r.gen]) begin
          out.vtlb_fill_valid = 1;
          out.vtlb_fill.vpn   = r.vpn;
          out.vtlb_fill.asid  = in.gen_ctx[r.gen].asid;
          out.vtlb_fill.x     = r.res.x;
          if (r.from_walk) begin
            out.stlb_fill_valid     = 1;
            out.stlb_fill.vpn       = r.vpn;
            out.stlb_fill.asid      = in.gen_ctx[r.gen].asid;
            out.stlb_fill.x         = r.res.x;
            out.stlb_fill.way_valid = r.way_valid;
            out.stlb_fill.way       = r.way_valid ? r.way : '0;
            hit(r.way_valid ? "stlb fill into kept way" : "stlb fill");
          end else begin
            hit("vtlb fill from shared tlb hit");
          end
        end else if (r.res.kind != ResOk) begin
          hit("fault resolved without fill");
        end else if (!in.gen_fill_ok[r.gen]) begin
          hit("translation resolved without fill, generation not current");
        end
        if (!res_store_ok) hit("resolution of loads only, entry waits");
      end

      // m stage
      allocs = 0;
      merges = 0;
      for (int p = 0; p < NumPorts; p++) begin
        allocated[p] = 0;
        live[p]    = 0;
        match_e[p] = -1;
        if (!m_valid[p]) continue;
        if (in.gen_release[m_lk[p].gen]) begin
          hit("lookup dropped at m, generation released");
          continue;
        end
        live[p] = 1;
        for (int e = 0; e < entries; e++) begin
          if (key_equal(e, m_lk[p].vpn, m_lk[p].gen)) match_e[p] = e;
        end
      end

      for (int p = 0; p < NumPorts; p++) begin
        if (!live[p]) continue;
        out.m_wr_valid[p]   = 1;
        out.m_wr[p].sb      = m_lk[p].sb;
        out.m_wr[p].slot    = m_lk[p].slot;
        out.m_wr[p].pending = 1;
        if (match_e[p] >= 0) begin
          int e;
          e = match_e[p];
          merges++;
          touched[e]      = 1;
          out.m_wr[p].trk = trk_t'(e);
          if (e == res_e) begin
            if (!m_lk[p].store) begin
              out.m_wr[p].pending = 0;
              hit("load merged in the resolve cycle");
            end else if (res_store_ok) begin
              out.m_wr[p].pending = 0;
              hit("store merged in the resolve cycle, store_ok");
            end else begin
              hit("store merged in the resolve cycle of a d-clear translation");
            end
          end else if (ent[e].state == MWaitHead) begin
            if (!m_lk[p].store) begin
              out.m_wr[p].pending = 0;
              hit("load took the kept translation");
            end else begin
              hit("store merged into a waiting entry");
              if (!in.trk_pending[e]) hit("store matched a waiting entry in its free cycle");
            end
          end
          if (!out.m_wr[p].pending) out.m_wr[p].res = ent[e].res;
        end else begin
          int e;
          e = int'(dut_trk[p]);
          if (allocs >= free_start) begin
            error($sformatf("port %0d allocates with the tracker full", p));
          end
          if (e >= entries || ent[e].valid || taken[e]) begin
            error($sformatf("port %0d allocates entry %0d, which is not free", p, e));
            e = -1;
            for (int f = 0; f < entries; f++) begin
              if (!ent[f].valid && !taken[f] && e < 0) e = f;
            end
          end
          allocs++;
          allocated[p]    = 1;
          out.m_wr[p].trk = trk_t'(e);
          if (e >= 0) taken[e] = 1;
          for (int f = 0; f < entries; f++) begin
            if (past[2][f].valid && past[2][f].vpn == m_lk[p].vpn && past[2][f].gen == m_lk[p].gen)
              hit("allocation of a page tracked at e2");
          end
        end
      end
      if (merges == NumPorts) hit("four merges in one cycle");
      if (allocs == NumPorts) hit("four allocations in one cycle");
      if (allocs > 0 && allocs == free_start) hit("allocation takes the last free entry");

      // next state
      foreach (nxt[e]) nxt[e] = ent[e];
      for (int p = 0; p < NumPorts; p++) begin
        if (live[p] && match_e[p] >= 0 && m_lk[p].store) nxt[match_e[p]].store = 1;
      end
      for (int e = 0; e < entries; e++) begin
        bit wait_free;
        if (!ent[e].valid) continue;
        wait_free = ent[e].state == MWaitHead && !in.trk_pending[e] && !touched[e];
        if (in.gen_release[ent[e].gen]) begin
          nxt[e].valid = 0;
          freed[e]     = 1;
          hit($sformatf("released in state %s", state_name(ent[e].state)));
        end else if (wait_free) begin
          nxt[e].valid = 0;
          freed[e]     = 1;
          hit("waiting entry freed");
        end else if (kill[e]) begin
          nxt[e].state     = MLookupPend;
          nxt[e].way_valid = 0;
          hit($sformatf("fence kill in state %s", state_name(ent[e].state)));
        end else begin
          case (ent[e].state)
            MLookupPend: begin
              if (e == lookup_e && in.stlb_req_ready) nxt[e].state = MLookupFlight;
              else if (e == lookup_e) hit("shared tlb backpressure");
            end
            MLookupFlight: begin
              if (in.stlb_rsp_valid && int'(in.stlb_rsp.trk) == e) begin
                nxt[e].way_valid = in.stlb_rsp.way_valid;
                nxt[e].way       = in.stlb_rsp.way;
                if (in.stlb_rsp.hit) begin
                  nxt[e].state     = MResolving;
                  nxt[e].res       = '{kind: ResOk, bare: 1'b0, x: in.stlb_rsp.x};
                  nxt[e].from_walk = 0;
                  hit("shared tlb hit");
                end else begin
                  nxt[e].state = MWalkPend;
                  hit(in.stlb_rsp.way_valid ? "shared tlb d-clear store miss" : "shared tlb miss");
                end
              end
            end
            MWalkPend: begin
              if (e == walk_e && in.walk_req_ready) nxt[e].state = MWalking;
              else if (e == walk_e) hit("walker backpressure");
            end
            MWalking: begin
              if (in.walk_rsp_valid && !in.fence_mark && int'(in.walk_rsp.trk) == e) begin
                nxt[e].state     = MResolving;
                nxt[e].res       = in.walk_rsp.res;
                nxt[e].from_walk = 1;
              end
            end
            MResolving: begin
              if (e == res_e) begin
                if (res_store_ok) begin
                  nxt[e].valid = 0;
                  freed[e]     = 1;
                end else begin
                  nxt[e].state = MWaitHead;
                end
              end
            end
            MWaitHead: begin
              if (in.grant_valid && int'(in.grant_trk) == e) begin
                nxt[e].state = MLookupPend;
                hit("granted entry looks up again");
              end
            end
            default: ;
          endcase
        end
      end

      // shared tlb responses only reach entries with a lookup in flight
      if (in.stlb_rsp_valid) begin
        int e;
        e = int'(in.stlb_rsp.trk);
        if (e >= entries || !ent[e].valid || ent[e].state != MLookupFlight || kill[e])
          error($sformatf("testbench: shared tlb response for entry %0d not in flight", e));
      end
      if (in.walk_rsp_valid && !in.fence_mark) begin
        int e;
        e = int'(in.walk_rsp.trk);
        if (kill[e]) hit("walk result discarded, entry killed");
        else if (!ent[e].valid || ent[e].state != MWalking)
          error($sformatf("testbench: walk result for entry %0d not walking", e));
      end

      // allocations
      for (int p = 0; p < NumPorts; p++) begin
        int e;
        if (!live[p] || match_e[p] >= 0) continue;
        e                = int'(out.m_wr[p].trk);
        nxt[e].valid     = 1;
        nxt[e].state     = MLookupPend;
        nxt[e].vpn       = m_lk[p].vpn;
        nxt[e].gen       = m_lk[p].gen;
        nxt[e].store     = m_lk[p].store;
        nxt[e].way_valid = 0;
        nxt[e].age       = next_age++;
      end

      // credits: merges, drops and freed entries, returned in the next cycle
      freed_count = 0;
      for (int e = 0; e < entries; e++) if (freed[e]) freed_count++;
      credits = freed_count;
      for (int p = 0; p < NumPorts; p++) begin
        if (m_valid[p] && !(live[p] && match_e[p] < 0)) credits++;
      end
      out.credit_ret = CreditW'(credit_q);
      credit_q = credits;
      for (int i = 2; i > 0; i--) past[i] = past[i-1];
      past[0] = ent;

      foreach (ent[e]) ent[e] = nxt[e];
      for (int p = 0; p < NumPorts; p++) begin
        m_valid[p] = in.t2_valid[p] && !in.t2[p].hit;
        m_lk[p]    = in.t2[p].lk;
      end
    endfunction

    function int valid_count();
      return int'(entries) - count_free();
    endfunction
  endclass

endpackage
