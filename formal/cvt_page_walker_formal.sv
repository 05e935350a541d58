// the wrappers sample the reset in their assumptions as well as in their models
/* verilator lint_off SYNCASYNCNET */
module cvt_page_walker_formal
  import cvt_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     req_valid_i,
    input walk_req_t                req_i,
    input logic                     rsp_ready_i,
    input logic       [ MaxTrk-1:0] kill_i,
    input logic                     grant_valid_i,
    input trk_t                     grant_trk_i,
    input gen_ctx_t   [NumGens-1:0] gen_ctx_i,
    input logic       [NumGens-1:0] gen_tlb_ok_i,
    input logic       [NumGens-1:0] gen_fill_ok_i,
    input logic                     fence_mark_i,
    input fence_cmd_t               fence_cmd_i,
    input logic                     mem_req_ready_i,
    input logic                     mem_rsp_valid_i,
    input mem_rsp_t                 mem_rsp_i
);

  localparam cvt_cfg_t Cfg = '{
      lanes: 2,
      lookup_ports: 4,
      vtlb_entries: 4,
      stlb_sets: 4,
      stlb_ways: 4,
      sp_entries: 4,
      trk_entries: 4,
      walk_slots: 2,
      wc_entries: 4,
      sb_entries: 4,
      asid_width: 16,
      sv48: 1'b1,
      napot: 1'b1,
      hw_ad: 1'b1
  };
  localparam int unsigned CacheEntryW = 100;

  logic      req_ready;
  logic      rsp_valid;
  walk_rsp_t rsp;
  logic      mem_req_valid;
  mem_req_t  mem_req;
  logic      mem_rsp_ready;

  // reset in the first cycle; the formal flow starts this register from its declared value
  /* verilator lint_off PROCASSINIT */
  logic      started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // the tracker asks only for its own entries, and memory holds a response until it is taken
  logic     rsp_wait_q;
  mem_rsp_t rsp_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_wait_q <= 1'b0;
    end else begin
      rsp_wait_q <= mem_rsp_valid_i && !mem_rsp_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_held_q <= mem_rsp_i;
  end

  always_comb begin
    if (rst_ni) begin
      assume ({1'b0, req_i.trk} < (TrkW + 1)'(Cfg.trk_entries));
      assume (kill_i[MaxTrk-1:Cfg.trk_entries] == '0);
      if (rsp_wait_q) assume (mem_rsp_valid_i && mem_rsp_i == rsp_held_q);
    end
  end

  cvt_page_walker #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid_i),
      .req_i          (req_i),
      .req_ready_o    (req_ready),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .rsp_ready_i    (rsp_ready_i),
      .kill_i         (kill_i),
      .grant_valid_i  (grant_valid_i),
      .grant_trk_i    (grant_trk_i),
      .gen_ctx_i      (gen_ctx_i),
      .gen_tlb_ok_i   (gen_tlb_ok_i),
      .gen_fill_ok_i  (gen_fill_ok_i),
      .fence_mark_i   (fence_mark_i),
      .fence_cmd_i    (fence_cmd_i),
      .mem_req_valid_o(mem_req_valid),
      .mem_req_o      (mem_req),
      .mem_req_ready_i(mem_req_ready_i),
      .mem_rsp_valid_i(mem_rsp_valid_i),
      .mem_rsp_i      (mem_rsp_i),
      .mem_rsp_ready_o(mem_rsp_ready)
  );

  cvt_page_walker_props #(
      .Cfg        (Cfg),
      .CacheEntryW(CacheEntryW)
  ) u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid_i),
      .req_i          (req_i),
      .req_ready_o    (req_ready),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .rsp_ready_i    (rsp_ready_i),
      .kill_i         (kill_i),
      .fence_mark_i   (fence_mark_i),
      .mem_req_valid_o(mem_req_valid),
      .mem_req_o      (mem_req),
      .mem_req_ready_i(mem_req_ready_i),
      .mem_rsp_valid_i(mem_rsp_valid_i),
      .mem_rsp_i      (mem_rsp_i),
      .mem_rsp_ready_o(mem_rsp_ready),
      .cache_valid    (dut.u_cache.valid_q),
      .cache_entries  (dut.u_cache.entry_q)
  );

endmodule
