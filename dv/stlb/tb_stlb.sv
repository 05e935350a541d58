module tb_stlb;
  import cvt_pkg::*;

  localparam cvt_cfg_t Cfg = CvtDefaultCfg;
  localparam int unsigned Sets = Cfg.stlb_sets;
  localparam int unsigned SpEntries = Cfg.sp_entries;
  localparam int SweepCycles = int'(Sets) + 1;

  typedef struct {
    vpn_t   vpn;
    asid_t  asid;
    xlate_t x;
  } entry_t;

  typedef struct {
    stlb_req_t req;
    int        due;
    bit        killed;
    bit        hit4k;
    entry_t    entry4k;
    bit        hitsp;
    entry_t    entrysp;
  } flight_t;

  typedef struct {
    bit     valid;
    entry_t entry;
    way_t   way;
  } refill_t;

  logic clk;
  logic rst_n;
  logic req_valid;
  stlb_req_t req;
  logic req_ready;
  logic rsp_valid;
  stlb_rsp_t rsp;
  logic [MaxTrk-1:0] kill;
  logic fill_valid;
  stlb_fill_t fill;
  logic fence_mark;
  fence_cmd_t fence_cmd;
  logic fence_done;

  cvt_stlb #(
      .Cfg(Cfg)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_valid_i (req_valid),
      .req_i       (req),
      .req_ready_o (req_ready),
      .rsp_valid_o (rsp_valid),
      .rsp_o       (rsp),
      .kill_i      (kill),
      .fill_valid_i(fill_valid),
      .fill_i      (fill),
      .fence_mark_i(fence_mark),
      .fence_cmd_i (fence_cmd),
      .fence_done_o(fence_done)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reference state
  entry_t model4k[$];
  entry_t modelsp[$];
  flight_t flight[$];
  refill_t refills[MaxTrk];
  stlb_rsp_t rsp_seen[MaxTrk];
  bit rsp_got[MaxTrk];

  int cycle_no;
  bit loose;
  int checks;
  int errors;
  bit clearing;
  int done_due;
  int done_seen;
  int mark_seen;
  int accepted;
  int responses;
  int fences[4];
  int store_d_misses;
  int refill_count;
  trk_t next_trk;

  function automatic void fail(string msg);
    errors++;
    $display("%0t cycle %0d ERROR %s", $time, cycle_no, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      fail(msg);
    end
  endfunction

  // reference lookups
  function automatic bit covers(entry_t e, vpn_t vpn, asid_t asid);
    return ((e.vpn ^ vpn) & vpn_mask(e.x.psize)) == '0 && (e.x.g || e.asid == asid);
  endfunction

  function automatic bit find4k(stlb_req_t r, output entry_t e);
    if (!r.match_ok) return 0;
    foreach (model4k[i]) begin
      if (covers(model4k[i], r.vpn, r.asid)) begin
        e = model4k[i];
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit findsp(stlb_req_t r, output entry_t e);
    int n = 0;
    if (!r.match_ok) return 0;
    foreach (modelsp[i]) begin
      if (covers(modelsp[i], r.vpn, r.asid)) begin
        e = modelsp[i];
        n++;
      end
    end
    if (n > 1) fail("reference holds overlapping superpages");
    return n != 0;
  endfunction

  function automatic bit overlaps(entry_t a, entry_t b);
    return (a.x.g || b.x.g || a.asid == b.asid) &&
        ((a.vpn ^ b.vpn) & vpn_mask(a.x.psize) & vpn_mask(b.x.psize)) == '0;
  endfunction

  function automatic bit fence_covers(entry_t e, fence_cmd_t f);
    if (f.asid_valid && (e.x.g || e.asid != f.asid)) return 0;
    if (f.va_valid && ((e.vpn ^ f.vpn) & vpn_mask(e.x.psize)) != '0) return 0;
    return 1;
  endfunction

  function automatic int set_count(vpn_t vpn);
    int n = 0;
    foreach (model4k[i]) begin
      if (model4k[i].vpn[7:0] == vpn[7:0]) n++;
    end
    return n;
  endfunction

  function automatic void model_fill(stlb_fill_t f);
    entry_t e;
    e = '{vpn: f.vpn, asid: f.asid, x: f.x};
    if (f.x.psize == PgSize4K) begin
      if (f.way_valid) begin
        for (int i = model4k.size() - 1; i >= 0; i--) begin
          if (model4k[i].vpn == f.vpn && overlaps(model4k[i], e)) model4k.delete(i);
        end
      end
      model4k.push_back(e);
    end else begin
      for (int i = modelsp.size() - 1; i >= 0; i--) begin
        if (overlaps(modelsp[i], e)) modelsp.delete(i);
      end
      modelsp.push_back(e);
    end
  endfunction

  function automatic void model_fence(fence_cmd_t f);
    for (int i = model4k.size() - 1; i >= 0; i--) begin
      if (fence_covers(model4k[i], f)) model4k.delete(i);
    end
    for (int i = modelsp.size() - 1; i >= 0; i--) begin
      if (fence_covers(modelsp[i], f)) modelsp.delete(i);
    end
    foreach (refills[i]) refills[i].valid = 0;
  endfunction

  function automatic void model_reset();
    model4k.delete();
    modelsp.delete();
    flight.delete();
    foreach (refills[i]) refills[i].valid = 0;
    clearing = 0;
    done_due = -1;
  endfunction

  // response check against the reference
  function automatic void check_response(flight_t f);
    entry_t e;
    bit sp_hit;
    bit exp_hit;
    bit exp_way_valid;
    xlate_t exp_x;
    bit needs_d;

    sp_hit = f.hitsp;
    e = f.entrysp;
    needs_d = Cfg.hw_ad && f.req.store;
    exp_hit = 0;
    exp_way_valid = 0;
    exp_x = '0;
    if (f.hit4k) begin
      exp_x = f.entry4k.x;
      exp_hit = !(needs_d && !exp_x.d);
      exp_way_valid = 1;
    end else if (sp_hit) begin
      exp_x   = e.x;
      exp_hit = !(needs_d && !exp_x.d);
    end

    check(rsp.trk == f.req.trk, $sformatf("response trk %0d, expected %0d", rsp.trk, f.req.trk));
    if (loose) return;
    check(rsp.hit == exp_hit, $sformatf(
          "trk %0d vpn %h asid %h store %0d: hit %0d, expected %0d",
          f.req.trk,
          f.req.vpn,
          f.req.asid,
          f.req.store,
          rsp.hit,
          exp_hit
          ));
    check(rsp.way_valid == exp_way_valid, $sformatf(
          "trk %0d vpn %h: way_valid %0d, expected %0d",
          f.req.trk,
          f.req.vpn,
          rsp.way_valid,
          exp_way_valid
          ));
    if (exp_hit || exp_way_valid) begin
      check(rsp.x == exp_x, $sformatf(
            "trk %0d vpn %h: translation %h, expected %h", f.req.trk, f.req.vpn, rsp.x, exp_x));
    end
    if (exp_way_valid && !exp_hit && rsp.way_valid) begin
      store_d_misses++;
      refills[f.req.trk] = '{valid: 1, entry: f.entry4k, way: rsp.way};
    end
  endfunction

  // per-cycle monitor, sampled at the falling edge
  function automatic void monitor();
    flight_t f;
    entry_t  e;

    if (!rst_n) begin
      check(!req_ready && !rsp_valid && !fence_done, "output active during reset");
      model_reset();
      return;
    end

    foreach (flight[i]) begin
      if (kill[flight[i].req.trk]) flight[i].killed = 1;
    end

    if (flight.size() != 0 && flight[0].due == cycle_no) begin
      f = flight.pop_front();
      if (f.killed) begin
        check(!rsp_valid, $sformatf("killed lookup trk %0d responded", f.req.trk));
      end else begin
        check(rsp_valid, $sformatf("lookup trk %0d got no response", f.req.trk));
        if (rsp_valid) begin
          check_response(f);
          rsp_seen[f.req.trk] = rsp;
          rsp_got[f.req.trk]  = 1;
          responses++;
        end
      end
    end else begin
      check(!rsp_valid, "response without a lookup");
    end

    check(req_ready == (!fill_valid && !clearing && !fence_mark), $sformatf(
          "req_ready %0d with fill %0d clearing %0d mark %0d",
          req_ready,
          fill_valid,
          clearing,
          fence_mark
          ));

    if (req_valid && req_ready) begin
      f = '{
          req: req,
          due: cycle_no + 2,
          killed: kill[req.trk],
          hit4k: 0,
          entry4k: e,
          hitsp: 0,
          entrysp: e
      };
      f.hit4k = find4k(req, f.entry4k);
      f.hitsp = findsp(req, f.entrysp);
      flight.push_back(f);
      accepted++;
    end

    if (fill_valid && !clearing && !fence_mark) begin
      model_fill(fill);
    end

    check(fence_done == (clearing && cycle_no == done_due), $sformatf(
          "fence_done %0d, due in cycle %0d", fence_done, done_due));
    if (fence_done) begin
      done_seen = cycle_no;
      clearing  = 0;
    end

    if (fence_mark) begin
      model_fence(fence_cmd);
      clearing  = 1;
      mark_seen = cycle_no;
      if (!fence_cmd.va_valid && !fence_cmd.asid_valid) done_due = cycle_no + 1;
      else if (fence_cmd.va_valid) done_due = cycle_no + 2;
      else done_due = cycle_no + SweepCycles;
    end
  endfunction

  // stimulus
  task automatic idle_inputs();
    req_valid = 0;
    req = '0;
    fill_valid = 0;
    fill = '0;
    fence_mark = 0;
    fence_cmd = '0;
    kill = '0;
  endtask

  task automatic cycle();
    @(negedge clk);
    monitor();
    @(posedge clk);
    cycle_no++;
    #1;
    idle_inputs();
  endtask

  task automatic cycles(int n);
    repeat (n) cycle();
  endtask

  task automatic reset_dut(int n);
    rst_n = 0;
    cycles(n);
    rst_n = 1;
  endtask

  function automatic xlate_t make_x(ppn_t ppn, pgsize_e psize, bit g, bit d);
    xlate_t x;
    x = '{
        ppn: ppn,
        psize: psize,
        r: 1,
        w: 1,
        x: $urandom_range(1),
        u: $urandom_range(1),
        g: g,
        a: 1,
        d: d
    };
    return x;
  endfunction

  task automatic drive_lookup(vpn_t vpn, asid_t asid, bit store, bit match_ok = 1);
    req_valid = 1;
    req = '{vpn: vpn, asid: asid, match_ok: match_ok, store: store, trk: next_trk};
    rsp_got[next_trk] = 0;
    next_trk++;
  endtask

  task automatic drive_fill(vpn_t vpn, asid_t asid, xlate_t x, bit way_valid = 0, way_t way = '0);
    fill_valid = 1;
    fill = '{vpn: vpn, asid: asid, x: x, way_valid: way_valid, way: way};
  endtask

  // lookup and wait for its response
  task automatic lookup(vpn_t vpn, asid_t asid, bit store, output stlb_rsp_t r,
                        input bit match_ok = 1);
    trk_t t;
    t = next_trk;
    drive_lookup(vpn, asid, store, match_ok);
    cycles(3);
    check(rsp_got[t], $sformatf("no response for directed lookup of %h", vpn));
    r = rsp_seen[t];
  endtask

  task automatic fill_one(vpn_t vpn, asid_t asid, xlate_t x, bit way_valid = 0, way_t way = '0);
    drive_fill(vpn, asid, x, way_valid, way);
    cycle();
  endtask

  task automatic drive_fence(bit va_valid, vpn_t vpn, bit asid_valid, asid_t asid);
    fence_mark = 1;
    fence_cmd  = '{asid_valid: asid_valid, asid: asid, va_valid: va_valid, vpn: vpn};
    foreach (flight[i]) begin
      if (!asid_valid || flight[i].req.asid == asid) kill[flight[i].req.trk] = 1;
    end
    fences[{va_valid, asid_valid}]++;
  endtask

  // fence with lookups and fills offered while it clears
  task automatic fence_run(bit va_valid, vpn_t vpn, bit asid_valid, asid_t asid, bit traffic = 1);
    drive_fence(va_valid, vpn, asid_valid, asid);
    cycle();
    while (clearing) begin
      if (traffic && $urandom_range(3) == 0) begin
        drive_lookup(vpn, asid, 0);
      end else if (traffic && $urandom_range(3) == 0) begin
        drive_fill(vpn, asid, make_x(ppn_t'($urandom), PgSize4K, 0, 1));
      end
      cycle();
      if (cycle_no - mark_seen > 300) begin
        fail("fence never finished");
        break;
      end
    end
  endtask

  function automatic bit expect_hit(stlb_rsp_t r, ppn_t ppn, string what);
    bit ok = r.hit && r.x.ppn == ppn;
    check(ok, $sformatf("%s: hit %0d ppn %h, expected ppn %h", what, r.hit, r.x.ppn, ppn));
    return ok;
  endfunction

  function automatic vpn_t vpn_of(int hi, int set);
    return vpn_t'((hi << 8) | set);
  endfunction

  // directed cases
  task automatic test_basic();
    stlb_rsp_t r;
    vpn_t v = vpn_of(32'h123, 8'h10);

    fill_one(v, 16'h1, make_x(44'hA_0000, PgSize4K, 0, 1));
    lookup(v, 16'h1, 0, r);
    void'(expect_hit(r, 44'hA_0000, "basic load"));
    check(r.way_valid && r.way == 0, "first fill of an empty set goes to way 0");
    lookup(v, 16'h2, 0, r);
    check(!r.hit, "other ASID misses");
    lookup(v, 16'h1, 0, r, 0);
    check(!r.hit && !r.way_valid, "match_ok clear never hits");
    lookup(v ^ 36'h100, 16'h1, 0, r);
    check(!r.hit, "same set, other tag misses");

    fill_one(vpn_of(32'h124, 8'h10), 16'h7, make_x(44'hB_0000, PgSize4K, 1, 1));
    lookup(vpn_of(32'h124, 8'h10), 16'h3, 1, r);
    void'(expect_hit(r, 44'hB_0000, "global store"));
    check(r.way == 1, "second fill of the set goes to way 1");

    // back to back lookups, one a cycle
    for (int i = 0; i < 6; i++) begin
      drive_lookup(i[0] ? v : vpn_of(32'h124, 8'h10), 16'h1, 0);
      cycle();
    end
    cycles(3);
    check(responses >= 10, "back to back lookups answered");
  endtask

  task automatic test_fill_priority();
    stlb_rsp_t r;
    vpn_t v = vpn_of(32'h200, 8'h21);

    // the monitor checks that the lookup is refused beside the fill
    drive_lookup(v, 16'h1, 0);
    drive_fill(v, 16'h1, make_x(44'hC_0000, PgSize4K, 0, 1));
    cycle();
    cycles(3);
    lookup(v, 16'h1, 0, r);
    void'(expect_hit(r, 44'hC_0000, "lookup after a refused one"));

    // fill then lookup of the same page in the next cycle
    drive_fill(vpn_of(32'h201, 8'h21), 16'h1, make_x(44'hC_0001, PgSize4K, 0, 1));
    cycle();
    lookup(vpn_of(32'h201, 8'h21), 16'h1, 0, r);
    void'(expect_hit(r, 44'hC_0001, "lookup right after its fill"));
  endtask

  // a store hit on a D-clear page returns its way and the refill overwrites that way
  task automatic test_dirty_refill();
    stlb_rsp_t r;
    way_t ways[4];
    way_t dirty_way;
    int set = 8'h05;

    for (int i = 0; i < 4; i++) begin
      fill_one(vpn_of(32'h300 + i, set), 16'h4, make_x(44'hD_0000 + i, PgSize4K, 0, i != 2));
    end
    for (int i = 0; i < 4; i++) begin
      lookup(vpn_of(32'h300 + i, set), 16'h4, 0, r);
      void'(expect_hit(r, 44'hD_0000 + i, "full set load"));
      ways[i] = r.way;
    end
    check(
        ways[0] != ways[1] && ways[0] != ways[2] && ways[0] != ways[3] && ways[1] != ways[2] &&
          ways[1] != ways[3] && ways[2] != ways[3],
        "four pages of a set in four ways");

    lookup(vpn_of(32'h302, set), 16'h4, 1, r);
    check(!r.hit && r.way_valid && r.way == ways[2], "store on a D-clear page returns its way");
    dirty_way = r.way;
    lookup(vpn_of(32'h302, set), 16'h4, 0, r);
    check(r.hit && !r.x.d && r.way_valid && r.way == ways[2], "load on a D-clear page hits");

    fill_one(vpn_of(32'h302, set), 16'h4, make_x(44'hD_0002, PgSize4K, 0, 1), 1, dirty_way);
    refill_count++;
    lookup(vpn_of(32'h302, set), 16'h4, 1, r);
    check(r.hit && r.x.d && r.way == dirty_way, "store hits the refilled way");
    for (int i = 0; i < 4; i++) begin
      lookup(vpn_of(32'h300 + i, set), 16'h4, 0, r);
      void'(expect_hit(r, 44'hD_0000 + i, "set intact after the refill"));
      check(r.way == ways[i], "no way moved after the refill");
    end
  endtask

  // A granted store lookup can follow the D-clear fill of its own walk by one cycle. It must
  // find that copy, and the fill into the returned way must leave one copy in the set.
  task automatic test_dirty_lookup_after_fill();
    stlb_rsp_t r;
    trk_t t;
    int set = 8'h0c;
    vpn_t v = vpn_of(32'h340, set);

    fill_one(vpn_of(32'h341, set), 16'h4, make_x(44'hD_1001, PgSize4K, 0, 1));
    drive_fill(v, 16'h4, make_x(44'hD_1000, PgSize4K, 0, 0));
    cycle();
    t = next_trk;
    drive_lookup(v, 16'h4, 1);
    cycles(3);
    r = rsp_seen[t];
    check(rsp_got[t] && !r.hit && r.way_valid && !r.x.d,
          "store lookup right after a D-clear fill returns its way");

    fill_one(v, 16'h4, make_x(44'hD_1000, PgSize4K, 0, 1), 1, r.way);
    refill_count++;
    lookup(v, 16'h4, 1, r);
    check(r.hit && r.x.d, "store hits the refilled copy");

    // two more pages fill the set, which only fits if the refilled page holds one way
    for (int i = 2; i < 4; i++) begin
      fill_one(vpn_of(32'h340 + i, set), 16'h4, make_x(44'hD_1000 + i, PgSize4K, 0, 1));
    end
    for (int i = 0; i < 4; i++) begin
      lookup(vpn_of(32'h340 + i, set), 16'h4, 0, r);
      void'(expect_hit(r, 44'hD_1000 + i, "set holds one copy of the refilled page"));
    end
  endtask

  // replacement against an independent tree model
  task automatic test_replacement();
    stlb_rsp_t r;
    logic [2:0] tree;
    way_t victim;
    int set = 8'h09;
    int order[6] = '{2, 0, 3, 1, 2, 0};

    tree = '0;
    for (int i = 0; i < 4; i++) begin
      fill_one(vpn_of(32'h400 + i, set), 16'h5, make_x(44'hE_0000 + i, PgSize4K, 0, 1));
      tree[0] = !i[1];
      if (i[1]) tree[2] = !i[0];
      else tree[1] = !i[0];
    end
    foreach (order[k]) begin
      lookup(vpn_of(32'h400 + order[k], set), 16'h5, 0, r);
      check(r.way == way_t'(order[k]), "way order after invalid-first fills");
      tree[0] = !r.way[1];
      if (r.way[1]) tree[2] = !r.way[0];
      else tree[1] = !r.way[0];
    end
    victim = {tree[0], tree[0] ? tree[2] : tree[1]};

    foreach (model4k[i]) begin
      if (model4k[i].vpn == vpn_of(32'h400 + victim, set)) begin
        model4k.delete(i);
        break;
      end
    end
    fill_one(vpn_of(32'h410, set), 16'h5, make_x(44'hE_0010, PgSize4K, 0, 1));
    lookup(vpn_of(32'h410, set), 16'h5, 0, r);
    check(r.hit && r.way == victim, $sformatf("new page in way %0d, expected %0d", r.way, victim));
    lookup(vpn_of(32'h400 + victim, set), 16'h5, 0, r);
    check(!r.hit, "victim page gone");
  endtask

  // two copies of one page: the lower way wins
  task automatic test_double_match();
    stlb_rsp_t r;
    vpn_t v = vpn_of(32'h500, 8'h33);

    fill_one(v, 16'h6, make_x(44'hF_0000, PgSize4K, 0, 1));
    fill_one(v, 16'h6, make_x(44'hF_0001, PgSize4K, 0, 1));
    lookup(v, 16'h6, 0, r);
    check(r.hit && r.way == 0 && r.x.ppn == 44'hF_0000, "double match takes the lowest way");
    fence_run(1, v, 0, 16'h0, 0);
    lookup(v, 16'h6, 0, r);
    check(!r.hit, "both copies removed by the address fence");
  endtask

  task automatic test_superpages();
    stlb_rsp_t r;
    vpn_t base = 36'h0_1234_5000;

    fill_one(base & vpn_mask(PgSize2M), 16'h1, make_x(44'h40_0000, PgSize2M, 0, 1));
    lookup(base | 36'h1ab, 16'h1, 0, r);
    check(r.hit && !r.way_valid && r.x.psize == PgSize2M, "2 MiB hit");
    lookup(base | 36'h1ab, 16'h2, 0, r);
    check(!r.hit, "2 MiB of another ASID misses");

    fill_one(base | 36'h10, 16'h1, make_x(44'h50_0010, PgSize64K, 0, 1));
    lookup(base | 36'h1ab, 16'h1, 0, r);
    check(!r.hit, "64 KiB fill removed the overlapping 2 MiB page");
    lookup(base | 36'h1f, 16'h1, 0, r);
    check(r.hit && r.x.psize == PgSize64K, "64 KiB hit");

    fill_one(base & vpn_mask(PgSize2M), 16'h2, make_x(44'h60_0000, PgSize2M, 0, 0));
    lookup(base | 36'h1f, 16'h1, 0, r);
    check(r.hit && r.x.psize == PgSize64K, "other ASID fill keeps the 64 KiB page");
    lookup(base | 36'h3, 16'h2, 1, r);
    check(!r.hit && !r.way_valid, "store on a D-clear superpage misses without a way");
    lookup(base | 36'h3, 16'h2, 0, r);
    check(r.hit && !r.x.d, "load on a D-clear superpage hits");

    fill_one(base & vpn_mask(PgSize1G), 16'h3, make_x(44'h80_0000, PgSize1G, 1, 1));
    lookup(base | 36'h1f, 16'h1, 0, r);
    check(r.hit && r.x.psize == PgSize1G, "global 1 GiB fill replaced every overlapping page");
    check(modelsp.size() == 1, "reference kept one superpage");

    fill_one(36'h8_0000_0000, 16'h9, make_x(44'h100_0000, PgSize512G, 0, 1));
    lookup(36'h8_0123_4567, 16'h9, 0, r);
    check(r.hit && r.x.psize == PgSize512G, "512 GiB hit");

    // a 4 KiB entry under a superpage is taken first
    fill_one(base | 36'h77, 16'h3, make_x(44'h90_0077, PgSize4K, 0, 1));
    lookup(base | 36'h77, 16'h3, 0, r);
    check(r.hit && r.x.psize == PgSize4K && r.way_valid, "4 KiB entry ahead of the superpage");
  endtask

  task automatic test_fences();
    stlb_rsp_t r;
    vpn_t v = vpn_of(32'h600, 8'h44);

    // address and ASID: only the non-global page of that ASID
    fill_one(v, 16'h1, make_x(44'h1_0001, PgSize4K, 0, 1));
    fill_one(v, 16'h2, make_x(44'h1_0002, PgSize4K, 0, 1));
    fill_one(vpn_of(32'h601, 8'h44), 16'h1, make_x(44'h1_0003, PgSize4K, 1, 1));
    fill_one(v & vpn_mask(PgSize2M) | 36'h100_000, 16'h1, make_x(44'h2_0000, PgSize2M, 0, 1));
    fence_run(1, v, 1, 16'h1);
    check(done_seen - mark_seen == 2, "address fence takes two cycles");
    lookup(v, 16'h1, 0, r);
    check(!r.hit, "address and ASID fence removed its page");
    lookup(v, 16'h2, 0, r);
    check(r.hit, "address and ASID fence kept another ASID");
    lookup(vpn_of(32'h601, 8'h44), 16'h1, 0, r);
    check(r.hit, "address and ASID fence kept the global page");

    // address alone: every ASID, global too
    fence_run(1, vpn_of(32'h601, 8'h44), 0, 16'h0);
    lookup(vpn_of(32'h601, 8'h44), 16'h1, 0, r);
    check(!r.hit, "address fence removed the global page");

    // ASID: all sets, global pages survive
    for (int s = 0; s < 8; s++) begin
      fill_one(vpn_of(32'h700 + s, s * 37), 16'h8, make_x(44'h3_0000 + s, PgSize4K, s == 3, 1));
    end
    fill_one(vpn_of(32'h7ff, 8'hff), 16'h8, make_x(44'h3_00ff, PgSize4K, 0, 1));
    fill_one(vpn_of(32'h7fe, 8'h00), 16'h8, make_x(44'h3_0100, PgSize4K, 0, 1));
    fill_one(36'h9_0000_0000, 16'h8, make_x(44'h4_0000, PgSize1G, 0, 1));
    fence_run(0, '0, 1, 16'h8);
    check(done_seen - mark_seen == SweepCycles, "ASID sweep takes one cycle a set");
    lookup(vpn_of(32'h703, 3 * 37), 16'h8, 0, r);
    check(r.hit, "global page survives the ASID fence");
    lookup(vpn_of(32'h7ff, 8'hff), 16'h8, 0, r);
    check(!r.hit, "last set swept");
    lookup(vpn_of(32'h7fe, 8'h00), 16'h8, 0, r);
    check(!r.hit, "first set swept");
    lookup(v, 16'h2, 0, r);
    check(r.hit, "ASID fence kept another ASID");

    // lookups in flight across the fence: covered ones killed, others answered
    drive_lookup(v, 16'h2, 0);
    cycle();
    drive_lookup(v, 16'h8, 0);
    cycle();
    drive_fence(0, '0, 1, 16'h8);
    cycle();
    while (clearing) cycle();

    // superpage fills taken in the cycle before the mark
    drive_fill(36'hA_4000_0000, 16'h8, make_x(44'h8_0000, PgSize1G, 0, 1));
    cycle();
    drive_fence(0, '0, 1, 16'h8);
    cycle();
    while (clearing) cycle();
    lookup(36'hA_4000_0123, 16'h8, 0, r);
    check(!r.hit, "superpage filled just before the mark is removed");
    drive_fill(36'hA_8000_0000, 16'h2, make_x(44'h9_0000, PgSize2M, 0, 1));
    cycle();
    drive_fence(1, 36'hA_8000_0000, 1, 16'h8);
    cycle();
    while (clearing) cycle();
    lookup(36'hA_8000_0123, 16'h2, 0, r);
    check(r.hit, "superpage of another ASID filled just before the mark is kept");
    drive_fill(36'hA_C000_0000, 16'h8, make_x(44'hA_0000, PgSize2M, 1, 1));
    cycle();
    drive_fence(0, '0, 1, 16'h8);
    cycle();
    while (clearing) cycle();
    lookup(36'hA_C000_0123, 16'h8, 0, r);
    check(r.hit, "global superpage filled just before an ASID mark is kept");

    // everything
    fence_run(0, '0, 0, 16'h0);
    check(done_seen - mark_seen == 1, "flush takes one cycle");
    check(modelsp.size() == 0 && model4k.size() == 0, "reference empty after the flush");
    lookup(v, 16'h2, 0, r);
    check(!r.hit, "flush removed everything");
    lookup(vpn_of(32'h703, 3 * 37), 16'h8, 0, r);
    check(!r.hit, "flush removed global pages");
  endtask

  task automatic test_kill();
    vpn_t v = vpn_of(32'h800, 8'h55);
    trk_t t;

    fill_one(v, 16'h1, make_x(44'h5_0000, PgSize4K, 0, 1));
    for (int stage = 0; stage < 3; stage++) begin
      t = next_trk;
      drive_lookup(v, 16'h1, 0);
      if (stage == 0) kill[t] = 1;
      cycle();
      drive_lookup(v, 16'h1, 0);
      if (stage == 1) kill[t] = 1;
      cycle();
      if (stage == 2) kill[t] = 1;
      cycle();
      cycles(2);
      check(!rsp_got[t], $sformatf("lookup killed at stage %0d responded", stage));
      check(rsp_got[trk_t'(t+1)], $sformatf("neighbour of a stage %0d kill lost", stage));
    end
  endtask

  task automatic test_reset();
    stlb_rsp_t r;
    vpn_t v = vpn_of(32'h900, 8'h66);

    fill_one(v, 16'h1, make_x(44'h6_0000, PgSize4K, 0, 1));
    fill_one(36'h7_0000_0000, 16'h1, make_x(44'h7_0000, PgSize1G, 0, 1));
    drive_fence(0, '0, 1, 16'h5);
    cycle();
    cycles(20);
    drive_lookup(v, 16'h1, 0);
    reset_dut(3);
    check(!clearing, "reference left the sweep at reset");
    drive_lookup(v, 16'h1, 0);
    cycle();
    cycles(2);
    lookup(36'h7_0000_0001, 16'h1, 0, r);
    check(!r.hit, "superpage gone after reset");
    lookup(v, 16'h1, 0, r);
    check(!r.hit, "4 KiB page gone after reset");
  endtask

  // the reference does not know the round-robin victim, so only the count is checked
  task automatic test_superpage_full();
    int   hits = 0;
    trk_t t;

    fence_run(0, '0, 0, 16'h0, 0);
    loose = 1;

    for (int i = 0; i <= int'(SpEntries); i++) begin
      fill_one(vpn_t'(i) << 9, 16'h2, make_x(44'h20_0000 + (i << 9), PgSize2M, 0, 1));
    end
    for (int i = 0; i <= int'(SpEntries); i++) begin
      t = next_trk;
      drive_lookup((vpn_t'(i) << 9) | 36'h5, 16'h2, 0);
      cycles(3);
      if (rsp_got[t] && rsp_seen[t].hit) hits++;
    end
    check(hits == int'(SpEntries), $sformatf(
          "%0d of %0d superpages kept, expected %0d", hits, SpEntries + 1, SpEntries));

    // a covered fill into the full array right before the mark takes no entry
    drive_fill(36'hC_0000_0000, 16'h3, make_x(44'h30_0000, PgSize2M, 0, 1));
    cycle();
    drive_fence(1, 36'hC_0000_0000, 1, 16'h3);
    cycle();
    while (clearing) cycle();
    t = next_trk;
    drive_lookup(36'hC_0000_0001, 16'h3, 0);
    cycles(3);
    check(rsp_got[t] && !rsp_seen[t].hit, "covered fill into a full array removed");
    hits = 0;
    for (int i = 0; i <= int'(SpEntries); i++) begin
      t = next_trk;
      drive_lookup((vpn_t'(i) << 9) | 36'h5, 16'h2, 0);
      cycles(3);
      if (rsp_got[t] && rsp_seen[t].hit) hits++;
    end
    check(hits == int'(SpEntries), "covered fill into a full array evicted nothing");
    fence_run(0, '0, 0, 16'h0, 0);
    loose = 0;
  endtask

  // random traffic against the reference
  vpn_t  pool_hi  [8];
  asid_t pool_asid[3] = '{16'h1, 16'h2, 16'h3};

  function automatic vpn_t random_vpn();
    return (pool_hi[$urandom_range(7)] << 8) | vpn_t'($urandom_range(15));
  endfunction

  function automatic void random_key(output vpn_t vpn, output asid_t asid);
    int n4 = model4k.size();
    int ns = modelsp.size();
    int pick = $urandom_range(9);
    asid = pool_asid[$urandom_range(2)];
    if (pick < 4 && n4 != 0) begin
      entry_t e = model4k[$urandom_range(n4-1)];
      vpn = e.vpn;
      if (!e.x.g) asid = e.asid;
    end else if (pick < 7 && ns != 0) begin
      entry_t e = modelsp[$urandom_range(ns-1)];
      vpn = e.vpn | (vpn_t'({$urandom, $urandom}) & ~vpn_mask(e.x.psize));
      if (!e.x.g) asid = e.asid;
    end else begin
      vpn = random_vpn();
    end
  endfunction

  task automatic random_fill();
    vpn_t vpn;
    asid_t asid;
    entry_t e;
    bit clash;
    int k;
    pgsize_e sizes[4] = '{PgSize64K, PgSize2M, PgSize1G, PgSize512G};

    k = $urandom_range(MaxTrk - 1);
    if ($urandom_range(2) == 0 && refills[k].valid) begin
      e = refills[k].entry;
      e.x.d = 1;
      drive_fill(e.vpn, e.asid, e.x, 1, refills[k].way);
      refills[k].valid = 0;
      refill_count++;
      return;
    end

    asid = pool_asid[$urandom_range(2)];
    if ($urandom_range(9) < 7) begin
      vpn = random_vpn();
      e = '{
          vpn: vpn,
          asid: asid,
          x:
          make_x
          (
              ppn_t'({$urandom, $urandom}), PgSize4K, $urandom_range(7) == 0, $urandom_range(3) != 0
          )
      };
      clash = set_count(vpn) >= 4;
      foreach (model4k[i]) begin
        if (model4k[i].vpn == vpn) clash = 1;
      end
      if (!clash) drive_fill(vpn, asid, e.x);
    end else if (modelsp.size() < int'(SpEntries)) begin
      e.x = make_x(
          ppn_t'({
            $urandom, $urandom
          }),
          sizes[$urandom_range(
              3
          )],
          $urandom_range(
              7
          ) == 0,
          $urandom_range(
              3) != 0
      );
      vpn = random_vpn() & vpn_mask(e.x.psize);
      drive_fill(vpn, asid, e.x);
    end
  endtask

  task automatic random_fence();
    vpn_t vpn;
    asid_t asid;
    bit va_valid = $urandom_range(1);
    bit asid_valid = $urandom_range(1);
    random_key(vpn, asid);
    drive_fence(va_valid, vpn, asid_valid, asid);
  endtask

  task automatic test_random(int n);
    vpn_t vpn;
    asid_t asid;
    int reset_at;

    foreach (pool_hi[i]) pool_hi[i] = vpn_t'({$urandom, $urandom}) >> 8;
    reset_at = $urandom_range(n / 2, n - 1);
    for (int c = 0; c < n; c++) begin
      if (c == reset_at) begin
        reset_dut(2);
        drive_lookup(random_vpn(), pool_asid[0], 0);
        cycle();
        continue;
      end
      if (!clearing && !fence_mark && $urandom_range(299) == 0) begin
        random_fence();
      end else begin
        if ($urandom_range(1) == 0) begin
          random_key(vpn, asid);
          drive_lookup(vpn, asid, $urandom_range(1), $urandom_range(15) != 0);
        end
        if ($urandom_range(5) == 0) random_fill();
      end
      if (flight.size() != 0 && $urandom_range(24) == 0) begin
        kill[flight[$urandom_range(flight.size()-1)].req.trk] = 1;
      end
      cycle();
    end
    cycles(4);
    while (clearing) cycle();
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    idle_inputs();
    cycle_no = 0;
    next_trk = '0;
    loose = 0;
    foreach (rsp_got[i]) rsp_got[i] = 0;
    model_reset();

    rst_n = 0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1;
    #1;
    check(req_ready, "lookup port ready in the first cycle after reset");

    test_basic();
    test_fill_priority();
    test_dirty_refill();
    test_dirty_lookup_after_fill();
    test_replacement();
    test_double_match();
    test_superpages();
    test_fences();
    test_kill();
    test_reset();
    test_random(20000);
    test_superpage_full();

    $display("tb_stlb seed %0d: %0d cycles, %0d lookups, %0d responses, %0d D-clear store misses,",
             seed, cycle_no, accepted, responses, store_d_misses);
    $display("tb_stlb %0d refills by way, fences flush %0d asid %0d va %0d va+asid %0d, %0d checks",
             refill_count, fences[0], fences[1], fences[2], fences[3], checks);
    if (errors != 0) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_stlb: %0d errors", errors);
    end
    $display("1 passed, 0 failed");
    $finish;
  end

endmodule
