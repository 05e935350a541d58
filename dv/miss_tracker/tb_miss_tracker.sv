module tb_miss_tracker;
  import cvt_pkg::*;
  import trk_model_pkg::*;

  parameter bit HwAd = 1'b1;

  function automatic cvt_cfg_t make_cfg();
    cvt_cfg_t cfg;
    cfg       = CvtDefaultCfg;
    cfg.hw_ad = HwAd;
    return cfg;
  endfunction

  localparam cvt_cfg_t Cfg = make_cfg();
  localparam int Entries = Cfg.trk_entries;
  localparam int WalkSlots = Cfg.walk_slots;
  localparam int SlotIds = 256;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // design under test
  trk_in_t                   in;
  trk_out_t                  dut;
  logic       [NumPorts-1:0] m_wr_valid;
  slot_wr_t   [NumPorts-1:0] m_wr;
  logic       [ CreditW-1:0] credit_ret;
  logic                      res_valid;
  resolve_t                  res;
  logic                      vtlb_fill_valid;
  vtlb_fill_t                vtlb_fill;
  logic                      stlb_req_valid;
  stlb_req_t                 stlb_req;
  logic                      stlb_fill_valid;
  stlb_fill_t                stlb_fill;
  logic                      walk_req_valid;
  walk_req_t                 walk_req;
  logic                      walk_rsp_ready;
  logic       [  MaxTrk-1:0] kill;

  cvt_miss_tracker #(
    .Cfg(Cfg)
  ) dut_i (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .t2_valid_i       (in.t2_valid),
      .t2_i             (in.t2),
      .m_wr_valid_o     (m_wr_valid),
      .m_wr_o           (m_wr),
      .credit_ret_o     (credit_ret),
      .res_valid_o      (res_valid),
      .res_o            (res),
      .vtlb_fill_valid_o(vtlb_fill_valid),
      .vtlb_fill_o      (vtlb_fill),
      .stlb_req_valid_o (stlb_req_valid),
      .stlb_req_o       (stlb_req),
      .stlb_req_ready_i (in.stlb_req_ready),
      .stlb_rsp_valid_i (in.stlb_rsp_valid),
      .stlb_rsp_i       (in.stlb_rsp),
      .stlb_fill_valid_o(stlb_fill_valid),
      .stlb_fill_o      (stlb_fill),
      .walk_req_valid_o (walk_req_valid),
      .walk_req_o       (walk_req),
      .walk_req_ready_i (in.walk_req_ready),
      .walk_rsp_valid_i (in.walk_rsp_valid),
      .walk_rsp_i       (in.walk_rsp),
      .walk_rsp_ready_o (walk_rsp_ready),
      .kill_o           (kill),
      .trk_pending_i    (in.trk_pending),
      .grant_valid_i    (in.grant_valid),
      .grant_trk_i      (in.grant_trk),
      .gen_ctx_i        (in.gen_ctx),
      .gen_tlb_ok_i     (in.gen_tlb_ok),
      .gen_fill_ok_i    (in.gen_fill_ok),
      .gen_release_i    (in.gen_release),
      .fence_mark_i     (in.fence_mark),
      .fence_cmd_i      (in.fence_cmd)
  );

  always_comb begin
    dut.m_wr_valid      = m_wr_valid;
    dut.m_wr            = m_wr;
    dut.credit_ret      = credit_ret;
    dut.res_valid       = res_valid;
    dut.res             = res;
    dut.vtlb_fill_valid = vtlb_fill_valid;
    dut.vtlb_fill       = vtlb_fill;
    dut.stlb_req_valid  = stlb_req_valid;
    dut.stlb_req        = stlb_req;
    dut.stlb_fill_valid = stlb_fill_valid;
    dut.stlb_fill       = stlb_fill;
    dut.walk_req_valid  = walk_req_valid;
    dut.walk_req        = walk_req;
    dut.walk_rsp_ready  = walk_rsp_ready;
    dut.kill            = kill;
  end

  // random source, identical on every simulator
  longint unsigned rng_state;

  function automatic int unsigned rnd(int unsigned n);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (n == 0) ? 0 : int'(rng_state % longint'(n));
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd(100) < percent;
  endfunction

  // traffic knobs of one phase
  typedef struct {
    string name;
    int    cycles;
    int    issue_pct;
    int    group_max;
    int    pool;
    int    vtlb_hit_pct;
    int    store_pct;
    int    stlb_ready_pct;
    int    stlb_preload_pct;
    int    walk_ready_pct;
    int    walk_lat_min;
    int    walk_lat_max;
    int    walk_rsp_pct;
    int    dclear_pct;
    int    fault_pct;
    int    fence_permille;
    int    switch_permille;
    int    squash_pct;
    int    grant_pct;
  } knobs_t;

  knobs_t k;

  // page tables: one translation per address space and page
  typedef struct {
    res_kind_e kind;
    xlate_t    x;
  } page_t;

  typedef logic [AsidW+VpnW-1:0] page_key_t;

  page_t pages[page_key_t];

  typedef struct {
    xlate_t x;
    way_t   way;
  } stlb_word_t;

  stlb_word_t stlb_mem[page_key_t];

  function automatic bit load_permitted(xlate_t x, gen_ctx_t ctx);
    bit user_ok;
    user_ok = (ctx.priv == PrivU) ? x.u : (!x.u || ctx.sum);
    return (x.r || (x.x && ctx.mxr)) && user_ok;
  endfunction

  function automatic void touch_page(asid_t asid, vpn_t vpn, gen_ctx_t ctx);
    page_t     page;
    page_key_t key;
    int        roll;
    key = {asid, vpn};
    if (pages.exists(key)) return;
    roll = int'(rnd(100));
    page.kind = (roll < k.fault_pct * 2 / 3) ? ResPageFault :
        (roll < k.fault_pct) ? ResAccessFault : ResOk;
    page.x.ppn = ppn_t'(rnd(32'hffff_ffff));
    page.x.ppn = (page.x.ppn << 32) | ppn_t'(rnd(32'hffff_ffff));
    page.x.psize = chance(85) ? PgSize4K : pgsize_e'(rnd(5));
    page.x.r = chance(95);
    page.x.w = page.x.r && chance(75);
    page.x.x = chance(30);
    page.x.u = (ctx.priv == PrivU) ? chance(90) : chance(15);
    page.x.g = chance(10);
    page.x.a = HwAd ? chance(60) : chance(90);
    page.x.d = page.x.a && page.x.w && !chance(k.dclear_pct);
    pages[key] = page;
    if (page.kind == ResOk && page.x.a && chance(k.stlb_preload_pct)) begin
      stlb_mem[key] = '{x: page.x, way: way_t'(rnd(4))};
    end
  endfunction

  // generations
  bit       cur_gen;
  int       old_busy;
  gen_ctx_t gen_ctx          [NumGens];
  bit       gen_tlb_ok_other;

  function automatic gen_ctx_t new_ctx(asid_t other);
    gen_ctx_t ctx;
    ctx      = '0;
    ctx.mode = SatpSv39;
    ctx.asid = asid_t'(rnd(65536));
    if (ctx.asid == other) ctx.asid = ~other;
    ctx.root_ppn = ppn_t'(rnd(32'hffff_ffff));
    ctx.priv     = chance(70) ? PrivS : PrivU;
    ctx.sum      = chance(50);
    ctx.mxr      = chance(50);
    return ctx;
  endfunction

  // lookup pipeline from e2 to t2
  typedef struct {
    bit   valid[NumPorts];
    bit   hit[NumPorts];
    vpn_t vpn[NumPorts];
    int   id[NumPorts];
    bit   gen;
    bit   store;
    bit   exhausted;
  } group_t;

  group_t t1_group;
  group_t t2_group;
  group_t m_group;
  int     credits;
  int     res_history;

  // scoreboard slots
  typedef enum int {
    SlotFree,
    SlotFlight,
    SlotPending
  } slot_state_e;

  typedef struct {
    slot_state_e state;
    bit          gen;
    asid_t       asid;
    gen_ctx_t    ctx;
    vpn_t        vpn;
    bit          store;
    trk_t        trk;
    longint      age;
  } sb_slot_t;

  sb_slot_t slots       [SlotIds];
  int       free_ids    [      $];
  longint   slot_age;

  // fault unit grant
  bit       grant_valid;
  trk_t     grant_trk;
  int       grant_id;
  longint   grant_age;

  // shared tlb
  typedef struct {
    stlb_req_t req;
    int        due;
  } stlb_pipe_t;

  stlb_pipe_t stlb_pipe  [$];
  int         stlb_sweep;

  // walker
  typedef struct {
    bit   busy;
    bit   stale;
    bit   done;
    trk_t trk;
    vpn_t vpn;
    bit   gen;
    int   finish;
    res_t res;
  } walk_slot_t;

  walk_slot_t walk_slots    [WalkSlots];
  int         walk_offer;

  // run state
  trk_model   model;
  int         cycle;
  int         errors;
  int         tb_cov        [string];
  int         seed;
  bit         forced;
  vpn_t       forced_vpn;
  bit         forced_store;
  bit         release_reset;

  function automatic void tb_hit(string name);
    if (tb_cov.exists(name)) tb_cov[name]++;
    else tb_cov[name] = 1;
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void env_reset();
    foreach (slots[i]) slots[i].state = SlotFree;
    free_ids.delete();
    for (int i = 0; i < SlotIds; i++) free_ids.push_back(i);
    foreach (walk_slots[i]) walk_slots[i].busy = 0;
    walk_offer = -1;
    stlb_pipe.delete();
    stlb_sweep         = 0;
    t1_group.gen       = 0;
    t1_group.exhausted = 0;
    t2_group.exhausted = 0;
    m_group.exhausted  = 0;
    forced             = 0;
    foreach (t1_group.valid[p]) begin
      t1_group.valid[p] = 0;
      t2_group.valid[p] = 0;
      m_group.valid[p]  = 0;
    end
    credits          = Entries;
    res_history      = 0;
    grant_valid      = 0;
    cur_gen          = 0;
    old_busy         = 0;
    gen_ctx[0]       = new_ctx('0);
    gen_ctx[1]       = new_ctx(gen_ctx[0].asid);
    gen_tlb_ok_other = 1;
    model.reset();
  endfunction

  function automatic int alloc_id();
    int id;
    id = free_ids.pop_front();
    return id;
  endfunction

  function automatic void free_id(int id);
    slots[id].state = SlotFree;
    free_ids.push_back(id);
  endfunction

  // result checks against the page tables
  function automatic void check_resolved(int id, res_t r, string how);
    page_t page;
    sb_slot_t s;
    s    = slots[id];
    page = pages[{s.asid, s.vpn}];
    if (r.kind != page.kind) begin
      fail($sformatf("slot %0d (%s) got kind %0d, page has %0d", id, how, r.kind, page.kind));
      return;
    end
    if (r.kind != ResOk) return;
    if (r.x.ppn != page.x.ppn || r.x.psize != page.x.psize || r.x.r != page.x.r ||
        r.x.w != page.x.w || r.x.x != page.x.x || r.x.u != page.x.u || r.x.g != page.x.g)
      fail($sformatf(
           "slot %0d (%s) got a translation of another page: gen %0d asid %h vpn %h ppn %h/%h trk %0d",
           id,
           how,
           s.gen,
           s.asid,
           s.vpn,
           r.x.ppn,
           page.x.ppn,
           s.trk
           ));
    if ((r.x.a && !page.x.a) || (r.x.d && !page.x.d))
      fail($sformatf("slot %0d (%s) got a or d that the page table never had", id, how));
    if (HwAd && s.store && !r.x.d && store_permitted(r.x, s.ctx))
      fail($sformatf("store slot %0d (%s) resolved with d clear", id, how));
    if (HwAd && load_permitted(r.x, s.ctx) && !r.x.a)
      fail($sformatf("slot %0d (%s) resolved with a clear", id, how));
  endfunction

  function automatic void check_fill(vpn_t vpn, asid_t asid, xlate_t x, string what);
    page_key_t key;
    key = {asid, vpn};
    if (!pages.exists(key)) begin
      fail($sformatf("%s fill of an unknown page", what));
      return;
    end
    if (!(gen_ctx[cur_gen].asid == asid))
      fail($sformatf("%s fill for a generation that is not current", what));
    if (pages[key].kind != ResOk || x.ppn != pages[key].x.ppn || !x.a || (x.d && !pages[key].x.d))
      fail($sformatf("%s fill does not match the page table", what));
  endfunction

  // inputs of one cycle, from the environment state at its start
  task automatic drive();
    in = '0;

    // generations
    in.gen_ctx[0] = gen_ctx[0];
    in.gen_ctx[1] = gen_ctx[1];
    in.gen_tlb_ok = '0;
    in.gen_fill_ok = '0;
    in.gen_release = '0;
    in.gen_tlb_ok[cur_gen] = 1'b1;
    in.gen_tlb_ok[!cur_gen] = gen_tlb_ok_other;
    in.gen_fill_ok[cur_gen] = 1'b1;
    in.gen_release[!cur_gen] = old_busy == 0;

    // fence mark
    if (stlb_sweep == 0 && rnd(1000) < k.fence_permille) begin
      in.fence_mark           = 1'b1;
      in.fence_cmd.asid_valid = chance(50);
      in.fence_cmd.asid       = chance(80) ? gen_ctx[rnd(2)].asid : asid_t'(rnd(65536));
      in.fence_cmd.va_valid   = chance(50);
      in.fence_cmd.vpn        = vpn_t'(rnd(32'hffff_ffff));
    end

    // lookups at t2
    for (int p = 0; p < NumPorts; p++) begin
      in.t2_valid[p] = t2_group.valid[p];
      if (t2_group.valid[p]) begin
        in.t2[p].hit      = t2_group.hit[p];
        in.t2[p].lk.vpn   = t2_group.vpn[p];
        in.t2[p].lk.gen   = t2_group.gen;
        in.t2[p].lk.store = t2_group.store;
        in.t2[p].lk.sb    = sb_idx_t'(t2_group.id[p] >> SlotW);
        in.t2[p].lk.slot  = slot_t'(t2_group.id[p]);
      end
    end

    // scoreboard view
    for (int i = 0; i < SlotIds; i++) begin
      if (slots[i].state == SlotPending) in.trk_pending[slots[i].trk] = 1'b1;
    end
    if (grant_valid && !(slots[grant_id].state == SlotPending && slots[grant_id].age == grant_age))
      grant_valid = 0;
    if (grant_valid && chance(2)) grant_valid = 0;
    if (!grant_valid && chance(k.grant_pct)) begin
      longint best;
      best = -1;
      for (int i = 0; i < SlotIds; i++) begin
        if (slots[i].state == SlotPending && slots[i].store &&
            (best < 0 || slots[i].age < best)) begin
          best     = slots[i].age;
          grant_id = i;
        end
      end
      if (best >= 0) begin
        grant_valid = 1;
        grant_trk   = slots[grant_id].trk;
        grant_age   = slots[grant_id].age;
      end
    end
    in.grant_valid = grant_valid;
    in.grant_trk = grant_valid ? grant_trk : '0;

    // shared tlb
    in.stlb_req_ready = !in.fence_mark && stlb_sweep == 0 && chance(k.stlb_ready_pct);
    if (stlb_pipe.size() > 0 && stlb_pipe[0].due == cycle) begin
      bit        [MaxTrk-1:0] killed;
      stlb_req_t              req;
      page_key_t              key;
      killed = model.kill_mask(in);
      req    = stlb_pipe[0].req;
      void'(stlb_pipe.pop_front());
      if (killed[req.trk]) begin
        tb_hit("shared tlb response dropped by kill");
      end else begin
        key = {req.asid, req.vpn};
        in.stlb_rsp_valid = 1'b1;
        in.stlb_rsp.trk = req.trk;
        if (req.match_ok && stlb_mem.exists(key)) begin
          in.stlb_rsp.x         = stlb_mem[key].x;
          in.stlb_rsp.way_valid = 1'b1;
          in.stlb_rsp.way       = stlb_mem[key].way;
          in.stlb_rsp.hit       = !(HwAd && req.store && !stlb_mem[key].x.d);
        end
      end
    end

    // walker
    begin
      bit free_slot;
      free_slot = 0;
      foreach (walk_slots[i]) if (!walk_slots[i].busy) free_slot = 1;
      in.walk_req_ready = free_slot && !in.fence_mark && chance(k.walk_ready_pct);
    end
    foreach (walk_slots[i]) begin
      if (walk_slots[i].busy && !walk_slots[i].done && walk_slots[i].finish <= cycle) begin
        if (walk_slots[i].stale) walk_slots[i].busy = 0;
        else finish_walk(i);
      end
    end
    if (walk_offer < 0 && chance(k.walk_rsp_pct)) begin
      int start;
      start = int'(rnd(WalkSlots));
      for (int n = 0; n < WalkSlots; n++) begin
        int i;
        i = (start + n) % WalkSlots;
        if (walk_offer < 0 && walk_slots[i].busy && walk_slots[i].done) walk_offer = i;
      end
    end
    if (walk_offer >= 0) begin
      in.walk_rsp_valid = 1'b1;
      in.walk_rsp.trk   = walk_slots[walk_offer].trk;
      in.walk_rsp.res   = walk_slots[walk_offer].res;
      if (in.fence_mark) tb_hit("walk result held over the mark cycle");
    end
  endtask

  // leaf of a walk: a set on a permitted access, d only under the grant
  function automatic void finish_walk(int i);
    page_key_t key;
    gen_ctx_t  ctx;
    page_t     page;
    ctx                    = gen_ctx[walk_slots[i].gen];
    key                    = {ctx.asid, walk_slots[i].vpn};
    page                   = pages[key];
    walk_slots[i].res      = '0;
    walk_slots[i].res.kind = page.kind;
    if (page.kind == ResOk) begin
      if (HwAd && load_permitted(page.x, ctx)) page.x.a = 1;
      if (HwAd && store_permitted(
              page.x, ctx
          ) && !page.x.d && grant_valid && grant_trk == walk_slots[i].trk) begin
        page.x.a = 1;
        page.x.d = 1;
        tb_hit("walk set d under the grant");
      end
      pages[key] = page;
      walk_slots[i].res.x = page.x;
    end
    walk_slots[i].done = 1;
  endfunction

  // lookup group at e2
  function automatic void issue();
    int    want;
    bit    gen;
    asid_t asid;
    vpn_t  base;
    int    picks[$];
    foreach (t1_group.valid[p]) t1_group.valid[p] = 0;
    t1_group.exhausted = 0;
    if (forced) begin
      issue_one(forced_vpn, forced_store);
      forced = 0;
      return;
    end
    if (!chance(k.issue_pct)) return;
    gen  = (old_busy > 0 && chance(30)) ? !cur_gen : cur_gen;
    want = 1 + int'(rnd(k.group_max));
    if (want > credits) want = credits;
    if (want > free_ids.size()) want = free_ids.size();
    if (want == 0) begin
      tb_hit("issue held for credits");
      return;
    end
    base = vpn_t'({gen_ctx[gen].asid, 12'h000});
    while (picks.size() < want) begin
      int v;
      bit seen;
      v    = int'(rnd(k.pool));
      seen = 0;
      foreach (picks[i]) if (picks[i] == v) seen = 1;
      if (!seen) picks.push_back(v);
      if (picks.size() >= k.pool) break;
    end
    t1_group.gen = gen;
    t1_group.store = chance(k.store_pct);
    asid = gen_ctx[gen].asid;
    foreach (picks[n]) begin
      int id;
      id = alloc_id();
      t1_group.valid[n] = 1;
      t1_group.vpn[n]   = base + vpn_t'(picks[n]);
      t1_group.hit[n]   = chance(k.vtlb_hit_pct);
      t1_group.id[n]    = id;
      touch_page(asid, t1_group.vpn[n], gen_ctx[gen]);
      slots[id].state = SlotFlight;
      slots[id].gen   = gen;
      slots[id].asid  = asid;
      slots[id].ctx   = gen_ctx[gen];
      slots[id].vpn   = t1_group.vpn[n];
      slots[id].store = t1_group.store;
      slots[id].age   = slot_age++;
      credits--;
    end
    t1_group.exhausted = credits == 0;
  endfunction

  // single lookup of a chosen page, current generation
  function automatic void issue_one(vpn_t vpn, bit store);
    int id;
    id                = alloc_id();
    t1_group.gen      = cur_gen;
    t1_group.store    = store;
    t1_group.valid[0] = 1;
    t1_group.vpn[0]   = vpn;
    t1_group.hit[0]   = 0;
    t1_group.id[0]    = id;
    slots[id].state   = SlotFlight;
    slots[id].gen     = cur_gen;
    slots[id].asid    = gen_ctx[cur_gen].asid;
    slots[id].ctx     = gen_ctx[cur_gen];
    slots[id].vpn     = vpn;
    slots[id].store   = store;
    slots[id].age     = slot_age++;
    credits--;
  endfunction

  function automatic void compare();
    trk_out_t e;
    e = model.out;
    if (dut.m_wr_valid !== e.m_wr_valid)
      fail($sformatf("m_wr_valid %b, expected %b", dut.m_wr_valid, e.m_wr_valid));
    for (int p = 0; p < NumPorts; p++) begin
      if (!e.m_wr_valid[p]) continue;
      if (dut.m_wr[p].sb !== e.m_wr[p].sb || dut.m_wr[p].slot !== e.m_wr[p].slot ||
          dut.m_wr[p].pending !== e.m_wr[p].pending || dut.m_wr[p].trk !== e.m_wr[p].trk ||
          (!e.m_wr[p].pending && dut.m_wr[p].res !== e.m_wr[p].res))
        fail($sformatf(
             "m_wr[%0d] pending %b trk %0d, expected pending %b trk %0d",
             p,
             dut.m_wr[p].pending,
             dut.m_wr[p].trk,
             e.m_wr[p].pending,
             e.m_wr[p].trk
             ));
    end
    if (dut.credit_ret !== e.credit_ret)
      fail($sformatf("credit_ret %0d, expected %0d", dut.credit_ret, e.credit_ret));
    if (dut.res_valid !== e.res_valid || (e.res_valid && dut.res !== e.res))
      fail($sformatf(
           "res valid %b trk %0d store_ok %b, expected valid %b trk %0d store_ok %b",
           dut.res_valid,
           dut.res.res_trk,
           dut.res.store_ok,
           e.res_valid,
           e.res.res_trk,
           e.res.store_ok
           ));
    if (dut.vtlb_fill_valid !== e.vtlb_fill_valid ||
        (e.vtlb_fill_valid && dut.vtlb_fill !== e.vtlb_fill))
      fail("vtlb fill differs");
    if (dut.stlb_fill_valid !== e.stlb_fill_valid ||
        (e.stlb_fill_valid && (dut.stlb_fill.vpn !== e.stlb_fill.vpn ||
                               dut.stlb_fill.asid !== e.stlb_fill.asid ||
                               dut.stlb_fill.x !== e.stlb_fill.x ||
                               dut.stlb_fill.way_valid !== e.stlb_fill.way_valid ||
                               (e.stlb_fill.way_valid && dut.stlb_fill.way !== e.stlb_fill.way))))
      fail("stlb fill differs");
    if (dut.stlb_req_valid !== e.stlb_req_valid ||
        (e.stlb_req_valid && dut.stlb_req !== e.stlb_req))
      fail($sformatf(
           "stlb request valid %b trk %0d, expected valid %b trk %0d",
           dut.stlb_req_valid,
           dut.stlb_req.trk,
           e.stlb_req_valid,
           e.stlb_req.trk
           ));
    if (dut.walk_req_valid !== e.walk_req_valid ||
        (e.walk_req_valid && dut.walk_req !== e.walk_req))
      fail($sformatf(
           "walk request valid %b trk %0d, expected valid %b trk %0d",
           dut.walk_req_valid,
           dut.walk_req.trk,
           e.walk_req_valid,
           e.walk_req.trk
           ));
    if (dut.walk_rsp_ready !== e.walk_rsp_ready) fail("walk_rsp_ready differs");
    if (dut.kill !== e.kill) fail($sformatf("kill %h, expected %h", dut.kill, e.kill));
  endfunction

  // environment reactions to the transfers of the cycle
  function automatic void update();
    trk_out_t o;
    o = model.out;

    // broadcast applies to slots pending at the start of the cycle
    if (o.res_valid) begin
      for (int i = 0; i < SlotIds; i++) begin
        if (slots[i].state == SlotPending && slots[i].trk == o.res.res_trk &&
            (!slots[i].store || o.res.store_ok)) begin
          check_resolved(i, o.res.res, "broadcast");
          free_id(i);
        end
      end
    end
    if (o.vtlb_fill_valid) check_fill(o.vtlb_fill.vpn, o.vtlb_fill.asid, o.vtlb_fill.x, "vtlb");
    if (o.stlb_fill_valid) begin
      page_key_t key;
      key = {o.stlb_fill.asid, o.stlb_fill.vpn};
      check_fill(o.stlb_fill.vpn, o.stlb_fill.asid, o.stlb_fill.x, "stlb");
      if (stlb_sweep == 0) begin
        // a 4 KiB fill must land on the copy that the shared tlb already holds
        if (o.stlb_fill.x.psize == PgSize4K && stlb_mem.exists(key) &&
            !(o.stlb_fill.way_valid && o.stlb_fill.way == stlb_mem[key].way)) begin
          fail($sformatf("stlb fill of asid %h vpn %h leaves a second copy beside way %0d",
                         o.stlb_fill.asid, o.stlb_fill.vpn, stlb_mem[key].way));
        end
        stlb_mem[key] = '{
            x: o.stlb_fill.x,
            way: o.stlb_fill.way_valid ? o.stlb_fill.way : way_t'(rnd(4))
        };
      end
    end

    // credits exhausted at e2 while the tracker resolves in every cycle up to m
    res_history = ((res_history << 1) | int'(o.res_valid)) & 15;
    if (m_group.exhausted && res_history == 15) begin
      foreach (model.allocated[p]) begin
        if (model.allocated[p])
          tb_hit("allocation after credits ran out at e2, resolutions in every cycle to m");
      end
    end

    // m stage writes
    for (int p = 0; p < NumPorts; p++) begin
      int id;
      if (!m_group.valid[p] || m_group.hit[p]) continue;
      id = m_group.id[p];
      if (!o.m_wr_valid[p]) begin
        free_id(id);
        continue;
      end
      if (slots[id].state != SlotFlight) fail($sformatf("m write to slot %0d not in flight", id));
      if (o.m_wr[p].pending) begin
        slots[id].state = SlotPending;
        slots[id].trk   = o.m_wr[p].trk;
      end else begin
        check_resolved(id, o.m_wr[p].res, "m stage");
        free_id(id);
      end
    end

    // generation release abandons what is left of that generation
    for (int g = 0; g < NumGens; g++) begin
      if (!in.gen_release[g]) continue;
      for (int i = 0; i < SlotIds; i++) begin
        if (slots[i].state == SlotPending && slots[i].gen == g) free_id(i);
      end
    end

    // squashed lanes leave the scoreboard
    if (chance(k.squash_pct)) begin
      int pick;
      pick = -1;
      for (int n = 0; n < 8; n++) begin
        int i;
        i = int'(rnd(SlotIds));
        if (slots[i].state == SlotPending && (slots[i].store || chance(20))) pick = i;
      end
      if (pick >= 0) begin
        tb_hit("pending slot squashed");
        free_id(pick);
      end
    end

    // shared tlb
    if (o.stlb_req_valid && in.stlb_req_ready)
      stlb_pipe.push_back('{req: o.stlb_req, due: cycle + 2});
    if (in.fence_mark) begin
      page_key_t covered[$];
      stlb_sweep = 1 + int'(rnd(12));
      foreach (stlb_mem[key]) begin
        if (!in.fence_cmd.asid_valid ||
            (key[AsidW+VpnW-1:VpnW] == in.fence_cmd.asid && !stlb_mem[key].x.g))
          covered.push_back(key);
      end
      foreach (covered[i]) stlb_mem.delete(covered[i]);
    end else if (stlb_sweep > 0) begin
      stlb_sweep--;
    end
    for (int i = stlb_pipe.size() - 1; i >= 0; i--) begin
      if (o.kill[stlb_pipe[i].req.trk]) begin
        tb_hit("shared tlb lookup killed in flight");
        stlb_pipe.delete(i);
      end
    end

    // walker
    if (in.walk_rsp_valid && o.walk_rsp_ready) begin
      walk_slots[walk_offer].busy = 0;
      walk_offer = -1;
    end else if (in.walk_rsp_valid && in.fence_mark) begin
      tb_hit("walk result refused in the mark cycle");
    end
    if (o.walk_req_valid && in.walk_req_ready) begin
      int i;
      i = -1;
      foreach (walk_slots[j]) begin
        if (walk_slots[j].busy && !walk_slots[j].stale && walk_slots[j].trk == o.walk_req.trk)
          fail($sformatf("second walk for entry %0d", o.walk_req.trk));
        if (!walk_slots[j].busy && i < 0) i = j;
      end
      walk_slots[i].busy = 1;
      walk_slots[i].stale = 0;
      walk_slots[i].done = 0;
      walk_slots[i].trk = o.walk_req.trk;
      walk_slots[i].vpn = o.walk_req.vpn;
      walk_slots[i].gen = o.walk_req.gen;
      walk_slots[i].finish = cycle + k.walk_lat_min +
          int'(rnd(k.walk_lat_max - k.walk_lat_min + 1));
    end
    foreach (walk_slots[i]) begin
      if (walk_slots[i].busy && o.kill[walk_slots[i].trk] && !walk_slots[i].stale) begin
        walk_slots[i].stale = 1;
        tb_hit("walk killed");
        if (walk_slots[i].done) begin
          walk_slots[i].busy = 0;
          if (walk_offer == i) walk_offer = -1;
        end
      end
    end

    // credits: t2 hits return at once, the tracker returns the rest
    credits += int'(o.credit_ret);
    for (int p = 0; p < NumPorts; p++) begin
      if (t2_group.valid[p] && t2_group.hit[p]) begin
        credits++;
        free_id(t2_group.id[p]);
      end
    end
    if (credits > Entries || credits < 0) fail($sformatf("front end holds %0d credits", credits));

    // generations: the old one finishes, then a context write may switch
    if (old_busy > 0) old_busy--;
    if (in.gen_release[!cur_gen] && rnd(
            1000
        ) < k.switch_permille && !t1_has(
            !cur_gen
        ) && !t2_has(
            !cur_gen
        )) begin
      gen_ctx[!cur_gen] = new_ctx(gen_ctx[cur_gen].asid);
      cur_gen           = !cur_gen;
      old_busy          = 20 + int'(rnd(300));
      gen_tlb_ok_other  = !chance(25);
      tb_hit("context switch");
    end
  endfunction

  function automatic bit t1_has(bit gen);
    foreach (t1_group.valid[p]) if (t1_group.valid[p] && t1_group.gen == gen) return 1;
    return 0;
  endfunction

  function automatic bit t2_has(bit gen);
    foreach (t2_group.valid[p]) if (t2_group.valid[p] && t2_group.gen == gen) return 1;
    return 0;
  endfunction

  // every pending slot waits on a live entry of its own page
  function automatic void check_pending();
    for (int i = 0; i < SlotIds; i++) begin
      int e;
      if (slots[i].state != SlotPending) continue;
      e = int'(slots[i].trk);
      if (!model.ent[e].valid || model.ent[e].vpn != slots[i].vpn ||
          model.ent[e].gen != slots[i].gen)
        fail($sformatf("slot %0d pending on entry %0d, which does not hold its page", i, e));
    end
  endfunction

  task automatic cycle_step(bit do_issue);
    trk_t dut_trk[NumPorts];
    @(negedge clk);
    if (release_reset) begin
      rst_n         = 1'b1;
      release_reset = 0;
    end
    check_pending();
    drive();
    #1;
    foreach (dut_trk[p]) dut_trk[p] = dut.m_wr[p].trk;
    model.step(in, dut_trk);
    compare();
    foreach (model.errors[i]) fail(model.errors[i]);
    model.errors.delete();
    update();
    m_group  = t2_group;
    t2_group = t1_group;
    if (do_issue) issue();
    else foreach (t1_group.valid[p]) t1_group.valid[p] = 0;
    cycle++;
  endtask

  // reset in the middle of traffic, with a lookup in the first cycle after it
  task automatic mid_reset();
    @(negedge clk);
    rst_n = 1'b0;
    in    = '0;
    repeat (3) begin
      @(negedge clk);
      #1;
      if (m_wr_valid !== '0 || res_valid || stlb_req_valid || walk_req_valid || walk_rsp_ready ||
          vtlb_fill_valid || stlb_fill_valid || kill !== '0 || credit_ret !== '0)
        fail("outputs active during reset");
      cycle++;
    end
    env_reset();
    release_reset = 1;
    tb_hit("reset in mid-traffic");
    k.issue_pct = 100;
    issue();
    t2_group = t1_group;
    foreach (t2_group.hit[p]) t2_group.hit[p] = 0;
    foreach (t1_group.valid[p]) t1_group.valid[p] = 0;
    if (t2_group.valid[0]) tb_hit("lookup in the first cycle after reset");
  endtask

  task automatic run_phase(knobs_t knobs);
    k = knobs;
    $display("phase %s from cycle %0d", knobs.name, cycle);
    for (int n = 0; n < knobs.cycles && errors < 20; n++) cycle_step(1);
  endtask

  task automatic drain();
    int n;
    k.fence_permille  = 0;
    k.switch_permille = 0;
    k.squash_pct      = 0;
    k.grant_pct       = 100;
    k.walk_ready_pct  = 100;
    k.walk_rsp_pct    = 100;
    k.stlb_ready_pct  = 100;
    old_busy          = old_busy > 10 ? 10 : old_busy;
    for (n = 0; n < 4000 && errors < 20; n++) begin
      bit busy;
      cycle_step(0);
      busy = model.valid_count() != 0 || credits != Entries;
      for (int i = 0; i < SlotIds; i++) if (slots[i].state != SlotFree) busy = 1;
      if (!busy && n > 8) break;
    end
    if (model.valid_count() != 0)
      fail($sformatf("%0d entries left after drain", model.valid_count()));
    if (credits != Entries)
      fail($sformatf("%0d credits after drain, expected %0d", credits, Entries));
    for (int i = 0; i < SlotIds; i++)
      if (slots[i].state != SlotFree) fail($sformatf("slot %0d never resolved", i));
  endtask

  task automatic quiet(int cycles);
    for (int n = 0; n < cycles && errors < 20; n++) cycle_step(1);
  endtask

  task automatic force_lookup(vpn_t vpn, bit store);
    forced       = 1;
    forced_vpn   = vpn;
    forced_store = store;
    cycle_step(1);
  endtask

  // A load resolves a d-clear page from the shared tlb and the entry waits. A second lookup
  // follows at every offset, so it meets the entry while it resolves, in the cycle in which it
  // would be freed and after it.
  // a readable, writable page with A set and D clear for the current generation
  function automatic page_t writable_clean_page();
    page_t page;
    page.kind   = ResOk;
    page.x      = '0;
    page.x.ppn  = ppn_t'(rnd(32'hffff_ffff));
    page.x.r    = 1;
    page.x.w    = 1;
    page.x.u    = gen_ctx[cur_gen].priv == PrivU;
    page.x.a    = 1;
    return page;
  endfunction

  task automatic directed_dclear();
    knobs_t knobs;
    knobs                 = base_knobs("directed", 0);
    knobs.issue_pct       = 0;
    knobs.fence_permille  = 0;
    knobs.switch_permille = 0;
    knobs.squash_pct      = 0;
    knobs.grant_pct       = 100;
    knobs.stlb_ready_pct  = 100;
    knobs.walk_ready_pct  = 100;
    knobs.walk_rsp_pct    = 100;
    k                     = knobs;
    for (int second = 0; second < 2; second++) begin
      for (int offset = 1; offset <= 12; offset++) begin
        page_t     page;
        vpn_t      vpn;
        asid_t     asid;
        page_key_t key;
        quiet(40);
        asid          = gen_ctx[cur_gen].asid;
        vpn           = vpn_t'({asid, 12'h800}) + vpn_t'(second * 16 + offset);
        key           = {asid, vpn};
        page          = writable_clean_page();
        pages[key]    = page;
        stlb_mem[key] = '{x: page.x, way: way_t'(rnd(4))};
        force_lookup(vpn, 0);
        repeat (offset - 1) cycle_step(1);
        force_lookup(vpn, second == 0);
      end
    end
    quiet(40);
  endtask

  // A store meets a writable D-clear page that the shared TLB does not hold. Its walk without
  // the grant fills a D-clear copy, and the fill after the granted walk must replace that copy.
  // In the later variants a load misses first and the store joins its entry or follows it.
  task automatic directed_dirty_refill();
    knobs_t knobs;
    knobs                 = base_knobs("dirty refill", 0);
    knobs.issue_pct       = 0;
    knobs.fence_permille  = 0;
    knobs.switch_permille = 0;
    knobs.squash_pct      = 0;
    knobs.grant_pct       = 0;
    knobs.stlb_ready_pct  = 100;
    knobs.walk_ready_pct  = 100;
    knobs.walk_rsp_pct    = 100;
    knobs.walk_lat_min    = 10;
    knobs.walk_lat_max    = 10;
    k                     = knobs;
    for (int variant = 0; variant < 10; variant++) begin
      page_t     page;
      vpn_t      vpn;
      asid_t     asid;
      page_key_t key;
      quiet(40);
      k.grant_pct = 0;
      asid        = gen_ctx[cur_gen].asid;
      vpn         = vpn_t'({asid, 12'hc00}) + vpn_t'(variant);
      key         = {asid, vpn};
      page        = writable_clean_page();
      pages[key]  = page;
      stlb_mem.delete(key);
      if (variant == 0) begin
        force_lookup(vpn, 1);
      end else begin
        force_lookup(vpn, 0);
        repeat (3 * variant - 2) cycle_step(1);
        force_lookup(vpn, 1);
      end
      quiet(60);
      if (!stlb_mem.exists(key) || stlb_mem[key].x.d)
        fail($sformatf("dirty refill %0d: no D-clear copy before the grant", variant));
      k.grant_pct = 100;
      quiet(60);
      if (!pages[key].x.d) fail($sformatf("dirty refill %0d: D never set", variant));
      if (!stlb_mem.exists(key) || !stlb_mem[key].x.d)
        fail($sformatf("dirty refill %0d: the shared TLB copy kept D clear", variant));
    end
    quiet(40);
  endtask

  function automatic knobs_t base_knobs(string name, int cycles);
    knobs_t knobs;
    knobs.name             = name;
    knobs.cycles           = cycles;
    knobs.issue_pct        = 60;
    knobs.group_max        = 4;
    knobs.pool             = 24;
    knobs.vtlb_hit_pct     = 30;
    knobs.store_pct        = 40;
    knobs.stlb_ready_pct   = 80;
    knobs.stlb_preload_pct = 40;
    knobs.walk_ready_pct   = 70;
    knobs.walk_lat_min     = 4;
    knobs.walk_lat_max     = 40;
    knobs.walk_rsp_pct     = 70;
    knobs.dclear_pct       = 40;
    knobs.fault_pct        = 10;
    knobs.fence_permille   = 5;
    knobs.switch_permille  = 5;
    knobs.squash_pct       = 5;
    knobs.grant_pct        = 30;
    return knobs;
  endfunction

  // required events, each seen at least once per run
  function automatic void report_coverage();
    string need[$];
    need = '{
        "four merges in one cycle",
        "four allocations in one cycle",
        "allocation takes the last free entry",
        "allocation of a page tracked at e2",
        "load merged in the resolve cycle",
        "store merged in the resolve cycle, store_ok",
        "fence kill in state lookup_pend",
        "fence kill in state lookup_flight",
        "fence kill in state walk_pend",
        "fence kill in state walking",
        "fence kill in state resolving",
        "released in state walking",
        "released in state lookup_flight",
        "lookup dropped at m, generation released",
        "shared tlb hit",
        "shared tlb miss",
        "stlb fill",
        "vtlb fill from shared tlb hit",
        "fault resolved without fill",
        "translation resolved without fill, generation not current",
        "walker backpressure",
        "shared tlb backpressure",
        "walk result discarded, entry killed"
    };
    if (HwAd) begin
      need.push_back("store merged in the resolve cycle of a d-clear translation");
      need.push_back("store matched a waiting entry in its free cycle");
      need.push_back("load took the kept translation");
      need.push_back("waiting entry freed");
      need.push_back("granted entry looks up again");
      need.push_back("resolution of loads only, entry waits");
      need.push_back("fence kill in state wait_head");
      need.push_back("shared tlb d-clear store miss");
      need.push_back("stlb fill into kept way");
    end
    foreach (model.cov[name]) $display("  cover %-60s %0d", name, model.cov[name]);
    foreach (tb_cov[name]) $display("  cover %-60s %0d", name, tb_cov[name]);
    foreach (need[i]) begin
      if (!model.cov.exists(need[i])) fail($sformatf("never covered: %s", need[i]));
    end
    need = '{
        "walk result held over the mark cycle",
        "reset in mid-traffic",
        "lookup in the first cycle after reset",
        "shared tlb lookup killed in flight",
        "pending slot squashed",
        "walk result refused in the mark cycle",
        "allocation after credits ran out at e2, resolutions in every cycle to m"
    };
    if (HwAd) need.push_back("walk set d under the grant");
    foreach (need[i]) begin
      if (!tb_cov.exists(need[i])) fail($sformatf("never covered: %s", need[i]));
    end
  endfunction

  initial begin
    knobs_t knobs;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    model     = new(Entries, HwAd);
    k         = base_knobs("reset", 1);
    env_reset();
    in     = '0;
    cycle  = 0;
    errors = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // merges: a few pages, slow walks
    knobs = base_knobs("merge", 3000);
    knobs.pool = 6;
    knobs.issue_pct = 90;
    knobs.vtlb_hit_pct = 10;
    knobs.walk_lat_min = 30;
    knobs.walk_lat_max = 80;
    run_phase(knobs);

    // full tracker: every lookup misses, resolutions return credits every cycle
    knobs = base_knobs("full", 3000);
    knobs.pool = 40;
    knobs.issue_pct = 100;
    knobs.vtlb_hit_pct = 20;
    knobs.stlb_preload_pct = 70;
    knobs.stlb_ready_pct = 100;
    knobs.walk_ready_pct = 100;
    knobs.walk_lat_min = 2;
    knobs.walk_lat_max = 8;
    knobs.walk_rsp_pct = 100;
    knobs.fence_permille = 0;
    knobs.switch_permille = 0;
    run_phase(knobs);

    // d-clear translations under store intent
    knobs = base_knobs("dclear", 4000);
    knobs.pool = 10;
    knobs.store_pct = 50;
    knobs.dclear_pct = 90;
    knobs.grant_pct = 10;
    knobs.squash_pct = 15;
    knobs.stlb_preload_pct = 60;
    run_phase(knobs);

    // waiting entries meeting new lookups in their last cycle
    knobs = base_knobs("wait", 3000);
    knobs.pool = 4;
    knobs.issue_pct = 70;
    knobs.group_max = 2;
    knobs.vtlb_hit_pct = 0;
    knobs.store_pct = 30;
    knobs.dclear_pct = 100;
    knobs.stlb_preload_pct = 100;
    knobs.stlb_ready_pct = 100;
    knobs.fault_pct = 0;
    knobs.grant_pct = 5;
    knobs.squash_pct = 30;
    run_phase(knobs);

    // fences
    knobs = base_knobs("fence", 3000);
    knobs.fence_permille = 60;
    knobs.walk_lat_min = 10;
    knobs.walk_rsp_pct = 40;
    run_phase(knobs);

    // generation switches and releases
    knobs = base_knobs("switch", 3000);
    knobs.switch_permille = 40;
    knobs.pool = 12;
    run_phase(knobs);

    mid_reset();

    directed_dclear();
    if (HwAd) directed_dirty_refill();

    // walker and shared tlb backpressure
    knobs = base_knobs("backpressure", 3000);
    knobs.walk_ready_pct = 15;
    knobs.walk_rsp_pct = 20;
    knobs.stlb_ready_pct = 30;
    run_phase(knobs);

    // everything at once
    knobs = base_knobs("mixed", 6000);
    knobs.fence_permille = 20;
    knobs.switch_permille = 10;
    knobs.dclear_pct = 60;
    knobs.pool = 16;
    run_phase(knobs);

    drain();
    report_coverage();
    if (errors == 0)
      $display("PASS tb_miss_tracker hw_ad=%0d seed=%0d cycles=%0d", HwAd, seed, cycle);
    else $display("FAIL tb_miss_tracker hw_ad=%0d seed=%0d errors=%0d", HwAd, seed, errors);
    if (errors != 0) $fatal(1, "miss tracker test failed");
    $finish;
  end

endmodule
