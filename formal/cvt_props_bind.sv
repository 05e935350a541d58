`default_nettype none

bind cvt_ctx_fence cvt_ctx_fence_props u_ctx_fence_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ctx_valid_i      (ctx_valid_i),
    .ctx_ready_o      (ctx_ready_o),
    .fence_valid_i    (fence_valid_i),
    .fence_ready_o    (fence_ready_o),
    .fence_ack_o      (fence_ack_o),
    .tag_active_i     (tag_active_i),
    .tag_gen_i        (tag_gen_i),
    .gen_ctx_o        (gen_ctx_o),
    .cur_gen_o        (cur_gen_o),
    .fence_busy_o     (fence_busy_o),
    .fence_mark_o     (fence_mark_o),
    .stlb_fence_done_i(stlb_fence_done_i)
);

bind cvt_page_walker cvt_page_walker_props #(
    .Cfg(Cfg)
) u_page_walker_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_valid_i    (req_valid_i),
    .req_i          (req_i),
    .req_ready_o    (req_ready_o),
    .rsp_valid_o    (rsp_valid_o),
    .rsp_o          (rsp_o),
    .rsp_ready_i    (rsp_ready_i),
    .kill_i         (kill_i),
    .fence_mark_i   (fence_mark_i),
    .mem_req_valid_o(mem_req_valid_o),
    .mem_req_o      (mem_req_o),
    .mem_req_ready_i(mem_req_ready_i),
    .mem_rsp_valid_i(mem_rsp_valid_i),
    .mem_rsp_i      (mem_rsp_i),
    .mem_rsp_ready_o(mem_rsp_ready_o),
    .cache_valid    (u_cache.valid_q),
    .cache_entries  (u_cache.entry_q)
);

bind cvt_miss_tracker cvt_miss_tracker_props #(
    .Cfg(Cfg)
) u_miss_tracker_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .res_valid_o      (res_valid_o),
    .res_o            (res_o),
    .vtlb_fill_valid_o(vtlb_fill_valid_o),
    .stlb_req_valid_o (stlb_req_valid_o),
    .stlb_rsp_valid_i (stlb_rsp_valid_i),
    .stlb_rsp_i       (stlb_rsp_i),
    .stlb_fill_valid_o(stlb_fill_valid_o),
    .walk_req_valid_o (walk_req_valid_o),
    .walk_rsp_valid_i (walk_rsp_valid_i),
    .walk_rsp_i       (walk_rsp_i),
    .walk_rsp_ready_o (walk_rsp_ready_o),
    .kill_o           (kill_o),
    .gen_ctx_i        (gen_ctx_i),
    .gen_release_i    (gen_release_i),
    .fence_mark_i     (fence_mark_i),
    .fence_cmd_i      (fence_cmd_i),
    .valid_q          (valid_q),
    .key_q            (key_q),
    .m_alloc          (m_alloc),
    .alloc_pick       (alloc_pick)
);

bind cvt_fault_unit cvt_fault_unit_props #(
    .Cfg      (Cfg),
    .LaneWordW(WordW)
) u_fault_unit_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .alloc_valid_i (alloc_valid_i),
    .alloc_i       (alloc_i),
    .alloc_ready_o (alloc_ready_o),
    .result_valid_o(result_valid_o),
    .result_o      (result_o),
    .result_ready_i(result_ready_i),
    .fault_valid_o (fault_valid_o),
    .fault_o       (fault_o),
    .fault_ready_i (fault_ready_i),
    .trap_window_o (trap_window_o),
    .grant_valid_o (grant_valid_o),
    .grant_trk_o   (grant_trk_o),
    .head_valid    (head_valid),
    .head_store    (head_store),
    .head_squashed (head_squashed),
    .head_lane     (head_lane),
    .slot_pending  (slot_pending),
    .slot_trk      (slot_trk),
    .ring_head     (head_q),
    .ring_tail     (tail_q),
    .ring_count    (count_q),
    .head_lanes_ok (head_lanes_ok),
    .entry_valid   (ent_valid_q),
    .entry_tag     (ent_tag_q),
    .entry_last    (ent_last_q),
    .entry_squash  (ent_squash_q),
    .lane_ram      ('{
        gen_lane_ram[0].gen_ram.u_lane_ram.mem,
        gen_lane_ram[1].gen_ram.u_lane_ram.mem,
        gen_lane_ram[2].gen_ram.u_lane_ram.mem,
        gen_lane_ram[3].gen_ram.u_lane_ram.mem,
        gen_lane_ram[4].gen_ram.u_lane_ram.mem,
        gen_lane_ram[5].gen_ram.u_lane_ram.mem,
        gen_lane_ram[6].gen_ram.u_lane_ram.mem,
        gen_lane_ram[7].gen_ram.u_lane_ram.mem
    }),
    .entry_pending (u_slots.pending_q),
    .entry_resolved(u_slots.resolved_q),
    .result_last   (result_last_q),
    .fault_held    (fault_valid_q),
    .unit_open     (open_q),
    .unit_squash   (squash_q),
    .unit_flushed  (flushed_q),
    .t2_valid_i    (t2_valid_i),
    .t2_i          (t2_i),
    .m_wr_valid_i  (m_wr_valid_i),
    .m_wr_i        (m_wr_i)
);

bind cvt_top cvt_credit_props #(
    .Cfg(Cfg)
) u_credit_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .frontend_credit (u_elem_frontend.credit_q),
    .lookup_flight_t1(lk_valid),
    .lookup_flight_t2(t2_valid),
    .lookup_flight_m (u_miss_tracker.m_valid_q),
    .trk_valid       (u_miss_tracker.valid_q),
    .credit_ret      (credit_ret)
);

bind cvt_top cvt_fence_fill_props #(
    .Cfg(Cfg)
) u_fence_fill_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .fence_mark_i     (fence_mark),
    .fence_cmd_i      (fence_cmd),
    .gen_ctx_i        (gen_ctx),
    .stlb_req_valid_i (stlb_req_valid),
    .stlb_req_i       (stlb_req),
    .stlb_req_ready_i (stlb_req_ready),
    .stlb_rsp_valid_i (stlb_rsp_valid),
    .stlb_rsp_i       (stlb_rsp),
    .walk_req_valid_i (walk_req_valid),
    .walk_req_i       (walk_req),
    .walk_req_ready_i (walk_req_ready),
    .walk_rsp_valid_i (walk_rsp_valid),
    .walk_rsp_i       (walk_rsp),
    .walk_rsp_ready_i (walk_rsp_ready),
    .res_valid_i      (res_valid),
    .res_i            (res),
    .m_wr_valid_i     (m_wr_valid),
    .m_wr_i           (m_wr),
    .vtlb_fill_valid_i(vtlb_fill_valid),
    .stlb_fill_valid_i(stlb_fill_valid),
    .walk_slot        (u_page_walker.free_slot),
    .check_valid      (u_page_walker.check_valid_q),
    .check_slot       (u_page_walker.check_slot_q),
    .done_take        (u_page_walker.done_take),
    .done_slot        (u_page_walker.done_slot),
    .direct_take      (u_page_walker.direct_take),
    .cache_fill       (u_page_walker.fill_write)
);

`default_nettype wire
