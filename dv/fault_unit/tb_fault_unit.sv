module tb_fault_unit;
  import cvt_pkg::*;

  parameter bit HwAd = 1'b1;
  parameter int unsigned Lanes = 8;
  parameter int unsigned Entries = 64;

  function automatic cvt_cfg_t tb_cfg();
    cvt_cfg_t cfg;
    cfg = CvtDefaultCfg;
    cfg.hw_ad = HwAd;
    cfg.lanes = Lanes;
    cfg.sb_entries = Entries;
    return cfg;
  endfunction

  localparam cvt_cfg_t Cfg = tb_cfg();
  localparam int NumTrk = Cfg.trk_entries;
  localparam int StallLimit = 3000;

  // slot states of the mirror
  localparam int SlotInvalid = 0;
  localparam int SlotPending = 1;
  localparam int SlotResolved = 2;

  // tracker entry states
  localparam int TrkFree = 0;
  localparam int TrkBusy = 1;
  localparam int TrkWaiting = 2;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = ~clk;

  logic                     alloc_valid;
  sb_alloc_t                alloc;
  logic                     alloc_ready;
  sb_idx_t                  alloc_idx;
  logic      [NumPorts-1:0] t2_valid;
  vtlb_rsp_t [NumPorts-1:0] t2;
  logic      [NumPorts-1:0] m_wr_valid;
  slot_wr_t  [NumPorts-1:0] m_wr;
  logic                     res_valid;
  resolve_t                 res;
  gen_ctx_t  [ NumGens-1:0] gen_ctx;
  logic                     result_valid;
  result_t                  result;
  logic                     result_ready;
  logic                     fault_valid;
  fault_t                   fault;
  logic                     fault_ready;
  logic      [ NumTags-1:0] tag_squash;
  logic      [ NumTags-1:0] tag_done;
  logic                     trap_window;
  logic      [  MaxTrk-1:0] trk_pending;
  logic                     grant_valid;
  trk_t                     grant_trk;

  cvt_fault_unit #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid),
      .alloc_i       (alloc),
      .alloc_ready_o (alloc_ready),
      .alloc_idx_o   (alloc_idx),
      .t2_valid_i    (t2_valid),
      .t2_i          (t2),
      .m_wr_valid_i  (m_wr_valid),
      .m_wr_i        (m_wr),
      .res_valid_i   (res_valid),
      .res_i         (res),
      .gen_ctx_i     (gen_ctx),
      .result_valid_o(result_valid),
      .result_o      (result),
      .result_ready_i(result_ready),
      .fault_valid_o (fault_valid),
      .fault_o       (fault),
      .fault_ready_i (fault_ready),
      .tag_squash_o  (tag_squash),
      .tag_done_o    (tag_done),
      .trap_window_o (trap_window),
      .trk_pending_o (trk_pending),
      .grant_valid_o (grant_valid),
      .grant_trk_o   (grant_trk)
  );

  // stimulus objects
  class tb_page;
    int   id;
    res_t res;
    vpn_t vpn;
    bit   resident;
    int   delay_lo;
    int   delay_hi;
    int   trk;
  endclass

  class tb_instr;
    int        id;
    tag_t      tag;
    bit        store;
    bit        fof;
    bit        gen;
    bit        started;
    int        first_alloc;
    bit        faulted;
    int        fault_release;
    bit        trap;
    cause_e    cause;
    va_t       tval;
    elem_idx_t fault_idx;
    bit        flushed;
    bit        flush_alloc;
    int        accept;
    bit        record_out;
    tb_instr   after;
    int        start_at;
    bit        empty_ring;
    bit        has_expect;
    outcome_e  expect_outcome;
    elem_idx_t expect_idx;
    cause_e    expect_cause;
  endclass

  class tb_entry;
    int       seq;
    tb_instr  ins;
    int       ring;
    int       alloc_cycle;
    bit       first;
    bit       last;
    bit       squash_all;
    sb_lane_t lane        [NumLanes];
    int       page        [NumSlots];
    bit       init        [NumSlots];
    res_t     init_res    [NumSlots];
    bit       miss        [NumSlots];
    int       st          [NumSlots];
    int       trk         [NumSlots];
    res_t     rv          [NumSlots];
    bit       released;
  endclass

  // per-head evaluation of the model
  typedef struct {
    bit        head;
    bit        lanes_ok;
    bit        squashed;
    bit        flushed;
    bit        settled;
    bit        releasable;
    bit        fault;
    int        fault_lane;
    res_kind_e fault_kind;
    va_t       fault_tval;
    elem_idx_t fault_idx;
    bit        grant;
    trk_t      grant_trk;
    result_t   group;
    fault_t    record;
  } head_eval_t;

  // test state
  longint unsigned rng;
  int              cycle;
  int              errors;
  int              tests_passed;
  int              tests_failed;
  string           test_name;

  tb_page          pages                   [      $];
  int              pool                    [      $];
  tb_instr         instrs                  [      $];
  tb_instr         traps                   [      $];
  tb_entry         plan                    [      $];
  tb_entry         alive                   [      $];
  tb_entry         recent                  [      $];
  fault_t          records                 [      $];
  tb_instr         record_instr            [      $];
  tb_instr         tag_owner               [NumTags];
  int              trk_state               [ MaxTrk];
  int              trk_page                [ MaxTrk];
  int              trk_due                 [ MaxTrk];
  bit              trk_granted             [ MaxTrk];
  int              trk_final_due           [ MaxTrk];
  int              seq_count;
  int              alloc_count;
  int              last_release;
  int              instr_count;
  bit              shown_last;

  // inputs applied in the current cycle
  tb_entry         cur_alloc;
  tb_entry         cur_t2_entry;
  tb_entry         cur_m_entry;
  resolve_t        cur_bcast;

  // previous cycle
  bit              prev_result_valid;
  bit              prev_result_fire;
  bit              prev_fault_valid;
  bit              prev_fault_fire;
  head_eval_t      prev_eval;
  bit              prev_grant_cond;
  trk_t            prev_grant_trk;

  // knobs
  int              k_alloc_pct;
  int              k_result_pct;
  int              k_fault_pct;
  int              k_hit_pct;
  int              k_pf_pct;
  int              k_af_pct;
  int              k_perm_pct;
  int              k_dclear_pct;
  int              k_straddle_pct;
  int              k_early_pct;
  int              k_bare_pct;
  int              k_store_pct;
  int              k_fof_pct;
  int              k_flush_alloc_pct;
  int              k_min_entries;
  int              k_max_entries;
  int              k_delay_lo;
  int              k_delay_hi;
  int              k_slow_pct;
  int              k_pages;
  int              k_random_instrs;
  int              k_fault_hold_until;
  int              k_result_hold_from;
  int              k_result_hold_until;
  int              k_reset_at;

  // coverage counters
  int              cov_release_early;
  int              cov_fault_above_pending;
  int              cov_second_part_fault;
  int              cov_trap;
  int              cov_trim;
  int              cov_flush;
  int              cov_flush_in_window;
  int              cov_grant;
  int              cov_load_only_bcast;
  int              cov_ring_full;
  int              cov_result_stall;
  int              cov_fault_stall;
  int              cov_squash_all;
  int              cov_bare_release;
  int              cov_pending_dropped;
  int              cov_complete;
  int              cov_record_behind_group;
  int              cov_flush_marked;

  // test list
  typedef struct {
    string           name;
    longint unsigned seed;
  } test_t;

  test_t                    tests            [$];

  // next-cycle inputs, applied at the clock edge
  logic                     drv_alloc_valid;
  sb_alloc_t                drv_alloc;
  logic      [NumPorts-1:0] drv_t2_valid;
  vtlb_rsp_t [NumPorts-1:0] drv_t2;
  logic      [NumPorts-1:0] drv_m_wr_valid;
  slot_wr_t  [NumPorts-1:0] drv_m_wr;
  logic                     drv_res_valid;
  resolve_t                 drv_res;
  logic                     drv_result_ready;
  logic                     drv_fault_ready;

  task automatic drive();
    alloc_valid <= drv_alloc_valid;
    alloc <= drv_alloc;
    t2_valid <= drv_t2_valid;
    t2 <= drv_t2;
    m_wr_valid <= drv_m_wr_valid;
    m_wr <= drv_m_wr;
    res_valid <= drv_res_valid;
    res <= drv_res;
    result_ready <= drv_result_ready;
    fault_ready <= drv_fault_ready;
  endtask

  // model, stimulus and checks
  class tb_engine;

    function int unsigned rnd(int unsigned n);
      rng ^= rng << 13;
      rng ^= rng >> 7;
      rng ^= rng << 17;
      return (n == 0) ? 0 : 32'(rng % 64'(n));
    endfunction

    function bit chance(int pct);
      return rnd(100) < pct;
    endfunction

    function void fail(string msg);
      errors++;
      if (errors <= 20) begin
        $display("ERROR [%s] cycle %0d: %s", test_name, cycle, msg);
      end
    endfunction

    // reference model of the release check
    function res_kind_e model_check(res_t r, bit store, bit gen);
      gen_ctx_t ctx;
      bit       user_ok;
      bit       access_ok;
      ctx = gen_ctx[gen];
      if (r.kind != ResOk) return r.kind;
      if (r.bare) return ResOk;
      if (r.x.u) user_ok = ctx.priv == PrivU || (ctx.priv == PrivS && ctx.sum);
      else user_ok = ctx.priv != PrivU;
      if (store) access_ok = r.x.w && r.x.d;
      else access_ok = r.x.r || (r.x.x && ctx.mxr);
      if (!r.x.a || !user_ok || !access_ok) return ResPageFault;
      return ResOk;
    endfunction

    function int page_bits(pgsize_e psize);
      case (psize)
        PgSize64K: return 16;
        PgSize2M: return 21;
        PgSize1G: return 30;
        PgSize512G: return 39;
        default: return 12;
      endcase
    endfunction

    function pa_t model_pa(res_t r, va_t va);
      logic [63:0] offset_mask;
      logic [63:0] base;
      if (r.bare) return va[PaW-1:0];
      offset_mask = (64'd1 << page_bits(r.x.psize)) - 1;
      base = {8'h00, r.x.ppn, 12'h000};
      return pa_t'((base & ~offset_mask) | (va & offset_mask));
    endfunction

    function va_t second_page(va_t va);
      return {va[63:12] + 52'd1, 12'h000};
    endfunction

    function cause_e model_cause(res_kind_e kind, bit store);
      if (kind == ResAccessFault) return store ? CauseStoreAccess : CauseLoadAccess;
      return store ? CauseStorePage : CauseLoadPage;
    endfunction

    // an instruction is flushed by an older trap whose record was not yet
    // accepted when the instruction's first entry was allocated
    function bit model_flushed(tb_instr ins);
      if (ins.flush_alloc && ins.started) return 1'b1;
      foreach (traps[i]) begin
        if (traps[i].id < ins.id && ins.started &&
            (traps[i].accept < 0 || traps[i].accept >= ins.first_alloc)) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // a trap released before this cycle whose record has not been accepted
    function bit window_open(int t);
      foreach (traps[i]) begin
        if (traps[i].fault_release >= 0 && traps[i].fault_release <= cycle - 1 &&
            traps[i].accept < 0 && int'(traps[i].tag) != t) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function head_eval_t empty_eval();
      head_eval_t ev;
      ev.head = 1'b0;
      ev.lanes_ok = 1'b0;
      ev.squashed = 1'b0;
      ev.flushed = 1'b0;
      ev.settled = 1'b0;
      ev.releasable = 1'b0;
      ev.fault = 1'b0;
      ev.fault_lane = -1;
      ev.fault_kind = ResOk;
      ev.fault_tval = '0;
      ev.fault_idx = '0;
      ev.grant = 1'b0;
      ev.grant_trk = '0;
      ev.group = '0;
      ev.record = '0;
      return ev;
    endfunction

    // evaluation of the head at the start of the current cycle
    function head_eval_t evaluate_head();
      head_eval_t ev;
      tb_entry    e;
      tb_instr    ins;
      bit         below_done;
      bit         found;
      bit         blocked;
      ev = empty_eval();
      if (alive.size() == 0) return ev;
      e = alive[0];
      ins = e.ins;
      ev.head = 1'b1;
      ev.lanes_ok = e.alloc_cycle <= cycle - 2;
      ev.flushed = ins.flushed || model_flushed(ins);
      ev.squashed = ev.flushed || ins.faulted || e.squash_all;

      below_done = 1'b1;
      found = 1'b0;
      blocked = 1'b0;
      ev.group.tag = ins.tag;
      for (int i = 0; i < Lanes; i++) begin
        sb_lane_t  l;
        bit        done;
        bit        lane_fault;
        bit        pending;
        trk_t      ptrk;
        res_kind_e kind;
        va_t       tval;
        int        s1;
        int        s2;
        l = e.lane[i];
        s1 = int'(l.slot1);
        s2 = int'(l.slot2);
        done = 1'b1;
        lane_fault = 1'b0;
        pending = 1'b0;
        ptrk = '0;
        kind = ResOk;
        tval = l.va;
        if (l.active) begin
          if (l.early != ResOk) begin
            lane_fault = 1'b1;
            kind = l.early;
          end else if (e.st[s1] == SlotResolved) begin
            kind = model_check(e.rv[s1], ins.store, ins.gen);
            if (kind != ResOk) begin
              lane_fault = 1'b1;
            end else if (l.part2) begin
              if (e.st[s2] == SlotResolved) begin
                kind = model_check(e.rv[s2], ins.store, ins.gen);
                lane_fault = kind != ResOk;
                tval = second_page(l.va);
              end else begin
                done = 1'b0;
                pending = e.st[s2] == SlotPending;
                ptrk = trk_t'(e.trk[s2]);
              end
            end
          end else begin
            done = 1'b0;
            pending = e.st[s1] == SlotPending;
            ptrk = trk_t'(e.trk[s1]);
          end
        end
        if (lane_fault && !found) begin
          found = 1'b1;
          ev.fault_lane = i;
          ev.fault_kind = kind;
          ev.fault_tval = tval;
          ev.fault_idx = l.idx;
          if (below_done) ev.settled = 1'b1;
        end
        if (!blocked && !(done && !lane_fault)) begin
          blocked = 1'b1;
          ev.grant = pending;
          ev.grant_trk = ptrk;
        end
        below_done = below_done && done;
      end
      if (below_done) ev.settled = 1'b1;
      if (ev.squashed) ev.settled = 1'b1;
      ev.fault = found && !ev.squashed;
      ev.grant = ev.grant && ev.lanes_ok && ins.store && !ev.squashed;

      // expected group
      for (int i = 0; i < Lanes; i++) begin
        sb_lane_t l;
        l = e.lane[i];
        if (l.active) begin
          ev.group.lane[i].valid = 1'b1;
          ev.group.lane[i].idx = l.idx;
          ev.group.lane[i].squash = ev.squashed || (found && i >= ev.fault_lane);
          if (!ev.group.lane[i].squash) begin
            ev.group.lane[i].pa = model_pa(e.rv[l.slot1], l.va);
            ev.group.lane[i].psize = e.rv[l.slot1].x.psize;
            if (l.part2) begin
              ev.group.lane[i].straddle = 1'b1;
              ev.group.lane[i].pa2 = model_pa(e.rv[l.slot2], second_page(l.va));
              ev.group.lane[i].psize2 = e.rv[l.slot2].x.psize;
            end
          end
        end
      end

      // expected record when this is the last entry
      ev.record.tag = ins.tag;
      ev.record.outcome = OutcomeComplete;
      ev.record.cause = CauseNone;
      if (ev.flushed) begin
        ev.record.outcome = OutcomeFlush;
      end else if (ev.fault) begin
        ev.record.outcome = (ins.fof && ev.fault_idx != 0) ? OutcomeTrim : OutcomeTrap;
        ev.record.cause = model_cause(ev.fault_kind, ins.store);
        ev.record.tval = ev.fault_tval;
        ev.record.idx = ev.fault_idx;
      end else if (ins.faulted) begin
        ev.record.outcome = ins.trap ? OutcomeTrap : OutcomeTrim;
        ev.record.cause = ins.cause;
        ev.record.tval = ins.tval;
        ev.record.idx = ins.fault_idx;
      end

      ev.releasable = ev.lanes_ok && ev.settled && !(result_valid && !result_ready) &&
          !(e.last && records.size() != 0 && !(fault_valid && fault_ready));
      return ev;
    endfunction

    // stimulus generation
    function tb_page new_page(res_kind_e kind, bit resident, int delay_lo, int delay_hi);
      tb_page p;
      p = new;
      p.id = pages.size();
      p.res = '0;
      p.res.kind = kind;
      p.res.x.ppn = ppn_t'({rnd(32'hffff_ffff), rnd(32'hffff_ffff)});
      p.res.x.psize = pgsize_e'(rnd(5));
      p.res.x.r = 1'b1;
      p.res.x.w = 1'b1;
      p.res.x.x = chance(50);
      p.res.x.u = gen_ctx[0].priv == PrivU;
      p.res.x.g = chance(20);
      p.res.x.a = 1'b1;
      p.res.x.d = 1'b1;
      p.vpn = vpn_t'({rnd(32'hffff_ffff), rnd(32'hffff_ffff)});
      p.resident = resident && kind == ResOk;
      p.delay_lo = delay_lo;
      p.delay_hi = delay_hi;
      p.trk = -1;
      pages.push_back(p);
      return p;
    endfunction

    function tb_page random_page();
      tb_page    p;
      res_kind_e kind;
      int        delay_lo;
      int        delay_hi;
      kind = ResOk;
      if (chance(k_pf_pct)) kind = ResPageFault;
      else if (chance(k_af_pct)) kind = ResAccessFault;
      delay_lo = k_delay_lo;
      delay_hi = k_delay_hi;
      if (chance(k_slow_pct)) begin
        delay_lo = k_delay_hi;
        delay_hi = k_delay_hi * 4;
      end
      p = new_page(kind, chance(k_hit_pct), delay_lo, delay_hi);
      if (chance(k_perm_pct)) begin
        case (rnd(
            5
        ))
          0: p.res.x.r = 1'b0;
          1: p.res.x.w = 1'b0;
          2: p.res.x.u = !p.res.x.u;
          3: p.res.x.a = 1'b0;
          default: begin
            p.res.x.r = 1'b0;
            p.res.x.x = 1'b1;
          end
        endcase
        p.resident = p.resident && p.res.x.a;
      end
      if (chance(k_dclear_pct)) p.res.x.d = 1'b0;
      return p;
    endfunction

    function tb_instr new_instr(bit store, bit fof, bit gen);
      tb_instr ins;
      ins = new;
      ins.id = instr_count++;
      ins.store = store;
      ins.fof = fof && !store;
      ins.gen = gen;
      ins.first_alloc = -1;
      ins.fault_release = -1;
      ins.accept = -1;
      ins.cause = CauseNone;
      instrs.push_back(ins);
      return ins;
    endfunction

    // starts after the record of the previous instruction is accepted
    function tb_instr serial_instr(bit store, tb_instr previous);
      tb_instr ins;
      ins = new_instr(store, 1'b0, 1'b0);
      ins.after = previous;
      return ins;
    endfunction

    function tb_entry new_entry(tb_instr ins, bit first, bit last);
      tb_entry e;
      e = new;
      e.ins = ins;
      e.first = first;
      e.last = last;
      e.ring = -1;
      e.alloc_cycle = -1;
      for (int i = 0; i < NumLanes; i++) begin
        e.lane[i] = '0;
      end
      for (int s = 0; s < NumSlots; s++) begin
        e.page[s] = -1;
        e.init[s] = 1'b0;
        e.init_res[s] = '0;
        e.miss[s] = 1'b0;
        e.st[s] = SlotInvalid;
        e.trk[s] = 0;
        e.rv[s] = '0;
      end
      plan.push_back(e);
      return e;
    endfunction

    function void set_lane(tb_entry e, int i, int idx, int slot, int offset, int slot2,
                           res_kind_e early);
      tb_page p;
      e.lane[i].active = 1'b1;
      e.lane[i].idx = elem_idx_t'(idx);
      e.lane[i].early = early;
      e.lane[i].slot1 = slot_t'(slot);
      if (e.page[slot] >= 0) begin
        p = pages[e.page[slot]];
        e.lane[i].va = {{16{p.vpn[35]}}, p.vpn, 12'h000} | va_t'(offset);
      end else begin
        e.lane[i].va = {rnd(32'hffff_ffff), rnd(32'hffff_f000)};
      end
      if (slot2 >= 0) begin
        e.lane[i].part2 = 1'b1;
        e.lane[i].slot2 = slot_t'(slot2);
      end
    endfunction

    function void make_bare(tb_entry e);
      for (int s = 0; s < NumSlots; s++) begin
        e.init[s] = 1'b1;
        e.init_res[s] = '0;
        e.init_res[s].kind = ResOk;
        e.init_res[s].bare = 1'b1;
        e.init_res[s].x.psize = PgSize4K;
        e.init_res[s].x.ppn = ppn_t'(rnd(32'hffff_ffff));
      end
    endfunction

    function void random_instr();
      tb_instr ins;
      int      entries;
      int      elem;
      bit      bare;
      ins = new_instr(chance(k_store_pct), chance(k_fof_pct), rnd(2) == 1);
      ins.flush_alloc = chance(k_flush_alloc_pct);
      bare = chance(k_bare_pct);
      for (int n = 0; n < 2; n++) begin
        pool[rnd(pool.size())] = random_page().id;
      end
      entries = k_min_entries + rnd(k_max_entries - k_min_entries + 1);
      elem = 0;
      for (int n = 0; n < entries; n++) begin
        tb_entry e;
        int      used;
        bit      last;
        last = n == entries - 1;
        e = new_entry(ins, n == 0, last);
        if (last && entries > 1 && chance(10)) continue;
        used = 1 + rnd(NumSlots);
        for (int s = 0; s < used; s++) begin
          bit taken;
          do begin
            e.page[s] = pool[rnd(pool.size())];
            taken = 1'b0;
            for (int k = 0; k < s; k++) taken |= e.page[k] == e.page[s];
          end while (taken);
        end
        if (bare) make_bare(e);
        for (int i = 0; i < Lanes; i++) begin
          int        slot;
          int        slot2;
          int        offset;
          res_kind_e early;
          if (!chance(85)) continue;
          slot   = rnd(used);
          slot2  = -1;
          offset = rnd(4096) & ~7;
          early  = ResOk;
          if (used > 1 && chance(k_straddle_pct)) begin
            slot2  = (slot + 1 + rnd(used - 1)) % used;
            offset = 4096 - 1 - rnd(7);
          end
          if (chance(k_early_pct)) early = bare ? ResAccessFault : ResPageFault;
          set_lane(e, i, elem, slot, offset, slot2, early);
          elem += 1 + (chance(10) ? rnd(3) : 0);
        end
      end
    endfunction

    function void make_pool();
      for (int n = 0; n < k_pages; n++) pool.push_back(random_page().id);
    endfunction

    // tracker emulation
    function int trk_alloc();
      for (int t = 0; t < NumTrk; t++) begin
        if (trk_state[t] == TrkFree) return t;
      end
      return -1;
    endfunction

    function bit store_allowed(res_t r);
      gen_ctx_t ctx;
      bit       user_ok;
      ctx = gen_ctx[0];
      user_ok = (ctx.priv == PrivU) ? r.x.u : (!r.x.u || ctx.sum);
      return r.x.w && user_ok;
    endfunction

    function res_t final_res(tb_page p);
      res_t r;
      r = p.res;
      if (HwAd && r.kind == ResOk && store_allowed(r)) r.x.d = 1'b1;
      return r;
    endfunction

    // a D-clear page that denies the store resolves store slots at once
    function bit needs_grant(tb_page p);
      return HwAd && p.res.kind == ResOk && !p.res.x.d && store_allowed(p.res);
    endfunction

    function bit store_misses(tb_page p);
      return HwAd && p.res.kind == ResOk && !p.res.x.d;
    endfunction

    // checks against the model at the start of the cycle
    function void check_cycle();
      bit                      new_group;
      bit                      new_record;
      bit                      fault_fire;
      head_eval_t              ev;
      logic       [MaxTrk-1:0] exp_pending;
      int                      alive_count;

      if (!rst_ni) return;

      // released in the previous cycle
      new_group = result_valid && (!prev_result_valid || prev_result_fire);
      if (new_group != (prev_eval.head && prev_eval.releasable)) begin
        fail($sformatf(
             "release %0d, model expects %0d", new_group, prev_eval.head && prev_eval.releasable));
      end
      if (new_group && alive.size() != 0) begin
        tb_entry e;
        tb_instr ins;
        e = alive.pop_front();
        ins = e.ins;
        e.released = 1'b1;
        last_release = cycle;
        if (result !== prev_eval.group) begin
          fail($sformatf("group of entry %0d (instr %0d) differs", e.seq, ins.id));
          for (int i = 0; i < Lanes; i++) begin
            if (result.lane[i] !== prev_eval.group.lane[i]) begin
              $display("  lane %0d dut %p", i, result.lane[i]);
              $display("  lane %0d exp %p", i, prev_eval.group.lane[i]);
            end
          end
        end
        if (e.alloc_cycle == cycle - 3) cov_release_early++;
        if (e.init[0] && e.alloc_cycle == cycle - 3) cov_bare_release++;
        if (e.squash_all) cov_squash_all++;
        if (prev_eval.flushed) begin
          if (!ins.flushed) cov_flush++;
          ins.flushed = 1'b1;
        end
        if (prev_eval.fault) begin
          ins.faulted = 1'b1;
          ins.fault_release = cycle - 1;
          ins.trap = !(ins.fof && prev_eval.fault_idx != 0);
          ins.cause = model_cause(prev_eval.fault_kind, ins.store);
          ins.tval = prev_eval.fault_tval;
          ins.fault_idx = prev_eval.fault_idx;
          if (ins.trap) begin
            traps.push_back(ins);
            cov_trap++;
          end else begin
            cov_trim++;
          end
          if (prev_eval.fault_tval != e.lane[prev_eval.fault_lane].va) cov_second_part_fault++;
          for (int i = prev_eval.fault_lane + 1; i < Lanes; i++) begin
            if (e.lane[i].active && e.st[e.lane[i].slot1] == SlotPending) cov_fault_above_pending++;
          end
        end
        if (e.last) begin
          records.push_back(prev_eval.record);
          record_instr.push_back(ins);
          ins.record_out = 1'b1;
          if (prev_eval.record.outcome == OutcomeComplete) cov_complete++;
          if (ins.flush_alloc) cov_flush_marked++;
        end
        shown_last = e.last;
      end else if (new_group) begin
        fail("result group with no entry allocated");
      end

      // record appearing, never while the last group of its instruction is held
      if (fault_valid !== (records.size() != 0 && !(result_valid && shown_last))) begin
        fail($sformatf(
             "fault_valid %0b with %0d records queued, last group held %0b",
             fault_valid,
             records.size(),
             result_valid && shown_last
             ));
      end
      if (records.size() != 0 && result_valid && shown_last && !result_ready) begin
        cov_record_behind_group++;
      end
      new_record = fault_valid && (!prev_fault_valid || prev_fault_fire);
      if (new_record) begin
        if (records.size() == 0) begin
          fail("fault record with none expected");
        end else begin
          fault_t  exp_rec;
          tb_instr ins;
          exp_rec = records[0];
          ins = record_instr[0];
          if (fault !== exp_rec) begin
            fail($sformatf("record of instr %0d: dut %p exp %p", ins.id, fault, exp_rec));
          end
          if (ins.has_expect && (fault.outcome != ins.expect_outcome ||
              (ins.expect_outcome inside {OutcomeTrap, OutcomeTrim} &&
               (fault.idx != ins.expect_idx || fault.cause != ins.expect_cause)))) begin
            fail($sformatf(
                 "directed record of instr %0d: dut %p, expected outcome %s idx %0d",
                 ins.id,
                 fault,
                 ins.expect_outcome.name(),
                 ins.expect_idx
                 ));
          end
        end
      end
      if (records.size() > 1) begin
        fail("second record released while one is held");
        records.delete();
        record_instr.delete();
      end

      // alloc port
      alive_count = alive.size();
      if (alloc_ready !== (alive_count < Entries)) begin
        fail($sformatf("alloc_ready %0b with %0d entries", alloc_ready, alive_count));
      end
      if (alloc_idx !== sb_idx_t'(alloc_count % Entries)) begin
        fail($sformatf("alloc_idx %0d, expected %0d", alloc_idx, alloc_count % Entries));
      end
      if (!alloc_ready) cov_ring_full++;
      if (result_valid && !result_ready) cov_result_stall++;
      if (fault_valid && !fault_ready) cov_fault_stall++;

      // pending report
      exp_pending = '0;
      foreach (alive[n]) begin
        for (int s = 0; s < NumSlots; s++) begin
          if (alive[n].st[s] == SlotPending) exp_pending[alive[n].trk[s]] = 1'b1;
        end
      end
      if (trk_pending !== exp_pending) begin
        fail($sformatf("trk_pending %h, expected %h", trk_pending, exp_pending));
      end

      // tag state
      fault_fire = fault_valid && fault_ready;
      for (int t = 0; t < NumTags; t++) begin
        bit      exp_squash;
        tb_instr ins;
        ins = tag_owner[t];
        exp_squash = 1'b0;
        if (ins != null && ins.started && ins.first_alloc <= cycle - 1) begin
          exp_squash = (ins.faulted && ins.fault_release <= cycle - 1) || ins.flushed ||
              model_flushed(ins);
        end
        exp_squash = exp_squash || window_open(t);
        if (tag_squash[t] !== exp_squash) begin
          fail($sformatf("tag_squash[%0d] %0b, expected %0b", t, tag_squash[t], exp_squash));
        end
        if (tag_done[t] !== (fault_fire && fault.tag == tag_t'(t))) begin
          fail($sformatf("tag_done[%0d] %0b", t, tag_done[t]));
        end
      end

      if (trap_window !== window_open(-1)) begin
        fail($sformatf("trap_window %0b", trap_window));
      end

      // head evaluation, grant rules
      ev = evaluate_head();
      if (grant_valid) begin
        cov_grant++;
        if (!ev.grant || ev.grant_trk != grant_trk) begin
          fail(
              $sformatf(
              "grant for trk %0d not allowed (model %0b trk %0d)", grant_trk, ev.grant, ev.grant_trk
              ));
        end
      end else if (ev.grant && prev_grant_cond && prev_grant_trk == ev.grant_trk) begin
        fail($sformatf("grant for trk %0d missing", ev.grant_trk));
      end
      prev_grant_cond = ev.grant;
      prev_grant_trk = ev.grant_trk;
      prev_eval = ev;

      // record accepted
      if (fault_fire && records.size() != 0) begin
        void'(records.pop_front());
        void'(record_instr.pop_front());
      end
      if (fault_fire) begin
        for (int i = 0; i < instrs.size(); i++) begin
          if (instrs[i].record_out && instrs[i].accept < 0 && instrs[i].tag == fault.tag) begin
            instrs[i].accept = cycle;
            tag_owner[fault.tag] = null;
            break;
          end
        end
      end

      prev_result_valid = result_valid;
      prev_result_fire  = result_valid && result_ready;
      prev_fault_valid  = fault_valid;
      prev_fault_fire   = fault_fire;
    endfunction

    // apply the inputs of the current cycle to the mirror
    function void apply_inputs();
      if (!rst_ni) return;

      if (alloc_valid && alloc_ready) begin
        tb_entry e;
        e = cur_alloc;
        e.seq = seq_count++;
        e.ring = int'(alloc_idx);
        e.alloc_cycle = cycle;
        for (int s = 0; s < NumSlots; s++) begin
          if (e.init[s] && !e.squash_all) begin
            e.st[s] = SlotResolved;
            e.rv[s] = e.init_res[s];
          end
        end
        if (e.first) begin
          e.ins.started = 1'b1;
          e.ins.first_alloc = cycle;
          if (model_flushed(e.ins)) cov_flush_in_window++;
        end
        alive.push_back(e);
        recent.push_back(e);
        alloc_count++;
        cur_alloc = null;
        while (recent.size() > 0 && recent[0].alloc_cycle < cycle - 4) void'(recent.pop_front());
      end

      // broadcast, slots pending at the start of the cycle
      if (res_valid) begin
        foreach (alive[n]) begin
          for (int s = 0; s < NumSlots; s++) begin
            if (alive[n].st[s] == SlotPending && alive[n].trk[s] == int'(res.res_trk) &&
                (!alive[n].ins.store || res.store_ok)) begin
              alive[n].st[s] = SlotResolved;
              alive[n].rv[s] = res.res;
            end
          end
        end
        if (!res.store_ok) cov_load_only_bcast++;
      end

      for (int p = 0; p < NumPorts; p++) begin
        if (t2_valid[p] && t2[p].hit && cur_t2_entry != null && !cur_t2_entry.released) begin
          cur_t2_entry.st[t2[p].lk.slot] = SlotResolved;
          cur_t2_entry.rv[t2[p].lk.slot] = '{kind: ResOk, bare: 1'b0, x: t2[p].x};
        end
        if (m_wr_valid[p] && cur_m_entry != null && !cur_m_entry.released) begin
          if (m_wr[p].pending) begin
            cur_m_entry.st[m_wr[p].slot]  = SlotPending;
            cur_m_entry.trk[m_wr[p].slot] = int'(m_wr[p].trk);
          end else begin
            cur_m_entry.st[m_wr[p].slot] = SlotResolved;
            cur_m_entry.rv[m_wr[p].slot] = m_wr[p].res;
          end
        end
      end

      // waiting tracker entries
      for (int t = 0; t < NumTrk; t++) begin
        bit m_match;
        m_match = 1'b0;
        for (int p = 0; p < NumPorts; p++) begin
          if (m_wr_valid[p] && m_wr[p].pending && int'(m_wr[p].trk) == t) m_match = 1'b1;
        end
        if (trk_state[t] == TrkWaiting && !trk_pending[t] && !m_match &&
            !(res_valid && int'(res.res_trk) == t)) begin
          trk_state[t] = TrkFree;
          pages[trk_page[t]].trk = -1;
          cov_pending_dropped++;
        end
        if (grant_valid && int'(grant_trk) == t) begin
          if (trk_state[t] == TrkBusy) trk_granted[t] = 1'b1;
          if (trk_state[t] == TrkWaiting && trk_final_due[t] < 0) begin
            trk_final_due[t] = cycle + 1 + int'(rnd(6));
          end
        end
      end
    endfunction

    // inputs of the next cycle
    function void next_inputs(int next);
      int       bcast;
      resolve_t bcast_data;
      bit       bcast_final;
      tb_entry  e;

      // resolve broadcast
      bcast = -1;
      bcast_data = '0;
      bcast_final = 1'b0;
      begin
        int start;
        start = int'(rnd(NumTrk));
        for (int k = 0; k < NumTrk && bcast < 0; k++) begin
          int t;
          t = (start + k) % NumTrk;
          if ((trk_state[t] == TrkBusy && trk_due[t] <= next) ||
              (trk_state[t] == TrkWaiting && trk_final_due[t] >= 0 && trk_final_due[t] <= next)) begin
            bcast = t;
          end
        end
      end
      if (bcast >= 0) begin
        tb_page p;
        p = pages[trk_page[bcast]];
        bcast_data.res_trk = trk_t'(bcast);
        bcast_data.store_ok = 1'b1;
        if (trk_state[bcast] == TrkWaiting || (needs_grant(p) && trk_granted[bcast])) begin
          bcast_data.res = final_res(p);
          bcast_final = 1'b1;
        end else if (needs_grant(p)) begin
          bcast_data.res = p.res;
          bcast_data.store_ok = 1'b0;
        end else begin
          bcast_data.res = p.res;
          bcast_final = 1'b1;
        end
      end

      // t2 of the entry allocated two cycles ago
      drv_t2_valid = '0;
      drv_t2 = '0;
      cur_t2_entry = null;
      e = null;
      foreach (recent[n]) begin
        if (recent[n].alloc_cycle == next - 2) e = recent[n];
      end
      if (e != null && !e.squash_all) begin
        cur_t2_entry = e;
        for (int s = 0; s < NumSlots; s++) begin
          if (e.page[s] >= 0 && !e.init[s]) begin
            tb_page    p;
            vtlb_rsp_t rsp;
            p = pages[e.page[s]];
            rsp = '0;
            rsp.lk.vpn = p.vpn;
            rsp.lk.gen = e.ins.gen;
            rsp.lk.store = e.ins.store;
            rsp.lk.sb = sb_idx_t'(e.ring);
            rsp.lk.slot = slot_t'(s);
            if (p.resident && !(e.ins.store && store_misses(p)) && chance(90)) begin
              rsp.hit = 1'b1;
              rsp.x   = p.res.x;
            end else begin
              e.miss[s] = 1'b1;
            end
            drv_t2_valid[s] = 1'b1;
            drv_t2[s] = rsp;
          end
        end
      end

      // m of the entry allocated three cycles ago
      drv_m_wr_valid = '0;
      drv_m_wr = '0;
      cur_m_entry = null;
      e = null;
      foreach (recent[n]) begin
        if (recent[n].alloc_cycle == next - 3) e = recent[n];
      end
      if (e != null && !e.squash_all) begin
        cur_m_entry = e;
        for (int s = 0; s < NumSlots; s++) begin
          if (e.miss[s]) begin
            tb_page   p;
            slot_wr_t wr;
            int       t;
            p = pages[e.page[s]];
            wr = '0;
            wr.sb = sb_idx_t'(e.ring);
            wr.slot = slot_t'(s);
            t = p.trk;
            if (t >= 0 && t == bcast && (!e.ins.store || bcast_data.store_ok)) begin
              wr.res = bcast_data.res;
            end else if (t >= 0 && trk_state[t] == TrkWaiting && !e.ins.store) begin
              wr.res = p.res;
            end else if (t >= 0) begin
              wr.pending = 1'b1;
              wr.trk = trk_t'(t);
            end else begin
              t = trk_alloc();
              if (t >= 0) begin
                trk_state[t] = TrkBusy;
                trk_page[t] = p.id;
                trk_due[t] = next + p.delay_lo + int'(rnd(p.delay_hi - p.delay_lo + 1));
                trk_granted[t] = 1'b0;
                trk_final_due[t] = -1;
                p.trk = t;
                wr.pending = 1'b1;
                wr.trk = trk_t'(t);
              end else begin
                wr.res = final_res(p);
              end
            end
            drv_m_wr_valid[s] = 1'b1;
            drv_m_wr[s] = wr;
          end
        end
      end

      // tracker state after the broadcast
      drv_res_valid = bcast >= 0;
      drv_res = bcast_data;
      if (bcast >= 0) begin
        tb_page p;
        p = pages[trk_page[bcast]];
        if (bcast_final) begin
          trk_state[bcast] = TrkFree;
          p.trk = -1;
          if (p.res.kind == ResOk) begin
            p.res = final_res(p);
            if (p.res.x.a && chance(50)) p.resident = 1'b1;
          end
        end else begin
          trk_state[bcast] = TrkWaiting;
          trk_final_due[bcast] = -1;
        end
      end

      // allocation
      if (cur_alloc == null && plan.size() != 0 && chance(k_alloc_pct)) begin
        tb_entry nxt;
        tb_instr ins;
        bit      go;
        nxt = plan[0];
        ins = nxt.ins;
        go  = 1'b1;
        if (nxt.first) begin
          go = tag_owner[0] == null || tag_owner[1] == null || tag_owner[2] == null ||
              tag_owner[3] == null;
          if (ins.after != null && ins.after.accept < 0) go = 1'b0;
          if (next < ins.start_at) go = 1'b0;
        end
        if (ins.empty_ring && alive.size() != 0) go = 1'b0;
        if (go) begin
          void'(plan.pop_front());
          if (nxt.first) begin
            for (int t = 0; t < NumTags; t++) begin
              int tag;
              tag = (ins.id + t) % NumTags;
              if (tag_owner[tag] == null) begin
                ins.tag = tag_t'(tag);
                tag_owner[tag] = ins;
                break;
              end
            end
          end else if (tag_squash[ins.tag]) begin
            nxt.squash_all = 1'b1;
          end
          if (ins.flush_alloc) nxt.squash_all = 1'b1;
          cur_alloc = nxt;
        end
      end
      drv_alloc_valid = cur_alloc != null;
      if (cur_alloc != null) begin
        sb_alloc_t a;
        a = '0;
        a.tag = cur_alloc.ins.tag;
        a.gen = cur_alloc.ins.gen;
        a.store = cur_alloc.ins.store;
        a.fof = cur_alloc.ins.fof;
        a.size = 2'(rnd(4));
        a.first = cur_alloc.first;
        a.last = cur_alloc.last;
        a.squash_all = cur_alloc.squash_all;
        a.flush = cur_alloc.ins.flush_alloc;
        for (int i = 0; i < NumLanes; i++) begin
          a.lane[i] = cur_alloc.lane[i];
        end
        for (int s = 0; s < NumSlots; s++) begin
          a.slot_used[s] = cur_alloc.page[s] >= 0 && !cur_alloc.squash_all;
          a.slot_init[s] = cur_alloc.init[s] && !cur_alloc.squash_all;
          a.slot_res[s]  = cur_alloc.init_res[s];
        end
        drv_alloc = a;
      end else begin
        drv_alloc = '0;
      end

      // output backpressure
      if (next < k_fault_hold_until) drv_fault_ready = 1'b0;
      else drv_fault_ready = chance(k_fault_pct);
      if (next >= k_result_hold_from && next < k_result_hold_until) drv_result_ready = 1'b0;
      else drv_result_ready = chance(k_result_pct);
    endfunction

    // test control
    function void reset_state();
      pages.delete();
      pool.delete();
      instrs.delete();
      traps.delete();
      plan.delete();
      alive.delete();
      recent.delete();
      records.delete();
      record_instr.delete();
      for (int t = 0; t < NumTags; t++) tag_owner[t] = null;
      for (int t = 0; t < MaxTrk; t++) begin
        trk_state[t] = TrkFree;
        trk_page[t] = -1;
        trk_due[t] = 0;
        trk_granted[t] = 1'b0;
        trk_final_due[t] = -1;
      end
      seq_count = 0;
      alloc_count = 0;
      instr_count = 0;
      last_release = 0;
      shown_last = 1'b0;
      cur_alloc = null;
      cur_t2_entry = null;
      cur_m_entry = null;
      prev_result_valid = 1'b0;
      prev_result_fire = 1'b0;
      prev_fault_valid = 1'b0;
      prev_fault_fire = 1'b0;
      prev_eval = empty_eval();
      prev_grant_cond = 1'b0;
      prev_grant_trk = '0;
    endfunction

    function void default_knobs();
      k_alloc_pct = 70;
      k_result_pct = 80;
      k_fault_pct = 70;
      k_hit_pct = 50;
      k_pf_pct = 4;
      k_af_pct = 2;
      k_perm_pct = 4;
      k_dclear_pct = 15;
      k_straddle_pct = 10;
      k_early_pct = 1;
      k_bare_pct = 5;
      k_store_pct = 35;
      k_fof_pct = 25;
      k_flush_alloc_pct = 2;
      k_min_entries = 1;
      k_max_entries = 6;
      k_delay_lo = 1;
      k_delay_hi = 30;
      k_slow_pct = 10;
      k_pages = 24;
      k_random_instrs = 0;
      k_fault_hold_until = 0;
      k_result_hold_from = 0;
      k_result_hold_until = 0;
      k_reset_at = -1;
    endfunction

    function void setup_random(int instrs_count);
      make_pool();
      for (int n = 0; n < instrs_count; n++) random_instr();
    endfunction

    function void expect_record(tb_instr ins, outcome_e outcome, int idx, cause_e cause);
      ins.has_expect = 1'b1;
      ins.expect_outcome = outcome;
      ins.expect_idx = elem_idx_t'(idx);
      ins.expect_cause = cause;
    endfunction

    function tb_page ok_page(bit resident, int delay);
      tb_page p;
      p = new_page(ResOk, resident, delay, delay);
      p.res.x.u = gen_ctx[0].priv == PrivU;
      return p;
    endfunction

    // element 5 faults while a slower miss on element 2 is outstanding
    function void setup_fault_before_slow_miss();
      tb_instr ins;
      tb_instr young;
      tb_instr later;
      tb_entry e;
      tb_page  fast_ok;
      tb_page  slow_ok;
      tb_page  fast_fault;
      tb_page  very_slow;
      k_result_pct = 100;
      k_fault_pct = 100;
      fast_ok = ok_page(1'b1, 1);
      slow_ok = ok_page(1'b0, 90);
      fast_fault = new_page(ResPageFault, 1'b0, 2, 2);
      very_slow = ok_page(1'b0, 400);
      ins = new_instr(1'b0, 1'b0, 1'b0);
      e = new_entry(ins, 1'b1, 1'b1);
      e.page[0] = fast_ok.id;
      e.page[1] = slow_ok.id;
      e.page[2] = fast_fault.id;
      e.page[3] = very_slow.id;
      for (int i = 0; i < Lanes; i++) begin
        int slot;
        slot = (i == 2) ? 1 : (i == 5) ? 2 : (i > 5) ? 3 : 0;
        set_lane(e, i, i, slot, 8 * i, -1, ResOk);
      end
      expect_record(ins, (Lanes > 5) ? OutcomeTrap : OutcomeComplete, 5, CauseLoadPage);
      young = new_instr(1'b0, 1'b0, 1'b0);
      e = new_entry(young, 1'b1, 1'b1);
      e.page[0] = very_slow.id;
      set_lane(e, 0, 0, 0, 0, -1, ResOk);
      if (Lanes > 5) expect_record(young, OutcomeFlush, 0, CauseNone);
      later = new_instr(1'b0, 1'b0, 1'b0);
      later.after = ins;
      e = new_entry(later, 1'b1, 1'b1);
      e.page[0] = fast_ok.id;
      set_lane(e, 0, 0, 0, 0, -1, ResOk);
      expect_record(later, OutcomeComplete, 0, CauseNone);
    endfunction

    // faults in either part of a straddling element
    function void setup_straddle();
      tb_instr ins;
      tb_entry e;
      tb_page  good;
      tb_page  bad;
      tb_page  denied;
      good = ok_page(1'b0, 5);
      bad = new_page(ResPageFault, 1'b0, 9, 9);
      denied = new_page(ResAccessFault, 1'b0, 3, 3);

      ins = new_instr(1'b0, 1'b0, 1'b0);
      e = new_entry(ins, 1'b1, 1'b1);
      e.page[0] = good.id;
      e.page[1] = bad.id;
      set_lane(e, 0, 0, 0, 16, -1, ResOk);
      set_lane(e, 1, 1, 0, 4093, 1, ResOk);
      expect_record(ins, OutcomeTrap, 1, CauseLoadPage);

      ins = serial_instr(1'b0, ins);
      e = new_entry(ins, 1'b1, 1'b1);
      e.page[0] = bad.id;
      e.page[1] = good.id;
      set_lane(e, 0, 0, 1, 16, -1, ResOk);
      set_lane(e, 1, 1, 0, 4094, 1, ResOk);
      expect_record(ins, OutcomeTrap, 1, CauseLoadPage);

      ins = serial_instr(1'b1, ins);
      e = new_entry(ins, 1'b1, 1'b1);
      e.page[0] = good.id;
      e.page[1] = denied.id;
      set_lane(e, 0, 0, 0, 4095, 1, ResOk);
      expect_record(ins, OutcomeTrap, 0, CauseStoreAccess);

      ins = serial_instr(1'b0, ins);
      e = new_entry(ins, 1'b1, 1'b1);
      e.page[0] = good.id;
      e.page[1] = good.id;
      e.page[2] = ok_page(1'b1, 1).id;
      set_lane(e, 0, 0, 0, 4090, 2, ResOk);
      expect_record(ins, OutcomeComplete, 0, CauseNone);
    endfunction

    // fault-only-first at index 0 traps, above it trims
    function void setup_fof();
      tb_instr ins;
      tb_instr young;
      tb_entry e;
      tb_page  good;
      tb_page  bad;
      good = ok_page(1'b1, 4);
      bad = new_page(ResPageFault, 1'b0, 6, 6);

      ins = new_instr(1'b0, 1'b1, 1'b0);
      e = new_entry(ins, 1'b1, 1'b0);
      e.page[0] = good.id;
      for (int i = 0; i < Lanes; i++) set_lane(e, i, i, 0, 8 * i, -1, ResOk);
      e = new_entry(ins, 1'b0, 1'b0);
      e.page[0] = good.id;
      e.page[1] = bad.id;
      for (int i = 0; i < Lanes; i++) set_lane(e, i, Lanes + i, (i == 1) ? 1 : 0, 8 * i, -1, ResOk);
      e = new_entry(ins, 1'b0, 1'b1);
      e.page[0] = good.id;
      for (int i = 0; i < Lanes; i++) set_lane(e, i, 2 * Lanes + i, 0, 8 * i, -1, ResOk);
      expect_record(ins, OutcomeTrim, Lanes + 1, CauseLoadPage);

      young = new_instr(1'b0, 1'b0, 1'b1);
      e = new_entry(young, 1'b1, 1'b1);
      e.page[0] = good.id;
      set_lane(e, 0, 0, 0, 0, -1, ResOk);
      expect_record(young, OutcomeComplete, 0, CauseNone);

      ins = new_instr(1'b0, 1'b1, 1'b0);
      e = new_entry(ins, 1'b1, 1'b1);
      e.page[0] = bad.id;
      e.page[1] = good.id;
      set_lane(e, 0, 0, 0, 0, -1, ResOk);
      set_lane(e, 1, 1, 1, 0, -1, ResOk);
      expect_record(ins, OutcomeTrap, 0, CauseLoadPage);

      young = new_instr(1'b0, 1'b0, 1'b1);
      e = new_entry(young, 1'b1, 1'b1);
      e.page[0] = good.id;
      set_lane(e, 0, 0, 0, 0, -1, ResOk);
      expect_record(young, OutcomeFlush, 0, CauseNone);
    endfunction

    // all-squashed and bare entries into an empty ring
    function void setup_empty_ring();
      tb_instr ins;
      tb_entry e;
      tb_page  bad;
      k_alloc_pct = 100;
      k_result_pct = 100;
      k_fault_pct = 100;
      bad = new_page(ResPageFault, 1'b0, 1, 1);

      for (int n = 0; n < 3; n++) begin
        ins = new_instr(1'b0, 1'b0, 1'b0);
        ins.empty_ring = 1'b1;
        e = new_entry(ins, 1'b1, 1'b1);
        make_bare(e);
        e.page[0] = 0;
        for (int i = 0; i < Lanes; i++) set_lane(e, i, i, 0, 8 * i, -1, ResOk);
        expect_record(ins, OutcomeComplete, 0, CauseNone);
      end

      ins = new_instr(1'b1, 1'b0, 1'b0);
      ins.empty_ring = 1'b1;
      e = new_entry(ins, 1'b1, 1'b0);
      set_lane(e, 0, 0, 0, 0, -1, ResPageFault);
      for (int n = 1; n < 5; n++) begin
        e = new_entry(ins, 1'b0, n == 4);
        e.page[0] = bad.id;
        for (int i = 0; i < Lanes; i++) set_lane(e, i, n * Lanes + i, 0, 8 * i, -1, ResOk);
      end
      expect_record(ins, OutcomeTrap, 0, CauseStorePage);

      ins = new_instr(1'b0, 1'b0, 1'b0);
      ins.empty_ring = 1'b1;
      ins.after = instrs[3];
      e = new_entry(ins, 1'b1, 1'b1);
      make_bare(e);
      set_lane(e, 0, 0, 0, 0, -1, ResAccessFault);
      set_lane(e, 1, 1, 0, 8, -1, ResOk);
      expect_record(ins, OutcomeTrap, 0, CauseLoadAccess);
    endfunction

    // trap flush of younger instructions, one of them started inside the window
    function void setup_trap_flush();
      tb_instr trap_ins;
      tb_instr young;
      tb_instr window;
      tb_instr later;
      tb_entry e;
      tb_page  good;
      tb_page  slow;
      tb_page  bad;
      k_result_pct = 100;
      k_fault_hold_until = 150;
      good = ok_page(1'b1, 2);
      slow = ok_page(1'b0, 60);
      bad = new_page(ResAccessFault, 1'b0, 5, 5);

      trap_ins = new_instr(1'b1, 1'b0, 1'b0);
      e = new_entry(trap_ins, 1'b1, 1'b0);
      e.page[0] = good.id;
      for (int i = 0; i < Lanes; i++) set_lane(e, i, i, 0, 8 * i, -1, ResOk);
      e = new_entry(trap_ins, 1'b0, 1'b1);
      e.page[0] = good.id;
      e.page[1] = bad.id;
      for (int i = 0; i < Lanes; i++) begin
        set_lane(e, i, Lanes + i, (i == Lanes - 1) ? 1 : 0, 8 * i, -1, ResOk);
      end
      expect_record(trap_ins, OutcomeTrap, 2 * Lanes - 1, CauseStoreAccess);

      young = new_instr(1'b0, 1'b0, 1'b1);
      for (int n = 0; n < 3; n++) begin
        e = new_entry(young, n == 0, n == 2);
        e.page[0] = slow.id;
        for (int i = 0; i < Lanes; i++) set_lane(e, i, n * Lanes + i, 0, 8 * i, -1, ResOk);
      end
      expect_record(young, OutcomeFlush, 0, CauseNone);

      window = new_instr(1'b0, 1'b0, 1'b0);
      window.start_at = 60;
      e = new_entry(window, 1'b1, 1'b1);
      e.page[0] = good.id;
      set_lane(e, 0, 0, 0, 0, -1, ResOk);
      expect_record(window, OutcomeFlush, 0, CauseNone);

      later = new_instr(1'b0, 1'b0, 1'b0);
      later.after = trap_ins;
      e = new_entry(later, 1'b1, 1'b1);
      e.page[0] = good.id;
      set_lane(e, 0, 0, 0, 0, -1, ResOk);
      expect_record(later, OutcomeComplete, 0, CauseNone);
    endfunction

    // D-bit grant rules
    function void setup_grant();
      tb_instr ins;
      tb_instr load;
      tb_entry e;
      tb_page  good;
      tb_page  dclear;
      tb_page  bad;
      tb_page  no_write;
      good = ok_page(1'b1, 2);
      bad = new_page(ResPageFault, 1'b0, 20, 20);
      no_write = ok_page(1'b0, 3);
      no_write.res.x.w = 1'b0;

      // a: lower lane page-faults
      dclear = ok_page(1'b0, 4);
      dclear.res.x.d = 1'b0;
      ins = new_instr(1'b1, 1'b0, 1'b0);
      e = new_entry(ins, 1'b1, 1'b1);
      e.page[0] = bad.id;
      e.page[1] = dclear.id;
      set_lane(e, 0, 0, 0, 0, -1, ResOk);
      set_lane(e, 1, 1, 1, 0, -1, ResOk);
      expect_record(ins, OutcomeTrap, 0, CauseStorePage);

      // b: lower lane fails the write check
      dclear = ok_page(1'b0, 4);
      dclear.res.x.d = 1'b0;
      ins = serial_instr(1'b1, ins);
      e = new_entry(ins, 1'b1, 1'b1);
      e.page[0] = no_write.id;
      e.page[1] = dclear.id;
      set_lane(e, 0, 0, 0, 0, -1, ResOk);
      set_lane(e, Lanes - 1, 4, 1, 0, -1, ResOk);
      expect_record(ins, OutcomeTrap, 0, CauseStorePage);

      // granted store, with a load of the same page resolved by a load-only broadcast
      dclear = ok_page(1'b0, 6);
      dclear.res.x.d = 1'b0;
      load = serial_instr(1'b0, ins);
      e = new_entry(load, 1'b1, 1'b1);
      e.page[0] = dclear.id;
      set_lane(e, 0, 0, 0, 0, -1, ResOk);
      expect_record(load, OutcomeComplete, 0, CauseNone);
      ins = new_instr(1'b1, 1'b0, 1'b0);
      e = new_entry(ins, 1'b1, 1'b1);
      e.page[0] = good.id;
      e.page[1] = dclear.id;
      for (int i = 0; i < Lanes; i++) set_lane(e, i, i, (i == Lanes / 2) ? 1 : 0, 8 * i, -1, ResOk);
      expect_record(ins, HwAd ? OutcomeComplete : OutcomeTrap, Lanes / 2, CauseStorePage);

      // second part of a straddling store on a D-clear page
      dclear = ok_page(1'b0, 3);
      dclear.res.x.d = 1'b0;
      ins = serial_instr(1'b1, ins);
      e = new_entry(ins, 1'b1, 1'b1);
      e.page[0] = good.id;
      e.page[1] = dclear.id;
      set_lane(e, 0, 0, 0, 4092, 1, ResOk);
      expect_record(ins, HwAd ? OutcomeComplete : OutcomeTrap, 0, CauseStorePage);

      // stores squashed by a trap: pending report drops after a load-only broadcast
      dclear = ok_page(1'b0, 5);
      dclear.res.x.d = 1'b0;
      load = serial_instr(1'b0, ins);
      e = new_entry(load, 1'b1, 1'b1);
      e.page[0] = dclear.id;
      set_lane(e, 0, 0, 0, 0, -1, ResOk);
      ins = new_instr(1'b1, 1'b0, 1'b0);
      e = new_entry(ins, 1'b1, 1'b1);
      e.page[0] = new_page(ResPageFault, 1'b0, 30, 30).id;
      e.page[1] = dclear.id;
      set_lane(e, 0, 0, 0, 0, -1, ResOk);
      set_lane(e, 1, 1, 1, 0, -1, ResOk);
      expect_record(ins, OutcomeTrap, 0, CauseStorePage);
    endfunction

    // the record stays hidden while the last group of its instruction is held
    function void setup_record_behind_group();
      tb_instr ins;
      tb_entry e;
      tb_page  good;
      good = ok_page(1'b1, 2);
      ins = new_instr(1'b0, 1'b0, 1'b0);
      e = new_entry(ins, 1'b1, 1'b1);
      e.page[0] = good.id;
      for (int i = 0; i < Lanes; i++) set_lane(e, i, i, 0, 8 * i, -1, ResOk);
      expect_record(ins, OutcomeComplete, 0, CauseNone);

      ins = serial_instr(1'b0, ins);
      ins.start_at = 60;
      for (int n = 0; n < 3; n++) begin
        e = new_entry(ins, n == 0, n == 2);
        e.page[0] = good.id;
        set_lane(e, 0, n, 0, 8 * n, -1, (n == 2) ? ResPageFault : ResOk);
      end
      expect_record(ins, OutcomeTrap, 2, CauseLoadPage);
    endfunction

    // instructions marked flushed by the front end, allocated after the window
    // has closed, report a flush even with a fault of their own
    function void setup_flush_marked();
      tb_instr trap_ins;
      tb_instr fof;
      tb_instr store;
      tb_instr later;
      tb_entry e;
      tb_page  good;
      tb_page  dclear;
      good = ok_page(1'b1, 2);
      dclear = ok_page(1'b0, 4);
      dclear.res.x.d = 1'b0;

      trap_ins = new_instr(1'b1, 1'b0, 1'b0);
      e = new_entry(trap_ins, 1'b1, 1'b1);
      e.page[0] = good.id;
      set_lane(e, 0, 0, 0, 0, -1, ResPageFault);
      set_lane(e, 1, 1, 0, 8, -1, ResOk);
      expect_record(trap_ins, OutcomeTrap, 0, CauseStorePage);

      fof = serial_instr(1'b0, trap_ins);
      fof.fof = 1'b1;
      fof.flush_alloc = 1'b1;
      for (int n = 0; n < 2; n++) begin
        e = new_entry(fof, n == 0, n == 1);
        e.page[0] = good.id;
        set_lane(e, 0, n, 0, 0, -1, (n == 0) ? ResPageFault : ResOk);
      end
      expect_record(fof, OutcomeFlush, 0, CauseNone);

      store = new_instr(1'b1, 1'b0, 1'b0);
      store.flush_alloc = 1'b1;
      e = new_entry(store, 1'b1, 1'b1);
      e.page[0] = dclear.id;
      set_lane(e, 0, 0, 0, 0, -1, ResOk);
      expect_record(store, OutcomeFlush, 0, CauseNone);

      later = serial_instr(1'b1, store);
      e = new_entry(later, 1'b1, 1'b1);
      e.page[0] = good.id;
      set_lane(e, 0, 0, 0, 0, -1, ResOk);
      expect_record(later, OutcomeComplete, 0, CauseNone);
    endfunction

    // D-clear pages that deny the store resolve store slots and fault at release
    function void setup_dclear_denied();
      tb_instr ins;
      tb_entry e;
      tb_page  no_write;
      tb_page  other_user;
      no_write = ok_page(1'b0, 5);
      no_write.res.x.w = 1'b0;
      no_write.res.x.d = 1'b0;
      other_user = ok_page(1'b0, 7);
      other_user.res.x.u = gen_ctx[0].priv != PrivU;
      other_user.res.x.d = 1'b0;

      ins = new_instr(1'b0, 1'b0, 1'b0);
      e = new_entry(ins, 1'b1, 1'b1);
      e.page[0] = no_write.id;
      set_lane(e, 0, 0, 0, 0, -1, ResOk);
      expect_record(ins, OutcomeComplete, 0, CauseNone);

      ins = new_instr(1'b1, 1'b0, 1'b0);
      e = new_entry(ins, 1'b1, 1'b1);
      e.page[0] = no_write.id;
      set_lane(e, 0, 0, 0, 0, -1, ResOk);
      set_lane(e, 1, 1, 0, 8, -1, ResOk);
      expect_record(ins, OutcomeTrap, 0, CauseStorePage);

      ins = serial_instr(1'b1, ins);
      e = new_entry(ins, 1'b1, 1'b1);
      e.page[0] = other_user.id;
      set_lane(e, 0, 0, 0, 0, -1, ResOk);
      if (HwAd && store_allowed(other_user.res)) begin
        expect_record(ins, OutcomeComplete, 0, CauseNone);
      end else begin
        expect_record(ins, OutcomeTrap, 0, CauseStorePage);
      end
    endfunction

    function void add_test(string name, longint unsigned seed);
      tests.push_back('{name: name, seed: seed});
    endfunction

    // knobs and plan of each test
    function void setup_test(string name);
      default_knobs();
      if (name == "fault_before_slow_miss") begin
        k_result_pct = 100;
        k_fault_pct  = 100;
        setup_fault_before_slow_miss();
      end else if (name == "straddle") begin
        setup_straddle();
      end else if (name == "fault_only_first") begin
        setup_fof();
      end else if (name == "empty_ring") begin
        k_alloc_pct  = 100;
        k_result_pct = 100;
        k_fault_pct  = 100;
        setup_empty_ring();
      end else if (name == "trap_flush") begin
        k_result_pct = 100;
        k_fault_hold_until = 150;
        setup_trap_flush();
      end else if (name == "grant") begin
        setup_grant();
      end else if (name == "record_behind_group") begin
        k_alloc_pct = 100;
        k_fault_pct = 100;
        k_result_pct = 100;
        k_result_hold_from = 3;
        k_result_hold_until = 40;
        setup_record_behind_group();
      end else if (name == "flush_marked") begin
        k_result_pct = 100;
        k_fault_hold_until = 60;
        setup_flush_marked();
      end else if (name == "dclear_denied") begin
        setup_dclear_denied();
      end else if (name.substr(0, 5) == "random") begin
        setup_random(300);
      end else if (name.substr(0, 11) == "backpressure") begin
        k_result_pct = 25;
        k_fault_pct  = 20;
        k_alloc_pct  = 95;
        setup_random(300);
      end else if (name.substr(0, 8) == "ring_full") begin
        k_result_hold_from = 50;
        k_result_hold_until = 400;
        k_alloc_pct = 100;
        k_min_entries = 16;
        k_max_entries = 30;
        setup_random(120);
      end else if (name.substr(0, 5) == "faults") begin
        k_pf_pct = 15;
        k_af_pct = 5;
        k_perm_pct = 15;
        k_early_pct = 3;
        k_fof_pct = 50;
        setup_random(300);
      end else if (name.substr(0, 3) == "dbit") begin
        k_store_pct = 70;
        k_dclear_pct = 50;
        k_pf_pct = 2;
        k_perm_pct = 2;
        setup_random(300);
      end else if (name.substr(0, 10) == "bare_sparse") begin
        k_bare_pct   = 50;
        k_alloc_pct  = 30;
        k_result_pct = 100;
        setup_random(200);
      end else if (name == "reset_in_traffic") begin
        k_alloc_pct = 100;
        k_reset_at = 400;
        k_random_instrs = 60;
        setup_random(200);
      end else begin
        $fatal(1, "unknown test %s", name);
      end
    endfunction

  endclass

  tb_engine eng = new;

  task automatic apply_reset();
    rst_ni <= 1'b0;
    alloc_valid <= 1'b0;
    alloc <= '0;
    t2_valid <= '0;
    t2 <= '0;
    m_wr_valid <= '0;
    m_wr <= '0;
    res_valid <= 1'b0;
    res <= '0;
    result_ready <= 1'b0;
    fault_ready <= 1'b0;
    repeat (3) @(posedge clk);
    if (result_valid !== 1'b0 || fault_valid !== 1'b0 || grant_valid !== 1'b0 ||
        trk_pending !== '0 || tag_squash !== '0) begin
      eng.fail("outputs active in reset");
    end
    eng.reset_state();
    cycle = 0;
  endtask

  task automatic start_test(string name, longint unsigned seed);
    test_name = name;
    errors = 0;
    rng = seed * 64'h9e37_79b9_7f4a_7c15 + 64'd1;
    void'(eng.rnd(2));
    gen_ctx[0] = '0;
    gen_ctx[0].mode = SatpSv39;
    gen_ctx[0].priv = eng.chance(50) ? PrivU : PrivS;
    gen_ctx[0].sum = eng.chance(50);
    gen_ctx[0].mxr = eng.chance(50);
    gen_ctx[1] = gen_ctx[0];
    gen_ctx[1].mode = SatpSv48;
    gen_ctx[1].asid = asid_t'(eng.rnd(65536));
    gen_ctx[1].sum = eng.chance(50);
    gen_ctx[1].mxr = eng.chance(50);
    apply_reset();
  endtask

  // runs until the plan is allocated and drained
  task automatic run_test();
    bit reset_done;
    reset_done = 1'b0;
    rst_ni <= 1'b1;
    eng.next_inputs(0);
    drive();
    forever begin
      @(posedge clk);
      eng.check_cycle();
      eng.apply_inputs();
      if (k_reset_at >= 0 && cycle == k_reset_at && !reset_done) begin
        reset_done = 1'b1;
        apply_reset();
        eng.make_pool();
        for (int n = 0; n < k_random_instrs; n++) eng.random_instr();
        rst_ni <= 1'b1;
        eng.next_inputs(0);
        drive();
        continue;
      end
      cycle++;
      eng.next_inputs(cycle);
      drive();
      if (plan.size() == 0 && alive.size() == 0 && cur_alloc == null && records.size() == 0 &&
          !fault_valid && !result_valid) begin
        bit busy;
        busy = 1'b0;
        for (int t = 0; t < NumTrk; t++) busy |= trk_state[t] != TrkFree;
        if (!busy) break;
      end
      if (alive.size() != 0 && cycle - last_release > StallLimit) begin
        eng.fail($sformatf("no release for %0d cycles, head entry %0d", StallLimit, alive[0].seq));
        break;
      end
      if (errors > 20) break;
    end
    @(posedge clk);
    foreach (instrs[i]) begin
      if (instrs[i].started && instrs[i].accept < 0) begin
        eng.fail($sformatf("instr %0d has no accepted record", instrs[i].id));
      end
    end
    if (errors == 0) begin
      tests_passed++;
      $display("PASS %s (%0d cycles, %0d entries)", test_name, cycle, seq_count);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", test_name, errors);
    end
  endtask

  initial begin
    int    seeds;
    string only;
    tests_passed = 0;
    tests_failed = 0;
    if (!$value$plusargs("seeds=%d", seeds)) seeds = 6;
    if (!$value$plusargs("test=%s", only)) only = "";
    eng.default_knobs();
    eng.reset_state();

    if ((only == "" || only == "directed") && Lanes == 8) begin
      eng.add_test("fault_before_slow_miss", 11);
      eng.add_test("straddle", 12);
      eng.add_test("fault_only_first", 13);
      eng.add_test("empty_ring", 14);
      eng.add_test("trap_flush", 15);
      eng.add_test("grant", 16);
      eng.add_test("record_behind_group", 17);
      eng.add_test("flush_marked", 18);
      eng.add_test("dclear_denied", 19);
    end
    if (only == "" || only == "random") begin
      for (int s = 1; s <= seeds; s++) eng.add_test($sformatf("random_%0d", s), 100 + s);
      for (int s = 1; s <= seeds / 2; s++) eng.add_test($sformatf("backpressure_%0d", s), 200 + s);
      for (int s = 1; s <= seeds / 2; s++) eng.add_test($sformatf("ring_full_%0d", s), 300 + s);
      for (int s = 1; s <= seeds / 2; s++) eng.add_test($sformatf("faults_%0d", s), 400 + s);
      for (int s = 1; s <= seeds / 2; s++) eng.add_test($sformatf("dbit_%0d", s), 500 + s);
      for (int s = 1; s <= seeds / 2; s++) eng.add_test($sformatf("bare_sparse_%0d", s), 600 + s);
      eng.add_test("reset_in_traffic", 700);
    end
    if (only != "" && only != "directed" && only != "random") eng.add_test(only, 1);

    foreach (tests[n]) begin
      start_test(tests[n].name, tests[n].seed);
      eng.setup_test(tests[n].name);
      run_test();
    end

    $display("coverage: early release %0d, fault above pending %0d, second part fault %0d",
             cov_release_early, cov_fault_above_pending, cov_second_part_fault);
    $display("coverage: trap %0d, trim %0d, complete %0d, flush %0d, flush started in window %0d",
             cov_trap, cov_trim, cov_complete, cov_flush, cov_flush_in_window);
    $display("coverage: grant cycles %0d, load-only broadcasts %0d, waiting entries dropped %0d",
             cov_grant, cov_load_only_bcast, cov_pending_dropped);
    $display(
        "coverage: ring full %0d, result stall %0d, fault stall %0d, squash_all %0d, bare at alloc+2 %0d",
        cov_ring_full, cov_result_stall, cov_fault_stall, cov_squash_all, cov_bare_release);
    $display("coverage: record behind its last group %0d, flushed by the front end's mark %0d",
             cov_record_behind_group, cov_flush_marked);
    if (only == "") begin
      if (cov_release_early == 0 || cov_fault_above_pending == 0 || cov_second_part_fault == 0 ||
          cov_trap == 0 || cov_trim == 0 || cov_flush == 0 || cov_flush_in_window == 0 ||
          cov_ring_full == 0 || cov_result_stall == 0 || cov_fault_stall == 0 ||
          cov_squash_all == 0 || cov_bare_release == 0 || cov_record_behind_group == 0 ||
          cov_flush_marked == 0 ||
          (HwAd && (cov_grant == 0 || cov_load_only_bcast == 0 || cov_pending_dropped == 0))) begin
        $display("FAIL coverage: a required cover point was not reached");
        tests_failed++;
      end else begin
        tests_passed++;
      end
    end
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "fault unit testbench failed");
    $finish;
  end

endmodule
