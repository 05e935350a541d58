module cvt_page_walker_cache
  import cvt_pkg::*;
#(
    parameter cvt_cfg_t Cfg = CvtDefaultCfg
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             lookup_valid_i,
    input  vpn_t             lookup_vpn_i,
    input  logic             lookup_sv48_i,
    input  asid_t            lookup_asid_i,
    output logic             hit_o,
    output logic       [1:0] hit_level_o,
    output ppn_t             hit_ppn_o,
    output logic             hit_global_o,
    input  logic             fill_valid_i,
    input  logic       [1:0] fill_level_i,
    input  vpn_t             fill_vpn_i,
    input  logic             fill_sv48_i,
    input  asid_t            fill_asid_i,
    input  logic             fill_global_i,
    input  ppn_t             fill_ppn_i,
    input  logic             fence_mark_i,
    input  fence_cmd_t       fence_cmd_i
);

  localparam int unsigned Entries = Cfg.wc_entries;
  localparam int unsigned IndexW = (Entries > 1) ? $clog2(Entries) : 1;

  typedef logic [IndexW-1:0] index_t;

  typedef struct packed {
    logic [1:0] level;
    logic       sv48;
    asid_t      asid;
    logic       shared;
    vpn_t       vpn;
    ppn_t       ppn;
  } entry_t;

  // an entry at level l covers vpn[35:9*l], and sv39 entries ignore the sign copies above bit 26
  function automatic vpn_t prefix_mask(logic [1:0] level, logic sv48);
    vpn_t mask;
    case (level)
      2'd1:    mask = {{(VpnW - 9) {1'b1}}, 9'h0};
      2'd2:    mask = {{(VpnW - 18) {1'b1}}, 18'h0};
      default: mask = {{(VpnW - 27) {1'b1}}, 27'h0};
    endcase
    if (!sv48) mask[VpnW-1:27] = '0;
    return mask;
  endfunction

  function automatic index_t first_one(logic [Entries-1:0] vector);
    index_t index;
    index = '0;
    for (int i = int'(Entries) - 1; i >= 0; i--) begin
      if (vector[i]) index = index_t'(i);
    end
    return index;
  endfunction

  logic   [Entries-1:0] valid_q;
  entry_t               entry_q      [Entries];
  index_t               victim_q;

  // lookup
  logic   [Entries-1:0] match;
  logic   [Entries-1:0] match_level1;
  logic   [Entries-1:0] match_level2;
  logic   [Entries-1:0] match_level3;
  logic   [Entries-1:0] deepest;
  index_t               hit_index;

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      match[i] = lookup_valid_i && valid_q[i] && entry_q[i].sv48 == lookup_sv48_i &&
                 (entry_q[i].shared || entry_q[i].asid == lookup_asid_i) &&
                 ((entry_q[i].vpn ^ lookup_vpn_i) &
                  prefix_mask(entry_q[i].level, entry_q[i].sv48)) == '0;
      match_level1[i] = match[i] && entry_q[i].level == 2'd1;
      match_level2[i] = match[i] && entry_q[i].level == 2'd2;
      match_level3[i] = match[i] && entry_q[i].level == 2'd3;
    end
  end

  always_comb begin
    if (|match_level1) deepest = match_level1;
    else if (|match_level2) deepest = match_level2;
    else deepest = match_level3;
  end

  assign hit_index    = first_one(deepest);
  assign hit_o        = |match;
  assign hit_level_o  = entry_q[hit_index].level;
  assign hit_ppn_o    = entry_q[hit_index].ppn;
  assign hit_global_o = entry_q[hit_index].shared;

  // fill placement
  logic   [Entries-1:0] same;
  logic                 fill_same;
  logic                 fill_invalid;
  index_t               fill_index;

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      same[i] = valid_q[i] && entry_q[i].level == fill_level_i &&
                entry_q[i].sv48 == fill_sv48_i &&
                (entry_q[i].shared || entry_q[i].asid == fill_asid_i) &&
                ((entry_q[i].vpn ^ fill_vpn_i) & prefix_mask(fill_level_i, fill_sv48_i)) == '0;
    end
  end

  assign fill_same    = |same;
  assign fill_invalid = !(&valid_q);

  always_comb begin
    if (fill_same) fill_index = first_one(same);
    else if (fill_invalid) fill_index = first_one(~valid_q);
    else fill_index = victim_q;
  end

  // fence coverage
  logic [Entries-1:0] covered;

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      covered[i] = (!fence_cmd_i.asid_valid ||
                    (!entry_q[i].shared && entry_q[i].asid == fence_cmd_i.asid)) &&
                   (!fence_cmd_i.va_valid ||
                    ((entry_q[i].vpn ^ fence_cmd_i.vpn) &
                     prefix_mask(entry_q[i].level, entry_q[i].sv48)) == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      victim_q <= '0;
    end else if (fence_mark_i) begin
      valid_q <= valid_q & ~covered;
    end else if (fill_valid_i) begin
      valid_q[fill_index] <= 1'b1;
      if (!fill_same && !fill_invalid) begin
        victim_q <= (victim_q == index_t'(Entries - 1)) ? '0 : victim_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_valid_i && !fence_mark_i) begin
      entry_q[fill_index] <= '{
          level: fill_level_i,
          sv48: fill_sv48_i,
          asid: fill_asid_i,
          shared: fill_global_i,
          vpn: fill_vpn_i & prefix_mask(fill_level_i, fill_sv48_i),
          ppn: fill_ppn_i
      };
    end
  end

`ifndef SYNTHESIS
  logic assert_off;
  assign assert_off = !rst_ni;

  assert property (@(posedge clk_i) disable iff (assert_off) !(fill_valid_i && fence_mark_i))
  else $error("walk cache fill in the fence mark cycle");

  assert property (@(posedge clk_i) disable iff (assert_off) fill_valid_i |-> fill_level_i != 2'd0)
  else $error("walk cache fill of a level 0 entry");
`endif

endmodule
