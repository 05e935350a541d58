module cvt_page_walker_props
  import cvt_pkg::*;
#(
    parameter cvt_cfg_t Cfg = CvtDefaultCfg,
    localparam int unsigned Slots = Cfg.walk_slots,
    localparam int unsigned CacheEntries = Cfg.wc_entries,
    parameter int unsigned CacheEntryW = 100
) (
    // a checker reads only the fields it checks
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         req_valid_i,
    input walk_req_t                    req_i,
    input logic                         req_ready_o,
    input logic                         rsp_valid_o,
    input walk_rsp_t                    rsp_o,
    input logic                         rsp_ready_i,
    input logic      [      MaxTrk-1:0] kill_i,
    input logic                         fence_mark_i,
    input logic                         mem_req_valid_o,
    input mem_req_t                     mem_req_o,
    input logic                         mem_req_ready_i,
    input logic                         mem_rsp_valid_i,
    input mem_rsp_t                     mem_rsp_i,
    input logic                         mem_rsp_ready_o,
    input logic      [CacheEntries-1:0] cache_valid,
    input logic      [ CacheEntryW-1:0] cache_entries  [CacheEntries]
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic req_take;
  logic rsp_take;
  logic mem_req_take;
  logic mem_rsp_take;

  assign req_take = req_valid_i && req_ready_o;
  assign rsp_take = rsp_valid_o && rsp_ready_i;
  assign mem_req_take = mem_req_valid_o && mem_req_ready_i;
  assign mem_rsp_take = mem_rsp_valid_i && mem_rsp_ready_o;

  // memory requests outstanding per slot
  logic [Slots-1:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Slots; i++) begin
        if (mem_req_take && mem_req_o.tag == walk_tag_t'(i)) begin
          outstanding_q[i] <= 1'b1;
        end else if (mem_rsp_take && mem_rsp_i.tag == walk_tag_t'(i)) begin
          outstanding_q[i] <= 1'b0;
        end
      end
    end
  end

  logic req_tag_ok;
  logic req_tag_free;

  assign req_tag_ok   = {1'b0, mem_req_o.tag} < (WalkTagW + 1)'(Slots);
  assign req_tag_free = !outstanding_q[mem_req_o.tag[$clog2(Slots)-1:0]];

  // live walks per tracker entry: taken and neither delivered nor killed since
  logic [MaxTrk-1:0] live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      for (int unsigned e = 0; e < MaxTrk; e++) begin
        if (kill_i[e]) begin
          live_q[e] <= 1'b0;
        end else if (req_take && req_i.trk == trk_t'(e)) begin
          live_q[e] <= 1'b1;
        end else if (rsp_take && rsp_o.trk == trk_t'(e)) begin
          live_q[e] <= 1'b0;
        end
      end
    end
  end

  logic quiet_mark;

  assign quiet_mark = !fence_mark_i || (!req_take && !mem_rsp_take);

  // the tracker keeps one walk per entry
  one_walk_per_entry_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !req_valid_i || !live_q[req_i.trk]);

  logic [CacheEntries-1:0] cache_valid_q;
  logic [ CacheEntryW-1:0] cache_entries_q[CacheEntries];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_valid_q <= '0;
    end else begin
      cache_valid_q <= cache_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    cache_entries_q <= cache_entries;
  end

  // walk cache as it was before the last edge
  logic cache_kept;

  always_comb begin
    cache_kept = (cache_valid & ~cache_valid_q) == '0;
    for (int unsigned i = 0; i < CacheEntries; i++) begin
      if (cache_entries[i] != cache_entries_q[i]) cache_kept = 1'b0;
    end
  end

`ifdef FORMAL
  logic mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= 1'b0;
    end else begin
      mark_q <= fence_mark_i;
    end
  end

  // memory answers only what was asked; a stray after a reset is left to simulation
  rsp_expected_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !mem_rsp_valid_i || outstanding_q[mem_rsp_i.tag[$clog2(
      Slots
  )-1:0]] && {1'b0, mem_rsp_i.tag} < (WalkTagW + 1)'(Slots));

  one_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !mem_req_take || (req_tag_ok && req_tag_free));
  mark_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet_mark);
  mark_no_new_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mark_q || cache_kept);
  killed_silent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rsp_valid_o || (live_q[rsp_o.trk] && !kill_i[rsp_o.trk]));
`else
  one_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_take |-> req_tag_ok && req_tag_free)
  else $error("cvt_page_walker: second memory request on slot %0d", mem_req_o.tag);
  mark_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_mark_i |-> quiet_mark)
  else
    $error("cvt_page_walker: walk taken, response taken or walk cache written in the mark cycle");
  mark_no_new_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_mark_i |=> cache_kept)
  else $error("cvt_page_walker: walk cache written in the mark cycle");
  killed_silent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o |-> live_q[rsp_o.trk] && !kill_i[rsp_o.trk])
  else $error("cvt_page_walker: result of a killed walk offered for entry %0d", rsp_o.trk);
`endif

endmodule
