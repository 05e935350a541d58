module cvt_stlb
  import cvt_pkg::*;
#(
    parameter cvt_cfg_t Cfg = CvtDefaultCfg
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    req_valid_i,
    input  stlb_req_t               req_i,
    output logic                    req_ready_o,
    output logic                    rsp_valid_o,
    output stlb_rsp_t               rsp_o,
    input  logic       [MaxTrk-1:0] kill_i,
    input  logic                    fill_valid_i,
    input  stlb_fill_t              fill_i,
    input  logic                    fence_mark_i,
    input  fence_cmd_t              fence_cmd_i,
    output logic                    fence_done_o
);

  localparam int unsigned Sets = Cfg.stlb_sets;
  localparam int unsigned Ways = Cfg.stlb_ways;
  localparam int unsigned SpEntries = Cfg.sp_entries;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned VpnTagW = VpnW - SetW;
  localparam int unsigned SpIdxW = $clog2(SpEntries);
  localparam int unsigned PlruW = 3;

  typedef logic [SetW-1:0] set_t;
  typedef logic [VpnTagW-1:0] vpn_tag_t;
  typedef logic [SpIdxW-1:0] sp_idx_t;
  typedef logic [PlruW-1:0] plru_t;

  typedef struct packed {
    vpn_tag_t tag;
    asid_t    asid;
    logic     g;
    logic     r;
    logic     w;
    logic     x;
    logic     u;
    logic     a;
    logic     d;
    ppn_t     ppn;
  } word_t;

  localparam int unsigned WordW = $bits(word_t);

  typedef struct packed {
    vpn_t   vpn;
    asid_t  asid;
    xlate_t x;
  } sp_entry_t;

  typedef struct packed {
    trk_t trk;
    logic store;
    logic match_ok;
  } s2_req_t;

  function automatic logic in_page(vpn_t base, pgsize_e psize, vpn_t vpn);
    return ((base ^ vpn) & vpn_mask(psize)) == '0;
  endfunction

  function automatic logic sp_overlaps(sp_entry_t entry, sp_entry_t page);
    return (entry.x.g || page.x.g || entry.asid == page.asid) &&
        ((entry.vpn ^ page.vpn) & vpn_mask(entry.x.psize) & vpn_mask(page.x.psize)) == '0;
  endfunction

  function automatic logic sp_fenced(sp_entry_t entry, fence_cmd_t cmd);
    return (!cmd.asid_valid || (!entry.x.g && entry.asid == cmd.asid)) &&
        (!cmd.va_valid || in_page(entry.vpn, entry.x.psize, cmd.vpn));
  endfunction

  // tree pseudo-LRU over four ways; each node bit points at the victim half
  function automatic plru_t plru_touch(plru_t plru, way_t way);
    plru_touch = plru;
    plru_touch[0] = ~way[1];
    if (way[1]) begin
      plru_touch[2] = ~way[0];
    end else begin
      plru_touch[1] = ~way[0];
    end
  endfunction

  function automatic way_t plru_victim(plru_t plru);
    plru_victim = {plru[0], plru[0] ? plru[2] : plru[1]};
  endfunction

  function automatic way_t lowest_way(logic [Ways-1:0] ways);
    lowest_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (ways[w]) begin
        lowest_way = way_t'(w);
      end
    end
  endfunction

  // state
  logic [Sets-1:0][Ways-1:0] valid_q;
  logic [Sets-1:0][Ways-1:0] valid_d;
  plru_t [Sets-1:0] plru_q;
  plru_t [Sets-1:0] plru_d;

  logic [SpEntries-1:0] sp_valid_q;
  logic [SpEntries-1:0] sp_valid_d;
  sp_entry_t [SpEntries-1:0] sp_q;
  sp_idx_t sp_next_q;

  // stage 1: the ways are read or written
  logic s1_lookup_q;
  stlb_req_t s1_req_q;
  logic s1_fill_q;
  stlb_fill_t s1_fill_data_q;

  // stage 2: compare
  logic s2_lookup_q;
  logic s2_sweep_q;
  logic s2_last_q;
  s2_req_t s2_req_q;
  vpn_t s2_vpn_q;
  asid_t s2_asid_q;

  // fence clear
  fence_cmd_t fence_q;
  logic flush_q;
  logic sweep_q;
  set_t sweep_set_q;
  logic sweep_last;
  logic clearing;

  logic req_take;
  logic fill_take;
  logic s1_fill_4k;
  logic s1_fill_super;

  // handshake
  assign clearing = fence_mark_i || flush_q || sweep_q || s2_sweep_q;
  assign req_ready_o = rst_ni && !fill_valid_i && !clearing;
  assign req_take = req_valid_i && req_ready_o;
  assign fill_take = fill_valid_i && !clearing;

  // fills are applied one cycle after they are taken, when the ways are free
  assign s1_fill_4k = s1_fill_q && s1_fill_data_q.x.psize == PgSize4K;
  assign s1_fill_super = s1_fill_q && s1_fill_data_q.x.psize != PgSize4K;

  // way access
  set_t fill_set;
  logic [Ways-1:0] fill_set_valid;
  way_t fill_way;
  set_t ram_addr;
  logic [Ways-1:0] ram_req;
  word_t ram_wdata;
  word_t [Ways-1:0] ram_rdata;

  assign fill_set = s1_fill_data_q.vpn[SetW-1:0];
  assign fill_set_valid = valid_q[fill_set];

  always_comb begin
    if (s1_fill_data_q.way_valid) begin
      fill_way = s1_fill_data_q.way;
    end else if (!(&fill_set_valid)) begin
      fill_way = lowest_way(~fill_set_valid);
    end else begin
      fill_way = plru_victim(plru_q[fill_set]);
    end
  end

  always_comb begin
    if (s1_fill_4k) begin
      ram_addr = fill_set;
    end else if (sweep_q) begin
      ram_addr = sweep_set_q;
    end else begin
      ram_addr = s1_req_q.vpn[SetW-1:0];
    end
  end

  assign ram_wdata = '{
          tag: s1_fill_data_q.vpn[VpnW-1:SetW],
          asid: s1_fill_data_q.asid,
          g: s1_fill_data_q.x.g,
          r: s1_fill_data_q.x.r,
          w: s1_fill_data_q.x.w,
          x: s1_fill_data_q.x.x,
          u: s1_fill_data_q.x.u,
          a: s1_fill_data_q.x.a,
          d: s1_fill_data_q.x.d,
          ppn: s1_fill_data_q.x.ppn
      };

  for (genvar w = 0; w < Ways; w++) begin : g_way
    assign ram_req[w] = s1_lookup_q || sweep_q || (s1_fill_4k && fill_way == way_t'(w));

    cvt_ram_1rw #(
        .Words(Sets),
        .Width(WordW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req[w]),
        .we_i   (s1_fill_4k),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata[w])
    );
  end

  // way compare
  set_t s2_set;
  logic [Ways-1:0] s2_set_valid;
  logic [Ways-1:0] tag_hit;
  logic [Ways-1:0] asid_hit;
  logic [Ways-1:0] way_match;
  logic [Ways-1:0] sweep_match;
  logic way_any;
  way_t hit_way;
  xlate_t [Ways-1:0] way_x;
  xlate_t hit_x;

  assign s2_set = s2_vpn_q[SetW-1:0];
  assign s2_set_valid = valid_q[s2_set];

  for (genvar w = 0; w < Ways; w++) begin : g_compare
    assign tag_hit[w] = ram_rdata[w].tag == s2_vpn_q[VpnW-1:SetW];
    assign asid_hit[w] = ram_rdata[w].asid == s2_asid_q;
    assign way_match[w] = s2_set_valid[w] && tag_hit[w] && (ram_rdata[w].g || asid_hit[w]);
    assign sweep_match[w] = s2_set_valid[w] && (!fence_q.va_valid || tag_hit[w]) &&
        (!fence_q.asid_valid || (!ram_rdata[w].g && asid_hit[w]));
    assign way_x[w] = '{
            ppn: ram_rdata[w].ppn,
            psize: PgSize4K,
            r: ram_rdata[w].r,
            w: ram_rdata[w].w,
            x: ram_rdata[w].x,
            u: ram_rdata[w].u,
            g: ram_rdata[w].g,
            a: ram_rdata[w].a,
            d: ram_rdata[w].d
        };
  end

  assign way_any = |way_match && s2_req_q.match_ok;
  assign hit_way = lowest_way(way_match);
  assign hit_x   = way_x[hit_way];

  // superpage compare
  logic [SpEntries-1:0] sp_match;
  logic sp_any;
  xlate_t sp_x;

  always_comb begin
    sp_x = '0;
    for (int e = 0; e < SpEntries; e++) begin
      sp_match[e] = sp_valid_q[e] && in_page(sp_q[e].vpn, sp_q[e].x.psize, s2_vpn_q) &&
          (sp_q[e].x.g || sp_q[e].asid == s2_asid_q);
      if (sp_match[e]) begin
        sp_x = sp_x | sp_q[e].x;
      end
    end
  end

  assign sp_any = |sp_match && s2_req_q.match_ok;

  // response
  logic store_needs_d;

  assign store_needs_d = Cfg.hw_ad && s2_req_q.store;

  always_comb begin
    rsp_o.trk = s2_req_q.trk;
    rsp_o.hit = 1'b0;
    rsp_o.x = '0;
    rsp_o.way_valid = 1'b0;
    rsp_o.way = hit_way;
    if (way_any) begin
      rsp_o.hit = !(store_needs_d && !hit_x.d);
      rsp_o.x = hit_x;
      rsp_o.way_valid = 1'b1;
    end else if (sp_any) begin
      rsp_o.hit = !(store_needs_d && !sp_x.d);
      rsp_o.x   = sp_x;
    end
  end

  assign rsp_valid_o  = s2_lookup_q && !kill_i[s2_req_q.trk];

  // fence walk over the sets
  assign sweep_last   = fence_q.va_valid || sweep_set_q == set_t'(Sets - 1);
  assign fence_done_o = flush_q || (s2_sweep_q && s2_last_q);

  // valid bits
  always_comb begin
    valid_d = valid_q;
    if (s1_fill_4k) begin
      valid_d[fill_set][fill_way] = 1'b1;
    end
    if (s2_sweep_q) begin
      valid_d[s2_set] = valid_q[s2_set] & ~sweep_match;
    end
    if (flush_q) begin
      valid_d = '0;
    end
  end

  // replacement
  always_comb begin
    plru_d = plru_q;
    if (s2_lookup_q && way_any) begin
      plru_d[s2_set] = plru_touch(plru_q[s2_set], hit_way);
    end
    if (s1_fill_4k) begin
      plru_d[fill_set] = plru_touch(plru_d[fill_set], fill_way);
    end
  end

  // superpage fill and fence invalidation
  logic [SpEntries-1:0] sp_overlap;
  logic [SpEntries-1:0] sp_covered;
  logic [SpEntries-1:0] sp_kept;
  logic sp_has_free;
  sp_idx_t sp_free;
  sp_idx_t sp_victim;
  logic sp_fill_covered;
  logic sp_write;
  sp_entry_t sp_fill;

  assign sp_fill = '{vpn: s1_fill_data_q.vpn, asid: s1_fill_data_q.asid, x: s1_fill_data_q.x};

  always_comb begin
    for (int e = 0; e < SpEntries; e++) begin
      sp_overlap[e] = s1_fill_super && sp_valid_q[e] && sp_overlaps(sp_q[e], sp_fill);
      sp_covered[e] = sp_valid_q[e] && sp_fenced(sp_q[e], fence_cmd_i);
    end
  end

  assign sp_kept = sp_valid_q & ~sp_overlap;

  always_comb begin
    sp_has_free = 1'b0;
    sp_free = '0;
    for (int e = SpEntries - 1; e >= 0; e--) begin
      if (!sp_kept[e]) begin
        sp_has_free = 1'b1;
        sp_free = sp_idx_t'(e);
      end
    end
  end

  assign sp_victim = sp_has_free ? sp_free : sp_next_q;

  // a fill taken just before the mark lands with it and must not outlive the fence
  assign sp_fill_covered = fence_mark_i && sp_fenced(sp_fill, fence_cmd_i);
  assign sp_write = s1_fill_super && !sp_fill_covered;

  always_comb begin
    sp_valid_d = sp_kept;
    if (fence_mark_i) begin
      sp_valid_d = sp_valid_d & ~sp_covered;
    end
    if (sp_write) begin
      sp_valid_d[sp_victim] = 1'b1;
    end
  end

  // registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      plru_q <= '0;
      sp_valid_q <= '0;
      sp_next_q <= '0;
      s1_lookup_q <= 1'b0;
      s1_fill_q <= 1'b0;
      s2_lookup_q <= 1'b0;
      s2_sweep_q <= 1'b0;
      s2_last_q <= 1'b0;
      flush_q <= 1'b0;
      sweep_q <= 1'b0;
      sweep_set_q <= '0;
    end else begin
      valid_q <= valid_d;
      plru_q <= plru_d;
      sp_valid_q <= sp_valid_d;
      if (sp_write && !sp_has_free) begin
        sp_next_q <= sp_next_q + 1'b1;
      end

      s1_lookup_q <= req_take && !kill_i[req_i.trk];
      s1_fill_q <= fill_take;
      s2_lookup_q <= s1_lookup_q && !kill_i[s1_req_q.trk];
      s2_sweep_q <= sweep_q;
      s2_last_q <= sweep_q && sweep_last;

      flush_q <= fence_mark_i && !fence_cmd_i.va_valid && !fence_cmd_i.asid_valid;
      if (fence_mark_i) begin
        sweep_q <= fence_cmd_i.va_valid || fence_cmd_i.asid_valid;
        sweep_set_q <= fence_cmd_i.va_valid ? fence_cmd_i.vpn[SetW-1:0] : '0;
      end else if (sweep_q) begin
        sweep_q <= !sweep_last;
        sweep_set_q <= sweep_set_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_take) begin
      s1_req_q <= req_i;
    end
    if (fill_take) begin
      s1_fill_data_q <= fill_i;
    end
    if (s1_lookup_q) begin
      s2_req_q  <= '{trk: s1_req_q.trk, store: s1_req_q.store, match_ok: s1_req_q.match_ok};
      s2_vpn_q  <= s1_req_q.vpn;
      s2_asid_q <= s1_req_q.asid;
    end else if (sweep_q) begin
      s2_vpn_q  <= {fence_q.vpn[VpnW-1:SetW], sweep_set_q};
      s2_asid_q <= fence_q.asid;
    end
    if (fence_mark_i) begin
      fence_q <= fence_cmd_i;
    end
    if (sp_write) begin
      sp_q[sp_victim] <= sp_fill;
    end
  end

