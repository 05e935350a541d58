module cvt_lsu_order_formal
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter int unsigned LoadIds = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       instr_valid_i,
    input logic       instr_store_i,
    input logic [2:0] instr_nf_i,
    input logic [1:0] instr_eew_i,
    input logic [1:0] instr_emul_i,

    input logic commit_valid_i,
    input tag_t commit_tag_i,
    input logic kill_valid_i,
    input tag_t kill_tag_i,
    input logic cpl_ready_i,

    input logic      beat_first_i,
    input tag_t      beat_first_slot_i,
    input tag_mask_t agu_idle_i,
    input logic      rec_valid_i,
    input tag_t      rec_tag_i,
    input logic      rec_flush_i,
    input tag_mask_t ld_idle_i,
    input tag_mask_t op_busy_i,

    input tag_mask_t ord_clear_i,

    input logic                         req_valid_i,
    input tag_t                         req_slot_i,
    input logic                         req_store_i,
    input lsu_req_kind_e                req_kind_i,
    input logic          [         1:0] req_line_i,
    input logic          [         3:0] req_be_i,
    input rows_t                        req_rows_i,
    input logic          [LineOffW-1:0] req_off_i,
    input logic          [         2:0] req_skip_i,
    input logic          [         1:0] req_first_k_i,
    input lid_t                         req_lid_i,
    input rows_t         [LsuSlots-1:0] sd_rows_i,

    input logic mem_req_ready_i,
    input logic mem_rsp_valid_i,
    input lid_t mem_rsp_lid_i,
    input logic mem_rsp_err_i,

    input logic       deny_valid_i,
    input tag_t       deny_slot_i,
    input logic [1:0] deny_k_i
);

  localparam cvt_lsu_cfg_t Cfg = '{load_ids: LoadIds, index_regs: 1, rsp_lines: 2, coalesce: 8};

  lsu_instr_t                  instr;
  logic                        instr_ready;
  tag_t                        instr_tag;
  logic                        cpl_valid;
  lsu_cpl_t                    cpl;
  tag_mask_t                   ord_pending;
  logic                        alloc_valid;
  tag_t                        alloc_slot;
  logic                        free_valid;
  tag_t                        free_slot;
  lsu_slot_t    [LsuSlots-1:0] slots;
  lsu_instr_t   [LsuSlots-1:0] slot_instr;
  logic                        first_hold;
  fault_t                      rec;
  logic                        tval_req_valid;
  tag_t                        tval_req_slot;
  reg_idx_t                    tval_req_vreg;

  lsu_req_t                    req;
  logic                        req_ready;
  logic                        req_direct;
  logic         [NumBanks-1:0] buf_rd_en;
  tag_t         [NumBanks-1:0] buf_rd_slot;
  logic                        mem_req_valid;
  lsu_mem_req_t                mem_req;
  tag_mask_t                   st_busy;
  logic                        lid_drop_valid;
  lid_t                        lid_drop;
  tag_t                        rsp_err_slot;
  elem_idx_t                   rsp_err_k;

  // narrow fields, the rest held at zero
  always_comb begin
    instr = '0;
    instr.store = instr_store_i;
    instr.nf = instr_nf_i;
    instr.eew = instr_eew_i;
    instr.emul = instr_emul_i;

    rec = '0;
    rec.tag = rec_tag_i;
    rec.outcome = rec_flush_i ? OutcomeFlush : OutcomeComplete;

    req = '0;
    req.slot = req_slot_i;
    req.store = req_store_i;
    req.kind = req_kind_i;
    req.line = line_t'(req_line_i);
    for (int j = 0; j < LineBytes; j++) begin
      req.be[j] = req_be_i[j/16];
    end
    req.rows = req_rows_i;
    req.part[0].valid = 1'b1;
    req.part[0].off = req_off_i;
    req.part[0].skip = req_skip_i;
    req.first_k = elem_idx_t'(req_first_k_i);
    req.lid = req_store_i ? '0 : req_lid_i;
  end

  cvt_lsu_queue dut_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .instr_valid_i    (instr_valid_i),
      .instr_i          (instr),
      .instr_ready_o    (instr_ready),
      .instr_tag_o      (instr_tag),
      .commit_valid_i   (commit_valid_i),
      .commit_tag_i     (commit_tag_i),
      .kill_valid_i     (kill_valid_i),
      .kill_tag_i       (kill_tag_i),
      .cpl_valid_o      (cpl_valid),
      .cpl_o            (cpl),
      .cpl_ready_i      (cpl_ready_i),
      .ord_pending_o    (ord_pending),
      .alloc_valid_o    (alloc_valid),
      .alloc_slot_o     (alloc_slot),
      .free_valid_o     (free_valid),
      .free_slot_o      (free_slot),
      .slot_o           (slots),
      .slot_instr_o     (slot_instr),
      .first_hold_o     (first_hold),
      .beat_first_i     (beat_first_i),
      .beat_first_slot_i(beat_first_slot_i),
      .agu_idle_i       (agu_idle_i),
      .agu_fault_valid_i(1'b0),
      .agu_fault_i      ('0),
      .rec_valid_i      (rec_valid_i),
      .rec_i            (rec),
      .iss_fault_valid_i(1'b0),
      .iss_fault_i      ('0),
      .ld_fault_valid_i (1'b0),
      .ld_fault_i       ('0),
      .ld_idle_i        (ld_idle_i),
      .st_busy_i        (st_busy),
      .op_busy_i        (op_busy_i),
      .tval_req_valid_o (tval_req_valid),
      .tval_req_slot_o  (tval_req_slot),
      .tval_req_vreg_o  (tval_req_vreg),
      .tval_req_ready_i (1'b1),
      .tval_rsp_valid_i (1'b0),
      .tval_rsp_i       ('0)
  );

  cvt_lsu_store #(
      .Cfg(Cfg)
  ) dut_store (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slot_i          (slots),
      .slot_instr_i    (slot_instr),
      .sd_rows_i       (sd_rows_i),
      .rsp_err_valid_i (mem_rsp_valid_i && mem_rsp_err_i),
      .rsp_err_slot_i  (rsp_err_slot),
      .rsp_err_k_i     (rsp_err_k),
      .deny_valid_i    (deny_valid_i),
      .deny_slot_i     (deny_slot_i),
      .deny_k_i        (elem_idx_t'(deny_k_i)),
      .check_valid_i   (1'b0),
      .check_slot_i    ('0),
      .check_k_i       ('0),
      .check_drop_i    (1'b0),
      .check_trim_i    (1'b0),
      .pmp_deny_i      (1'b0),
      .req_valid_i     (req_valid_i),
      .req_i           (req),
      .req_ready_o     (req_ready),
      .req_direct_o    (req_direct),
      .buf_rd_en_o     (buf_rd_en),
      .buf_rd_slot_o   (buf_rd_slot),
      .buf_rd_data_i   ('0),
      .mem_req_valid_o (mem_req_valid),
      .mem_req_o       (mem_req),
      .mem_req_ready_i (mem_req_ready_i),
      .st_busy_o       (st_busy),
      .lid_drop_valid_o(lid_drop_valid),
      .lid_drop_o      (lid_drop)
  );

  cvt_lsu_order_props #(
      .Lids(LoadIds)
  ) u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .instr_valid_i  (instr_valid_i),
      .instr_ready_o  (instr_ready),
      .instr_tag_o    (instr_tag),
      .slot_o         (slots),
      .ord_clear_i    (ord_clear_i),
      .req_valid_i    (req_valid_i),
      .req_i          (req),
      .req_ready_o    (req_ready),
      .req_direct_o   (req_direct),
      .mem_req_valid_o(mem_req_valid),
      .mem_req_o      (mem_req),
      .mem_req_ready_i(mem_req_ready_i),
      .mem_rsp_valid_i(mem_rsp_valid_i),
      .mem_rsp_ready_o(1'b1),
      .mem_rsp_lid_i  (mem_rsp_lid_i),
      .mem_rsp_err_i  (mem_rsp_err_i),
      .deny_valid_i   (deny_valid_i),
      .deny_slot_i    (deny_slot_i),
      .deny_k_i       (elem_idx_t'(deny_k_i))
  );

  // the formal flow starts this register from its declared value, so reset comes first
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // instructions as the core and the translation record see them
  tag_mask_t retired_q;
  tag_mask_t beat_q;
  tag_mask_t rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q <= '0;
      beat_q <= '0;
      rec_q <= '0;
    end else begin
      if (cpl_valid && cpl_ready_i) retired_q[cpl.tag] <= 1'b1;
      if (beat_first_i) beat_q[beat_first_slot_i] <= 1'b1;
      if (rec_valid_i) rec_q[rec_tag_i] <= 1'b1;
      if (instr_valid_i && instr_ready) begin
        retired_q[instr_tag] <= 1'b0;
        beat_q[instr_tag] <= 1'b0;
        rec_q[instr_tag] <= 1'b0;
      end
    end
  end

  // load identifiers from the store path's take to the response or the drop
  logic      [LoadIds-1:0] lid_busy_q;
  logic      [LoadIds-1:0] lid_sent_q;
  tag_t      [LoadIds-1:0] lid_slot_q;
  elem_idx_t [LoadIds-1:0] lid_k_q;
  tag_mask_t               loads_out;
  logic                    req_held_q;
  logic                    req_held_direct_q;
  lsu_req_t                req_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lid_busy_q <= '0;
      lid_sent_q <= '0;
      lid_slot_q <= '0;
      lid_k_q <= '0;
      req_held_q <= 1'b0;
      req_held_direct_q <= 1'b0;
      req_last_q <= '0;
    end else begin
      req_held_q <= req_valid_i && !req_ready;
      req_held_direct_q <= req_valid_i && !req_ready && req_direct;
      req_last_q <= req;
      for (int l = 0; l < LoadIds; l++) begin
        if ((mem_rsp_valid_i && mem_rsp_lid_i == lid_t'(l)) ||
            (lid_drop_valid && lid_drop == lid_t'(l))) begin
          lid_busy_q[l] <= 1'b0;
          lid_sent_q[l] <= 1'b0;
        end
        if (mem_req_valid && mem_req_ready_i && !mem_req.store && mem_req.lid == lid_t'(l)) begin
          lid_sent_q[l] <= 1'b1;
        end
        if (req_valid_i && req_ready && !req.store && req.lid == lid_t'(l)) begin
          lid_busy_q[l] <= 1'b1;
          lid_slot_q[l] <= req.slot;
          lid_k_q[l] <= req.first_k;
        end
      end
    end
  end

  always_comb begin
    loads_out = '0;
    rsp_err_slot = '0;
    rsp_err_k = '0;
    for (int l = 0; l < LoadIds; l++) begin
      if (lid_busy_q[l]) loads_out[lid_slot_q[l]] = 1'b1;
      if (mem_rsp_lid_i == lid_t'(l)) begin
        rsp_err_slot = lid_slot_q[l];
        rsp_err_k = lid_k_q[l];
      end
    end
  end

  // core, issue and load path contracts
  logic commit_older_open;
  logic req_past_fault;
  logic held_past_fault;

  always_comb begin
    commit_older_open = 1'b0;
    for (int s = 0; s < LsuSlots; s++) begin
      if (slots[s].valid && !slots[s].killed && !retired_q[s] && !slots[s].committed &&
          (tag_t'(s) - dut_queue.head_q) < (commit_tag_i - dut_queue.head_q)) begin
        commit_older_open = 1'b1;
      end
    end

    // Issue checks a request against the response errors and its own denies in every cycle
    // it offers it, except a load that waits at the memory port.
    req_past_fault = u_props.fault_seen_q[req_slot_i] &&
        req.first_k >= u_props.fault_seen_k_q[req_slot_i];
    held_past_fault = u_props.fault_seen_q[req_last_q.slot] &&
        req_last_q.first_k >= u_props.fault_seen_k_q[req_last_q.slot];

    if (!started_q) assume (!rst_ni);

    if (rst_ni) begin
      if (instr_valid_i) assume (((4'(instr_nf_i) + 4'd1) << instr_emul_i) <= 4'd8);

      if (commit_valid_i) begin
        assume (slots[commit_tag_i].valid && !slots[commit_tag_i].killed &&
                !retired_q[commit_tag_i] && !slots[commit_tag_i].committed && !commit_older_open);
      end
      if (kill_valid_i) begin
        assume (slots[kill_tag_i].valid && !slots[kill_tag_i].killed &&
                !retired_q[kill_tag_i] && !slots[kill_tag_i].committed);
      end
      if (commit_valid_i && kill_valid_i) begin
        assume ((commit_tag_i - dut_queue.head_q) < (kill_tag_i - dut_queue.head_q));
      end

      if (beat_first_i) begin
        assume (slots[beat_first_slot_i].valid && !beat_q[beat_first_slot_i] && !first_hold);
      end
      // Issue passes the record only once it holds no request of the slot.
      if (rec_valid_i) begin
        assume (slots[rec_tag_i].valid && !rec_q[rec_tag_i] &&
                !(req_valid_i && req_slot_i == rec_tag_i));
      end

      if (req_held_q && (req_held_direct_q || !held_past_fault)) begin
        assume (req_valid_i && req == req_last_q);
      end
      if (req_valid_i) begin
        assume (slots[req_slot_i].valid && beat_q[req_slot_i] && !rec_q[req_slot_i] &&
                u_props.ord_seen_q[req_slot_i] && req_store_i == slot_instr[req_slot_i].store);
        if (!req_store_i) assume (32'(req_lid_i) < LoadIds && !lid_busy_q[req_lid_i]);
        if (!req_held_direct_q) assume (!req_past_fault);
      end
      // Issue faults or cuts its own request at a deny, so a request that it offers in that
      // cycle has no field at or above the deny, unless it is a load held at the memory port.
      if (deny_valid_i) begin
        assume (slots[deny_slot_i].valid);
        if (req_valid_i && !req_held_direct_q && req_slot_i == deny_slot_i) begin
          assume (req.first_k < elem_idx_t'(deny_k_i) &&
                  dut_store.take_span.last_k < elem_idx_t'(deny_k_i));
        end
      end

      for (int s = 0; s < LsuSlots; s++) begin
        if (ld_idle_i[s]) assume (!loads_out[s]);
      end
      if (mem_rsp_valid_i) begin
        assume (32'(mem_rsp_lid_i) < LoadIds && lid_sent_q[mem_rsp_lid_i]);
      end
    end
  end

  // induction helpers, tying the store path's requests and the queue to the checker
  localparam int unsigned Held = 5;

  logic      [Held-1:0] held_valid;
  tag_t      [Held-1:0] held_slot;
  logic      [Held-1:0] held_store;
  lid_t      [Held-1:0] held_lid;
  elem_idx_t [Held-1:0] held_k;
  logic      [Held-1:0] held_cut;
  logic      [Held-1:0] held_offered;
  logic      [Held-1:0] held_gone;
  logic      [     2:0] held_count;
  logic                 list_ok;
  logic                 queue_ok;
  logic                 path_ok;
  logic                 lids_ok;
  logic                 cut_ok;

  always_comb begin
    held_valid = '0;
    held_slot = '0;
    held_store = '0;
    held_lid = '0;
    held_k = '0;
    held_cut = '0;
    held_offered = '0;
    held_count = '0;
    for (int e = 0; e < 3; e++) begin
      if (dut_store.out_valid_q[e] || dut_store.out_open_q[e]) begin
        held_slot[held_count] = dut_store.out_q[e].slot;
        held_store[held_count] = dut_store.out_q[e].store;
        held_lid[held_count] = dut_store.out_q[e].lid;
        held_k[held_count] = dut_store.out_q[e].span.first_k;
        held_cut[held_count] = dut_store.out_cut_q[e];
        held_offered[held_count] = e == 0 && dut_store.out_valid_q[0] && dut_store.out_offered_q;
        held_count = held_count + 3'd1;
      end
    end
    if (dut_store.s2_valid_q && dut_store.s2_first_q) begin
      held_slot[held_count] = dut_store.s2_slot_q;
      held_store[held_count] = dut_store.s2_store_q;
      held_lid[held_count] = dut_store.s2_lid_q;
      held_k[held_count] = dut_store.s2_span_q.first_k;
      held_cut[held_count] = dut_store.s2_cut_q;
      held_count = held_count + 3'd1;
    end
    if (dut_store.s1_valid_q && dut_store.s1_first_q) begin
      held_slot[held_count] = dut_store.s1_req_q.slot;
      held_store[held_count] = dut_store.s1_req_q.store;
      held_lid[held_count] = dut_store.s1_req_q.lid;
      held_k[held_count] = dut_store.s1_span_q.first_k;
      held_cut[held_count] = dut_store.s1_cut_q;
      held_count = held_count + 3'd1;
    end
    for (int i = 0; i < Held; i++) begin
      held_valid[i] = 3'(i) < held_count;
      held_gone[i]  = (slots[held_slot[i]].killed || held_cut[i]) && !held_offered[i];
    end

    // the checker's list is the store path's, less a run of dropped requests at its head
    list_ok = 1'b0;
    for (int k = 0; k <= Held; k++) begin
      logic match;
      match = 32'(held_count) == k + 32'(u_props.count_q);
      for (int i = 0; i < Held; i++) begin
        if (i < k && held_valid[i]) match = match && held_gone[i];
        if (i >= k && held_valid[i]) begin
          match = match &&
              u_props.slot_q[u_props.head_q+3'(i-k)] == held_slot[i] &&
              u_props.store_q[u_props.head_q+3'(i-k)] == held_store[i] &&
              (held_store[i] || u_props.lid_q[u_props.head_q+3'(i-k)] == held_lid[i]) &&
              u_props.first_k_q[u_props.head_q+3'(i-k)] == held_k[i] &&
              u_props.cut_q[u_props.head_q+3'(i-k)] == held_cut[i] &&
              !u_props.stale_q[u_props.head_q+3'(i-k)] &&
              u_props.offered_q[u_props.head_q+3'(i-k)] == held_offered[i] &&
              u_props.dead_now[u_props.head_q+3'(i-k)] == held_gone[i];
        end
      end
      if (k <= 32'(held_count)) list_ok = list_ok || match;
    end

    queue_ok = (!dut_queue.cpl_valid_q || (dut_queue.cpl_sent_q[dut_queue.cpl_q.tag] &&
        dut_queue.valid_q[dut_queue.cpl_q.tag] && !dut_queue.retired_q[dut_queue.cpl_q.tag])) &&
        retired_q == dut_queue.retired_q && beat_q == dut_queue.beat_q && rec_q == dut_queue.rec_q;
    for (int s = 0; s < LsuSlots; s++) begin
      queue_ok = queue_ok && (!dut_queue.valid_q[s] ||
          ((!dut_queue.retired_q[s] || dut_queue.cpl_sent_q[s]) &&
           (!dut_queue.cpl_sent_q[s] || dut_queue.rec_q[s]) &&
           (!dut_queue.cpl_sent_q[s] || dut_queue.retired_q[s] ||
            (dut_queue.cpl_valid_q && dut_queue.cpl_q.tag == tag_t'(s)))));
    end

    path_ok = (!dut_store.out_offered_q || dut_store.out_valid_q[0]) &&
        3'(dut_store.out_count) + 3'(dut_store.s2_valid_q && dut_store.s2_first_q) <= 3'd3 &&
        (!dut_store.s2_valid_q || !dut_store.s2_first_q || dut_store.out_open_q == '0) &&
        (dut_store.out_open_q == '0 ||
         dut_store.out_open_q == (3'b001 << (dut_store.out_count - 2'd1))) &&
        (!dut_store.s2_valid_q || dut_store.s2_first_q ||
         dut_store.out_open_q[dut_store.out_count-2'd1]) &&
        (!dut_store.s2_valid_q || dut_store.s2_last_q ||
         (dut_store.s1_valid_q && !dut_store.s1_first_q)) &&
        (!dut_store.s1_valid_q || dut_store.s1_first_q ||
         (dut_store.s2_valid_q && !dut_store.s2_last_q) || dut_store.out_open_q != '0) &&
        (!dut_store.s1_valid_q || dut_store.s1_first_q || !dut_store.s2_valid_q ||
         dut_store.s2_first_q || dut_store.out_open_q != '0) &&
        (dut_store.out_open_q == '0 || (dut_store.s1_valid_q && !dut_store.s1_first_q) ||
         (dut_store.s2_valid_q && !dut_store.s2_first_q));
    for (int e = 1; e < 3; e++) begin
      path_ok = path_ok && (!(dut_store.out_valid_q[e] || dut_store.out_open_q[e]) ||
                            dut_store.out_valid_q[e-1]);
    end
    for (int e = 0; e < 3; e++) begin
      path_ok = path_ok && !(dut_store.out_valid_q[e] && dut_store.out_open_q[e]);
    end
    // a request in flight between passes belongs to the one that s1 still holds
    if (dut_store.s1_valid_q && !dut_store.s1_first_q) begin
      if (dut_store.s2_valid_q && !dut_store.s2_last_q) begin
        path_ok = path_ok && dut_store.s2_slot_q == dut_store.s1_req_q.slot &&
            dut_store.s2_store_q == dut_store.s1_req_q.store &&
            dut_store.s2_lid_q == dut_store.s1_req_q.lid &&
            dut_store.s2_span_q.first_k == dut_store.s1_span_q.first_k &&
            dut_store.s2_cut_q == dut_store.s1_cut_q;
      end
      if (dut_store.out_open_q != '0) begin
        path_ok = path_ok &&
            dut_store.out_q[dut_store.out_count-2'd1].slot == dut_store.s1_req_q.slot &&
            dut_store.out_q[dut_store.out_count-2'd1].store == dut_store.s1_req_q.store &&
            dut_store.out_q[dut_store.out_count-2'd1].lid == dut_store.s1_req_q.lid &&
            dut_store.out_q[dut_store.out_count-2'd1].span.first_k ==
            dut_store.s1_span_q.first_k &&
            dut_store.out_cut_q[dut_store.out_count-2'd1] == dut_store.s1_cut_q;
      end
    end
    // and a later pass joins the open entry of its own request
    if (dut_store.s2_valid_q && !dut_store.s2_first_q) begin
      path_ok = path_ok &&
          dut_store.out_q[dut_store.out_count-2'd1].slot == dut_store.s2_slot_q &&
          dut_store.out_q[dut_store.out_count-2'd1].span.first_k == dut_store.s2_span_q.first_k &&
          dut_store.out_cut_q[dut_store.out_count-2'd1] == dut_store.s2_cut_q;
    end

    lids_ok = 1'b1;
    for (int i = 0; i < Held; i++) begin
      if (held_valid[i]) begin
        lids_ok = lids_ok && u_props.ord_seen_q[held_slot[i]] && slots[held_slot[i]].valid &&
            !dut_queue.cpl_sent_q[held_slot[i]] &&
            held_store[i] == slot_instr[held_slot[i]].store;
        if (!held_store[i]) begin
          lids_ok = lids_ok && 32'(held_lid[i]) < LoadIds && lid_busy_q[held_lid[i]] &&
              !lid_sent_q[held_lid[i]] && lid_slot_q[held_lid[i]] == held_slot[i] &&
              lid_k_q[held_lid[i]] == held_k[i];
          for (int j = 0; j < Held; j++) begin
            if (j != i && held_valid[j] && !held_store[j]) begin
              lids_ok = lids_ok && held_lid[j] != held_lid[i];
            end
          end
        end
      end
    end
    for (int l = 0; l < LoadIds; l++) begin
      lids_ok = lids_ok && (!lid_sent_q[l] || (lid_busy_q[l] &&
          u_props.sent_slot_q[l] == lid_slot_q[l] && u_props.sent_k_q[l] == lid_k_q[l]));
    end

    // every request in the checker's list at or above a fault of its slot is cut
    cut_ok = 1'b1;
    for (int i = 0; i < 8; i++) begin
      logic [2:0] e;
      e = u_props.head_q + 3'(i);
      if (4'(i) < u_props.count_q && !u_props.stale_q[e] &&
          u_props.fault_seen_q[u_props.slot_q[e]] &&
          u_props.first_k_q[e] >= u_props.fault_seen_k_q[u_props.slot_q[e]]) begin
        cut_ok = cut_ok && u_props.cut_q[e];
      end
    end
  end

  list_a :
  assert property (@(posedge clk_i) !rst_ni || list_ok);
  queue_a :
  assert property (@(posedge clk_i) !rst_ni || queue_ok);
  path_a :
  assert property (@(posedge clk_i) !rst_ni || path_ok);
  lids_a :
  assert property (@(posedge clk_i) !rst_ni || lids_ok);
  cut_a :
  assert property (@(posedge clk_i) !rst_ni || cut_ok);

  // cases the environment must reach
  tag_mask_t used_q;
  tag_mask_t reused_q;
  logic      stored_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q   <= '0;
      reused_q <= '0;
      stored_q <= 1'b0;
    end else begin
      if (mem_req_valid && mem_req_ready_i && mem_req.store) stored_q <= 1'b1;
      if (instr_valid_i && instr_ready) begin
        used_q[instr_tag]   <= 1'b1;
        reused_q[instr_tag] <= used_q[instr_tag];
      end
    end
  end

  store_req_c :
  cover property (@(posedge clk_i) rst_ni && mem_req_valid && mem_req_ready_i && mem_req.store);
  load_req_c :
  cover property (@(posedge clk_i) rst_ni && mem_req_valid && mem_req_ready_i && !mem_req.store);
  direct_after_store_c :
  cover property (@(posedge clk_i) rst_ni && req_valid_i && req_direct && mem_req_ready_i &&
      stored_q);
  queued_load_c :
  cover property (@(posedge clk_i) rst_ni && mem_req_valid && mem_req_ready_i && !mem_req.store &&
      !(req_valid_i && req_direct));
  killed_held_c :
  cover property (@(posedge clk_i) rst_ni && mem_req_valid && u_props.owner_found &&
      slots[u_props.slot_q[u_props.owner]].killed);
  drop_c :
  cover property (@(posedge clk_i) rst_ni && lid_drop_valid);
  reused_c :
  cover property (@(posedge clk_i) rst_ni && mem_req_valid && mem_req_ready_i &&
      u_props.owner_found && reused_q[u_props.slot_q[u_props.owner]]);
  cut_drop_c :
  cover property (@(posedge clk_i) rst_ni && lid_drop_valid &&
      !slots[dut_store.out_q[0].slot].killed);
  deny_drop_c :
  cover property (@(posedge clk_i) rst_ni && dut_store.out_drop && dut_store.out_q[0].store);
  deny_trim_c :
  cover property (@(posedge clk_i) rst_ni && (dut_store.out_trim & dut_store.out_valid_q) != '0);
  deny_take_c :
  cover property (@(posedge clk_i) rst_ni && deny_valid_i && dut_store.req_take &&
      req_slot_i == deny_slot_i);
  cut_offered_c :
  cover property (@(posedge clk_i) rst_ni && mem_req_valid && !mem_req_ready_i &&
      dut_store.out_valid_q[0] && dut_store.out_offered_q && dut_store.out_cut_q[0]);

  // outputs that no property reads
  logic unused;
  assign unused = ^{ord_pending, alloc_valid, alloc_slot, free_valid, free_slot, tval_req_valid,
                    tval_req_slot, tval_req_vreg, buf_rd_en, buf_rd_slot, cpl};

endmodule
