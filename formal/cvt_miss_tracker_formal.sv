// the wrappers sample the reset in their assumptions as well as in their models
/* verilator lint_off SYNCASYNCNET */
module cvt_miss_tracker_formal
  import cvt_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic       [NumPorts-1:0] issue_valid_i,
    input lookup_t    [NumPorts-1:0] issue_lk_i,
    input logic       [NumPorts-1:0] t2_hit_i,
    input xlate_t     [NumPorts-1:0] t2_x_i,
    input logic                      stlb_req_ready_i,
    input stlb_rsp_t                 stlb_rsp_i,
    input logic                      walk_req_ready_i,
    input logic                      walk_rsp_valid_i,
    input walk_rsp_t                 walk_rsp_i,
    input logic       [  MaxTrk-1:0] trk_pending_i,
    input logic                      grant_valid_i,
    input trk_t                      grant_trk_i,
    input gen_ctx_t   [ NumGens-1:0] gen_ctx_i,
    input logic       [ NumGens-1:0] gen_tlb_ok_i,
    input logic       [ NumGens-1:0] gen_fill_ok_i,
    input logic       [ NumGens-1:0] gen_release_i,
    input logic                      fence_mark_i,
    input fence_cmd_t                fence_cmd_i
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
  localparam int unsigned Entries = Cfg.trk_entries;
  localparam int unsigned CountW = $clog2(NumPorts + 1);

  logic       [NumPorts-1:0] t2_valid;
  vtlb_rsp_t  [NumPorts-1:0] t2;
  logic       [NumPorts-1:0] m_wr_valid;
  slot_wr_t   [NumPorts-1:0] m_wr;
  logic       [ CreditW-1:0] credit_ret;
  logic                      res_valid;
  resolve_t                  res;
  logic                      vtlb_fill_valid;
  vtlb_fill_t                vtlb_fill;
  logic                      stlb_req_valid;
  stlb_req_t                 stlb_req;
  logic                      stlb_rsp_valid;
  logic                      stlb_fill_valid;
  stlb_fill_t                stlb_fill;
  logic                      walk_req_valid;
  walk_req_t                 walk_req;
  logic                      walk_rsp_ready;
  logic       [  MaxTrk-1:0] kill;

  // reset in the first cycle; the formal flow starts this register from its declared value
  /* verilator lint_off PROCASSINIT */
  logic                      started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // front end: credit counter and the two lookup stages before T2
  logic    [ CreditW-1:0] credit_q;
  logic    [NumPorts-1:0] t1_valid_q;
  lookup_t [NumPorts-1:0] t1_lk_q;
  logic    [NumPorts-1:0] t2_valid_q;
  lookup_t [NumPorts-1:0] t2_lk_q;
  logic    [  CountW-1:0] issue_count;
  logic    [  CountW-1:0] hit_count;

  always_comb begin
    issue_count = '0;
    hit_count   = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      issue_count += CountW'(issue_valid_i[p]);
      hit_count += CountW'(t2_valid_q[p] && t2_hit_i[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q   <= CreditW'(Entries);
      t1_valid_q <= '0;
      t2_valid_q <= '0;
    end else begin
      credit_q   <= credit_q - CreditW'(issue_count) + CreditW'(hit_count) + credit_ret;
      t1_valid_q <= issue_valid_i;
      t2_valid_q <= t1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    t1_lk_q <= issue_lk_i;
    t2_lk_q <= t1_lk_q;
  end

  // one group holds distinct pages of one generation
  always_comb begin
    if (rst_ni) begin
      assume (CreditW'(issue_count) <= credit_q);
      for (int unsigned p = 0; p < NumPorts; p++) begin
        for (int unsigned q = p + 1; q < NumPorts; q++) begin
          if (issue_valid_i[p] && issue_valid_i[q]) begin
            assume (issue_lk_i[p].vpn != issue_lk_i[q].vpn);
            assume (issue_lk_i[p].gen == issue_lk_i[q].gen);
          end
        end
      end
      assume ({1'b0, grant_trk_i} < (TrkW + 1)'(Entries));
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      t2_valid[p] = t2_valid_q[p];
      t2[p].lk = t2_lk_q[p];
      t2[p].hit = t2_hit_i[p];
      t2[p].x = t2_x_i[p];
    end
  end

  // shared tlb: answers two cycles after a lookup is taken unless its entry is killed
  logic stlb_s1_q;
  trk_t stlb_s1_trk_q;
  logic stlb_s2_q;
  trk_t stlb_s2_trk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stlb_s1_q <= 1'b0;
      stlb_s2_q <= 1'b0;
    end else begin
      stlb_s1_q <= stlb_req_valid && stlb_req_ready_i && !kill[stlb_req.trk];
      stlb_s2_q <= stlb_s1_q && !kill[stlb_s1_trk_q];
    end
  end

  always_ff @(posedge clk_i) begin
    stlb_s1_trk_q <= stlb_req.trk;
    stlb_s2_trk_q <= stlb_s1_trk_q;
  end

  assign stlb_rsp_valid = stlb_s2_q && !kill[stlb_s2_trk_q];

  always_comb begin
    if (rst_ni) assume (stlb_rsp_i.trk == stlb_s2_trk_q);
  end

  // walker: one walk per entry, answered only while it lives
  logic [MaxTrk-1:0] walk_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_live_q <= '0;
    end else begin
      for (int unsigned e = 0; e < MaxTrk; e++) begin
        if (kill[e]) begin
          walk_live_q[e] <= 1'b0;
        end else if (walk_req_valid && walk_req_ready_i && walk_req.trk == trk_t'(e)) begin
          walk_live_q[e] <= 1'b1;
        end else if (walk_rsp_valid_i && walk_rsp_ready && walk_rsp_i.trk == trk_t'(e)) begin
          walk_live_q[e] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni && walk_rsp_valid_i) begin
      assume (walk_live_q[walk_rsp_i.trk] && !kill[walk_rsp_i.trk]);
    end
  end

  cvt_miss_tracker #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .t2_valid_i       (t2_valid),
      .t2_i             (t2),
      .m_wr_valid_o     (m_wr_valid),
      .m_wr_o           (m_wr),
      .credit_ret_o     (credit_ret),
      .res_valid_o      (res_valid),
      .res_o            (res),
      .vtlb_fill_valid_o(vtlb_fill_valid),
      .vtlb_fill_o      (vtlb_fill),
      .stlb_req_valid_o (stlb_req_valid),
      .stlb_req_o       (stlb_req),
      .stlb_req_ready_i (stlb_req_ready_i),
      .stlb_rsp_valid_i (stlb_rsp_valid),
      .stlb_rsp_i       (stlb_rsp_i),
      .stlb_fill_valid_o(stlb_fill_valid),
      .stlb_fill_o      (stlb_fill),
      .walk_req_valid_o (walk_req_valid),
      .walk_req_o       (walk_req),
      .walk_req_ready_i (walk_req_ready_i),
      .walk_rsp_valid_i (walk_rsp_valid_i),
      .walk_rsp_i       (walk_rsp_i),
      .walk_rsp_ready_o (walk_rsp_ready),
      .kill_o           (kill),
      .trk_pending_i    (trk_pending_i),
      .grant_valid_i    (grant_valid_i),
      .grant_trk_i      (grant_trk_i),
      .gen_ctx_i        (gen_ctx_i),
      .gen_tlb_ok_i     (gen_tlb_ok_i),
      .gen_fill_ok_i    (gen_fill_ok_i),
      .gen_release_i    (gen_release_i),
      .fence_mark_i     (fence_mark_i),
      .fence_cmd_i      (fence_cmd_i)
  );

  cvt_miss_tracker_props #(
      .Cfg(Cfg)
  ) u_props (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .res_valid_o      (res_valid),
      .res_o            (res),
      .vtlb_fill_valid_o(vtlb_fill_valid),
      .stlb_req_valid_o (stlb_req_valid),
      .stlb_rsp_valid_i (stlb_rsp_valid),
      .stlb_rsp_i       (stlb_rsp_i),
      .stlb_fill_valid_o(stlb_fill_valid),
      .walk_req_valid_o (walk_req_valid),
      .walk_rsp_valid_i (walk_rsp_valid_i),
      .walk_rsp_i       (walk_rsp_i),
      .walk_rsp_ready_o (walk_rsp_ready),
      .kill_o           (kill),
      .gen_ctx_i        (gen_ctx_i),
      .gen_release_i    (gen_release_i),
      .fence_mark_i     (fence_mark_i),
      .fence_cmd_i      (fence_cmd_i),
      .valid_q          (dut.valid_q),
      .key_q            (dut.key_q),
      .m_alloc          (dut.m_alloc),
      .alloc_pick       (dut.alloc_pick)
  );

  cvt_credit_props #(
      .Cfg(Cfg)
  ) u_credit_props (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .frontend_credit (credit_q),
      .lookup_flight_t1(t1_valid_q),
      .lookup_flight_t2(t2_valid_q),
      .lookup_flight_m (dut.m_valid_q),
      .trk_valid       (dut.valid_q),
      .credit_ret      (credit_ret)
  );

  // invariants that let the induction close; each ties a model above to tracker state
  logic [Entries-1:0] stlb_flight;
  logic [Entries-1:0] walk_flight;
  logic               groups_distinct;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      stlb_flight[e] = (stlb_s1_q && stlb_s1_trk_q == trk_t'(e)) ||
          (stlb_s2_q && stlb_s2_trk_q == trk_t'(e));
      walk_flight[e] = walk_live_q[e];
    end
    groups_distinct = 1'b1;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned q = p + 1; q < NumPorts; q++) begin
        if (t1_valid_q[p] && t1_valid_q[q] && (t1_lk_q[p].vpn == t1_lk_q[q].vpn ||
            t1_lk_q[p].gen != t1_lk_q[q].gen)) begin
          groups_distinct = 1'b0;
        end
        if (t2_valid_q[p] && t2_valid_q[q] && (t2_lk_q[p].vpn == t2_lk_q[q].vpn ||
            t2_lk_q[p].gen != t2_lk_q[q].gen)) begin
          groups_distinct = 1'b0;
        end
        if (dut.m_valid_q[p] && dut.m_valid_q[q] && (dut.m_lk_q[p].vpn == dut.m_lk_q[q].vpn ||
            dut.m_lk_q[p].gen != dut.m_lk_q[q].gen)) begin
          groups_distinct = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (groups_distinct);
      assert (stlb_flight == dut.in_lookup_flight);
      assert (!(stlb_s1_q && stlb_s2_q && stlb_s1_trk_q == stlb_s2_trk_q));
      assert (walk_flight == dut.in_walking);
      assert (walk_live_q[MaxTrk-1:Entries] == '0);
      assert (u_props.fresh_q == dut.in_resolving);
      for (int unsigned e = 0; e < Entries; e++) begin
        assert (!dut.valid_q[e] || dut.state_q[e] <= 3'd5);
        assert (!dut.in_resolving[e] || u_props.fresh_res_q[e] == dut.res_q[e]);
      end
    end
  end

  // outputs that no property reads
  logic unused;
  assign unused = ^{m_wr_valid, m_wr, vtlb_fill, stlb_req, stlb_fill, walk_req};

endmodule