`ifndef SYNTHESIS
  // the assertions take the asynchronous reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (Ways == 4 && Ways == (1 << WayW))
    else $fatal(1, "cvt_stlb: the replacement tree needs four ways");
    assert (Sets > 1 && (1 << SetW) == Sets && SetW <= VpnW)
    else $fatal(1, "cvt_stlb: sets must be a power of two");
    assert (SpEntries > 1 && (1 << SpIdxW) == SpEntries)
    else $fatal(1, "cvt_stlb: superpage entries must be a power of two");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {s1_lookup_q, s1_fill_q, sweep_q}
  ))
  else $error("cvt_stlb: the ways are claimed twice in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(s2_lookup_q && s2_sweep_q))
  else $error("cvt_stlb: lookup and sweep compare in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sp_match))
  else $error("cvt_stlb: superpage hit is not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_mark_i |-> !(flush_q || sweep_q || s2_sweep_q))
  else $error("cvt_stlb: fence marked while a clear is in progress");

  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_done_o |=> !fence_done_o)
  else $error("cvt_stlb: fence done held longer than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_valid_i |-> !req_ready_o)
  else $error("cvt_stlb: lookup accepted beside a fill");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> !$isunknown(rsp_o.hit))
  else $error("cvt_stlb: response with unknown hit");

  // a fill must be written in the cycle after it is taken, because the miss tracker's re-lookup
  // after a grant relies on it to find the D-clear copy that the entry's first walk filled
  fill_4k_next_cycle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_take && fill_i.x.psize == PgSize4K |=>
      s1_fill_4k && valid_d[fill_set][fill_way] && $past(
      fill_i.vpn[SetW-1:0]
  ) == fill_set)
  else $error("cvt_stlb: 4 KiB fill not written in the cycle after it was taken");

  fill_super_next_cycle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_take && fill_i.x.psize != PgSize4K |=> s1_fill_super && (sp_write || sp_fill_covered))
  else $error("cvt_stlb: superpage fill not written in the cycle after it was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
