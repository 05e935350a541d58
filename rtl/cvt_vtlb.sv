module cvt_vtlb
  import cvt_pkg::*;
#(
    parameter cvt_cfg_t Cfg = CvtDefaultCfg
) (
    input  logic                      clk_i,
    // rst_ni also disables the assertions
    // verilator lint_off SYNCASYNCNET
    input  logic                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic       [NumPorts-1:0] lk_valid_i,
    input  lookup_t    [NumPorts-1:0] lk_i,
    input  gen_ctx_t   [ NumGens-1:0] gen_ctx_i,
    input  logic       [ NumGens-1:0] gen_tlb_ok_i,
    output logic       [NumPorts-1:0] rsp_valid_o,
    output vtlb_rsp_t  [NumPorts-1:0] rsp_o,
    input  logic                      fill_valid_i,
    input  vtlb_fill_t                fill_i,
    input  logic                      fence_mark_i,
    input  fence_cmd_t                fence_cmd_i
);

  localparam int unsigned Entries = Cfg.vtlb_entries;
  localparam int unsigned IdxW = $clog2(Entries);
  localparam int unsigned Ports = (Cfg.lookup_ports < NumPorts) ? Cfg.lookup_ports : NumPorts;

  typedef logic [IdxW-1:0] idx_t;

  typedef struct packed {
    vpn_t   vpn;
    asid_t  asid;
    xlate_t x;
  } entry_t;

  // page sizes that the build can hold
  function automatic vpn_t page_mask(pgsize_e psize);
    pgsize_e size;
    size = psize;
    if (!Cfg.napot && size == PgSize64K) begin
      size = PgSize4K;
    end
    if (!Cfg.sv48 && size == PgSize512G) begin
      size = PgSize1G;
    end
    return vpn_mask(size);
  endfunction

  logic      [ Entries-1:0]              valid_q;
  entry_t    [ Entries-1:0]              entry_q;
  logic      [ Entries-2:0]              plru_q;

  // T1 compare and select
  logic      [NumPorts-1:0][Entries-1:0] hit;
  xlate_t    [NumPorts-1:0]              hit_xlate;
  logic      [NumPorts-1:0][Entries-1:0] hit_q;
  logic      [NumPorts-1:0]              rsp_valid_q;
  vtlb_rsp_t [NumPorts-1:0]              rsp_q;

  // a store to a clean page misses, so that the walk can set D
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      logic  lookup_ok;
      asid_t lookup_asid;
      lookup_ok = p < Ports && lk_valid_i[p] && gen_tlb_ok_i[lk_i[p].gen];
      lookup_asid = gen_ctx_i[lk_i[p].gen].asid;
      hit_xlate[p] = '0;
      for (int e = 0; e < Entries; e++) begin
        hit[p][e] = lookup_ok && valid_q[e] &&
            ((entry_q[e].vpn ^ lk_i[p].vpn) & page_mask(entry_q[e].x.psize)) == '0 &&
            (entry_q[e].x.g || entry_q[e].asid == lookup_asid) &&
            !(Cfg.hw_ad && lk_i[p].store && !entry_q[e].x.d);
        hit_xlate[p] = hit_xlate[p] | (hit[p][e] ? entry_q[e].x : '0);
      end
    end
  end

  // T2 response register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
      hit_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        rsp_valid_q[p] <= p < Ports && lk_valid_i[p];
      end
      hit_q <= hit;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (lk_valid_i[p]) begin
        rsp_q[p].lk  <= lk_i[p];
        rsp_q[p].hit <= |hit[p];
        rsp_q[p].x   <= hit_xlate[p];
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // fill stage
  // fills are written a cycle late to keep the overlap search off the resolve path,
  // and one held into a fence mark cycle is dropped because the invalidation there
  // sees only the array from before it
  logic                     fill_valid_q;
  vtlb_fill_t               fill_q;
  logic                     fill_write;
  logic       [Entries-1:0] overlap;
  logic       [Entries-1:0] kept;
  logic       [Entries-1:0] covered;
  idx_t                     free_idx;
  logic                     free_any;
  idx_t                     plru_idx;
  idx_t                     victim;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
    end else begin
      fill_valid_q <= fill_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_valid_i) begin
      fill_q <= fill_i;
    end
  end

  assign fill_write = fill_valid_q && !fence_mark_i;

  // overlap in one address space, global entries in all
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      overlap[e] = valid_q[e] && ((entry_q[e].vpn ^ fill_q.vpn) & page_mask(entry_q[e].x.psize) &
                                  page_mask(fill_q.x.psize)) == '0 &&
          (entry_q[e].x.g || fill_q.x.g || entry_q[e].asid == fill_q.asid);
    end
    kept = valid_q & ~overlap;
  end

  // victim, invalid entry first
  always_comb begin
    int node;
    free_any = 1'b0;
    free_idx = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (!kept[e]) begin
        free_any = 1'b1;
        free_idx = idx_t'(e);
      end
    end

    plru_idx = '0;
    node = 0;
    for (int d = 0; d < IdxW; d++) begin
      plru_idx[IdxW-1-d] = plru_q[node];
      node = 2 * node + 1 + int'(plru_q[node]);
    end

    victim = free_any ? free_idx : plru_idx;
  end

  // fence invalidation
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      logic in_va;
      logic in_asid;
      in_va = ((entry_q[e].vpn ^ fence_cmd_i.vpn) & page_mask(entry_q[e].x.psize)) == '0;
      in_asid = !entry_q[e].x.g && entry_q[e].asid == fence_cmd_i.asid;
      covered[e] = (!fence_cmd_i.va_valid || in_va) && (!fence_cmd_i.asid_valid || in_asid);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (fence_mark_i) begin
      valid_q <= valid_q & ~covered;
    end else if (fill_write) begin
      valid_q <= kept | (Entries'(1) << victim);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_write) begin
      entry_q[victim].vpn <= fill_q.vpn;
      entry_q[victim].asid <= fill_q.asid;
      entry_q[victim].x <= fill_q.x;
    end
  end

  // tree pseudo-lru, last cycle's hits then the fill
  logic [Entries-2:0] plru_next;

  always_comb begin
    int   node;
    idx_t leaf;
    plru_next = plru_q;
    for (int p = 0; p < Ports; p++) begin
      for (int e = 0; e < Entries; e++) begin
        node = 0;
        leaf = idx_t'(e);
        for (int d = 0; d < IdxW; d++) begin
          if (hit_q[p][e]) begin
            plru_next[node] = !leaf[IdxW-1-d];
          end
          node = 2 * node + 1 + int'(leaf[IdxW-1-d]);
        end
      end
    end
    node = 0;
    for (int d = 0; d < IdxW; d++) begin
      if (fill_write) begin
        plru_next[node] = !victim[IdxW-1-d];
      end
      node = 2 * node + 1 + int'(victim[IdxW-1-d]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plru_q <= '0;
    end else begin
      plru_q <= plru_next;
    end
  end

  // build checks
  if (Entries < 2 || (Entries & (Entries - 1)) != 0) begin : g_entries_check
    $error("vector TLB entries must be a power of two");
  end
  if (Cfg.lookup_ports < 1 || Cfg.lookup_ports > NumPorts) begin : g_ports_check
    $error("lookup port count out of range");
  end

`ifndef SYNTHESIS

  for (genvar p = 0; p < NumPorts; p++) begin : g_hit_check
    hit_onehot_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit_q[p]));
  end

  no_fill_in_mark_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fence_mark_i && fill_valid_i));

`endif

endmodule
