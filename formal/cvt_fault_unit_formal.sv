// the wrappers sample the reset in their assumptions as well as in their models
/* verilator lint_off SYNCASYNCNET */
module cvt_fault_unit_formal
  import cvt_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     alloc_valid_i,
    input sb_alloc_t                alloc_i,
    input logic      [NumSlots-1:0] t2_hit_i,
    input xlate_t    [NumSlots-1:0] t2_x_i,
    input logic      [NumSlots-1:0] m_pending_i,
    input trk_t      [NumSlots-1:0] m_trk_i,
    input res_t      [NumSlots-1:0] m_res_i,
    input logic                     res_valid_i,
    input resolve_t                 res_i,
    input gen_ctx_t  [ NumGens-1:0] gen_ctx_i,
    input logic                     result_ready_i,
    input logic                     fault_ready_i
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
  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned IdxW = $clog2(Cfg.sb_entries);

  logic                     alloc_ready;
  sb_idx_t                  alloc_idx;
  logic      [NumPorts-1:0] t2_valid;
  vtlb_rsp_t [NumPorts-1:0] t2;
  logic      [NumPorts-1:0] m_wr_valid;
  slot_wr_t  [NumPorts-1:0] m_wr;
  logic                     result_valid;
  result_t                  result;
  logic                     fault_valid;
  fault_t                   fault;
  logic      [ NumTags-1:0] tag_squash;
  logic      [ NumTags-1:0] tag_done;
  logic                     trap_window;
  logic      [  MaxTrk-1:0] trk_pending;
  logic                     grant_valid;
  trk_t                     grant_trk;

  // reset in the first cycle; the formal flow starts this register from its declared value
  /* verilator lint_off PROCASSINIT */
  logic                     started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // allocations as the front end makes them
  always_comb begin
    if (rst_ni && alloc_valid_i) begin
      for (int i = 0; i < NumLanes; i++) begin
        if (i >= Lanes) begin
          assume (!alloc_i.lane[i].active);
        end else if (alloc_i.lane[i].active && alloc_i.lane[i].early == ResOk) begin
          assume (alloc_i.slot_used[alloc_i.lane[i].slot1]);
          if (alloc_i.lane[i].part2) assume (alloc_i.slot_used[alloc_i.lane[i].slot2]);
        end
      end
      assume (alloc_i.lane[0].early != 2'd3 && alloc_i.lane[1].early != 2'd3);
      assume (!alloc_i.squash_all || tag_squash[alloc_i.tag] || alloc_i.flush);
      for (int i = 0; i < Lanes; i++) begin
        assume (alloc_i.lane[i].va[VaW-1:PgOffW+2] == '0);
      end
    end
    if (rst_ni) begin
      assume ({1'b0, res_i.res_trk} < (TrkW + 1)'(Cfg.trk_entries));
      assume (res_i.res.x.ppn == '0);
      for (int s = 0; s < NumSlots; s++) begin
        assume ({1'b0, m_trk_i[s]} < (TrkW + 1)'(Cfg.trk_entries));
        assume (m_res_i[s].x.ppn == '0 && t2_x_i[s].ppn == '0);
      end
    end
  end

  // lookups of each allocated entry: T2 two cycles after allocation, M one cycle later
  logic                   alloc_take;
  logic    [NumSlots-1:0] lookup_need;
  logic    [NumSlots-1:0] t1_mask_q;
  sb_idx_t                t1_sb_q;
  logic                   t1_store_q;
  logic                   t1_gen_q;
  logic    [NumSlots-1:0] t2_mask_q;
  sb_idx_t                t2_sb_q;
  logic                   t2_store_q;
  logic                   t2_gen_q;
  logic    [NumSlots-1:0] m_mask_q;
  sb_idx_t                m_sb_q;

  assign alloc_take  = alloc_valid_i && alloc_ready;
  assign lookup_need = alloc_i.squash_all ? '0 : alloc_i.slot_used & ~alloc_i.slot_init;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_mask_q <= '0;
      t2_mask_q <= '0;
      m_mask_q  <= '0;
    end else begin
      t1_mask_q <= alloc_take ? lookup_need : '0;
      t2_mask_q <= t1_mask_q;
      m_mask_q  <= t2_mask_q & ~t2_hit_i;
    end
  end

  always_ff @(posedge clk_i) begin
    t1_sb_q <= alloc_idx;
    t1_store_q <= alloc_i.store;
    t1_gen_q <= alloc_i.gen;
    t2_sb_q <= t1_sb_q;
    t2_store_q <= t1_store_q;
    t2_gen_q <= t1_gen_q;
    m_sb_q <= t2_sb_q;
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      t2_valid[s] = t2_mask_q[s];
      t2[s] = '0;
      t2[s].lk.gen = t2_gen_q;
      t2[s].lk.store = t2_store_q;
      t2[s].lk.sb = t2_sb_q;
      t2[s].lk.slot = slot_t'(s);
      t2[s].hit = t2_hit_i[s];
      t2[s].x = t2_x_i[s];
      m_wr_valid[s] = m_mask_q[s];
      m_wr[s].sb = m_sb_q;
      m_wr[s].slot = slot_t'(s);
      m_wr[s].pending = m_pending_i[s];
      m_wr[s].trk = m_trk_i[s];
      m_wr[s].res = m_res_i[s];
    end
  end

  cvt_fault_unit #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid_i),
      .alloc_i       (alloc_i),
      .alloc_ready_o (alloc_ready),
      .alloc_idx_o   (alloc_idx),
      .t2_valid_i    (t2_valid),
      .t2_i          (t2),
      .m_wr_valid_i  (m_wr_valid),
      .m_wr_i        (m_wr),
      .res_valid_i   (res_valid_i),
      .res_i         (res_i),
      .gen_ctx_i     (gen_ctx_i),
      .result_valid_o(result_valid),
      .result_o      (result),
      .result_ready_i(result_ready_i),
      .fault_valid_o (fault_valid),
      .fault_o       (fault),
      .fault_ready_i (fault_ready_i),
      .tag_squash_o  (tag_squash),
      .tag_done_o    (tag_done),
      .trap_window_o (trap_window),
      .trk_pending_o (trk_pending),
      .grant_valid_o (grant_valid),
      .grant_trk_o   (grant_trk)
  );

  // lane words of the ring, low part as the lane rams hold them
  logic [$bits(sb_lane_t)-1:0] lane_ram[NumLanes][Cfg.sb_entries];

  for (genvar i = 0; i < NumLanes; i++) begin : gen_ram_lane
    for (genvar n = 0; n < Cfg.sb_entries; n++) begin : gen_ram_entry
      if (i < Lanes) begin : gen_word
        assign lane_ram[i][n] = dut.gen_lane_ram[i].gen_ram.u_lane_ram.mem[n][$bits(sb_lane_t)-1:0];
      end else begin : gen_none
        assign lane_ram[i][n] = '0;
      end
    end
  end

  cvt_fault_unit_props #(
      .Cfg(Cfg)
  ) u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid_i),
      .alloc_i       (alloc_i),
      .alloc_ready_o (alloc_ready),
      .result_valid_o(result_valid),
      .result_o      (result),
      .result_ready_i(result_ready_i),
      .fault_valid_o (fault_valid),
      .fault_o       (fault),
      .fault_ready_i (fault_ready_i),
      .trap_window_o (trap_window),
      .grant_valid_o (grant_valid),
      .grant_trk_o   (grant_trk),
      .head_valid    (dut.head_valid),
      .head_store    (dut.head_store),
      .head_squashed (dut.head_squashed),
      .head_lane     (dut.head_lane),
      .slot_pending  (dut.slot_pending),
      .slot_trk      (dut.slot_trk),
      .ring_head     (dut.head_q),
      .ring_tail     (dut.tail_q),
      .ring_count    (dut.count_q),
      .head_lanes_ok (dut.head_lanes_ok),
      .entry_valid   (dut.ent_valid_q),
      .entry_tag     (dut.ent_tag_q),
      .entry_last    (dut.ent_last_q),
      .entry_squash  (dut.ent_squash_q),
      .lane_ram      (lane_ram),
      .entry_pending (dut.u_slots.pending_q),
      .entry_resolved(dut.u_slots.resolved_q),
      .result_last   (dut.result_last_q),
      .fault_held    (dut.fault_valid_q),
      .unit_open     (dut.open_q),
      .unit_squash   (dut.squash_q),
      .unit_flushed  (dut.flushed_q),
      .t2_valid_i    (t2_valid),
      .t2_i          (t2),
      .m_wr_valid_i  (m_wr_valid),
      .m_wr_i        (m_wr)
  );

  // cases the environment must reach
  logic [NumTags-1:0] retired_q;
  logic               wrapped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q <= '0;
      wrapped_q <= 1'b0;
    end else begin
      if (fault_valid && fault_ready_i) retired_q[fault.tag] <= 1'b1;
      if (dut.release_fire && dut.head_q == IdxW'(Cfg.sb_entries - 1)) wrapped_q <= 1'b1;
    end
  end

  ring_wrap_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      wrapped_q && alloc_take && dut.count_q == (IdxW + 1)'(Cfg.sb_entries - 1));
  tag_reuse_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_take && alloc_i.first && retired_q[alloc_i.tag]);
  trap_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trap_window && dut.count_q == (IdxW + 1)'(Cfg.sb_entries));
  trap_record_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      fault_valid && fault_ready_i && fault.outcome == OutcomeTrap);
  grant_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) grant_valid);

  // outputs that no property reads
  logic unused;
  assign unused = ^{tag_done, trk_pending};

endmodule
