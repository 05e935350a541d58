module cvt_lsu_commit_formal
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter int unsigned EvlBits  = 5,
    parameter int unsigned AddrBits = 6
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     instr_valid_i,
    input lsu_form_e                instr_form_i,
    input logic                     instr_store_i,
    input logic                     instr_fof_i,
    input logic      [         2:0] instr_nf_i,
    input logic      [         1:0] instr_eew_i,
    input logic      [         1:0] instr_idx_eew_i,
    input logic      [         1:0] instr_emul_i,
    input logic      [         1:0] instr_idx_emul_i,
    input logic                     instr_masked_i,
    input logic      [ EvlBits-1:0] instr_evl_i,
    input logic      [ EvlBits-1:0] instr_vstart_i,
    input logic      [AddrBits-1:0] instr_base_i,
    input logic      [AddrBits-1:0] instr_stride_i,

    input logic commit_valid_i,
    input tag_t commit_tag_i,
    input logic kill_valid_i,
    input tag_t kill_tag_i,
    input logic cpl_ready_i,

    input tag_mask_t                     mask_valid_i,
    input logic      [LsuSlots-1:0][7:0] mask_bits_i,
    input logic                          idx_valid_i,
    input tag_t                          idx_slot_i,
    input reg_idx_t                      idx_vreg_i,
    input logic      [         7:0]      idx_byte_i,
    input logic                          elem_ready_i,

    input logic                   rec_valid_i,
    input tag_t                   rec_tag_i,
    input outcome_e               rec_outcome_i,
    input logic     [EvlBits-1:0] rec_idx_i,
    input logic                   fault_valid_i,
    input tag_t                   fault_slot_i,
    input logic     [EvlBits-1:0] fault_k_i,

    input tag_mask_t ld_idle_i,
    input tag_mask_t st_busy_i,
    input tag_mask_t op_busy_i
);

  lsu_instr_t                instr;
  logic                      instr_ready;
  tag_t                      instr_tag;
  logic                      cpl_valid;
  lsu_cpl_t                  cpl;
  tag_mask_t                 ord_pending;
  logic                      alloc_valid;
  tag_t                      alloc_slot;
  logic                      free_valid;
  tag_t                      free_slot;
  lsu_slot_t  [LsuSlots-1:0] slots;
  lsu_instr_t [LsuSlots-1:0] slot_instr;
  logic                      first_hold;
  fault_t                    rec;
  lsu_fault_t                fault;
  logic                      tval_req_valid;
  tag_t                      tval_req_slot;
  reg_idx_t                  tval_req_vreg;

  vreg_t      [LsuSlots-1:0] mask;
  lsu_index_t                idx;
  logic                      idx_pop;
  logic                      elem_valid;
  elem_req_t                 elem;
  logic                      beat_first;
  tag_t                      beat_first_slot;
  tag_mask_t                 agu_idle;
  logic                      agu_fault_valid;
  lsu_fault_t                agu_fault;

  // narrow fields, the rest held at zero
  always_comb begin
    instr = '0;
    instr.form = instr_form_i;
    instr.store = instr_store_i;
    instr.fof = instr_fof_i;
    instr.nf = instr_nf_i;
    instr.eew = instr_eew_i;
    instr.idx_eew = instr_idx_eew_i;
    instr.emul = instr_emul_i;
    instr.idx_emul = instr_idx_emul_i;
    instr.masked = instr_masked_i;
    instr.evl = evl_t'(instr_evl_i);
    instr.vstart = elem_idx_t'(instr_vstart_i);
    instr.base = va_t'(instr_base_i);
    instr.stride = va_t'(instr_stride_i);

    for (int s = 0; s < LsuSlots; s++) begin
      for (int b = 0; b < VlenBits; b++) begin
        mask[s][b] = mask_bits_i[s][b%8];
      end
    end

    idx = '0;
    idx.slot = idx_slot_i;
    idx.vreg = idx_vreg_i;
    for (int b = 0; b < VlenBytes; b++) begin
      idx.data[b*8+:8] = idx_byte_i;
    end

    rec = '0;
    rec.tag = rec_tag_i;
    rec.outcome = rec_outcome_i;
    rec.cause = CauseLoadPage;
    rec.idx = elem_idx_t'(rec_idx_i);

    fault = '0;
    fault.slot = fault_slot_i;
    fault.k = elem_idx_t'(fault_k_i);
    fault.cause = LsuCauseLoadAccess;
    fault.tval_valid = 1'b1;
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
      .beat_first_i     (beat_first),
      .beat_first_slot_i(beat_first_slot),
      .agu_idle_i       (agu_idle),
      .agu_fault_valid_i(agu_fault_valid),
      .agu_fault_i      (agu_fault),
      .rec_valid_i      (rec_valid_i),
      .rec_i            (rec),
      .iss_fault_valid_i(fault_valid_i),
      .iss_fault_i      (fault),
      .ld_fault_valid_i (1'b0),
      .ld_fault_i       ('0),
      .ld_idle_i        (ld_idle_i),
      .st_busy_i        (st_busy_i),
      .op_busy_i        (op_busy_i),
      .tval_req_valid_o (tval_req_valid),
      .tval_req_slot_o  (tval_req_slot),
      .tval_req_vreg_o  (tval_req_vreg),
      .tval_req_ready_i (1'b1),
      .tval_rsp_valid_i (1'b0),
      .tval_rsp_i       ('0)
  );

  cvt_lsu_agu dut_agu (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid),
      .alloc_slot_i     (alloc_slot),
      .slot_i           (slots),
      .slot_instr_i     (slot_instr),
      .first_hold_i     (first_hold),
      .mask_i           (mask),
      .mask_valid_i     (mask_valid_i),
      .idx_valid_i      (idx_valid_i),
      .idx_i            (idx),
      .idx_pop_o        (idx_pop),
      .elem_valid_o     (elem_valid),
      .elem_o           (elem),
      .elem_ready_i     (elem_ready_i),
      .beat_first_o     (beat_first),
      .beat_first_slot_o(beat_first_slot),
      .agu_idle_o       (agu_idle),
      .agu_fault_valid_o(agu_fault_valid),
      .agu_fault_o      (agu_fault)
  );

  cvt_lsu_commit_props u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .instr_valid_i (instr_valid_i),
      .instr_store_i (instr.store),
      .instr_ready_o (instr_ready),
      .instr_tag_o   (instr_tag),
      .commit_valid_i(commit_valid_i),
      .commit_tag_i  (commit_tag_i),
      .elem_valid_o  (elem_valid),
      .elem_tag_o    (elem.tag),
      .elem_store_o  (elem.store)
  );

  // the formal flow starts this register from its declared value, so reset comes first
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // instructions as the core and translation see them
  tag_mask_t retired_q;
  tag_mask_t offered_q;
  tag_mask_t ended_q;
  tag_mask_t rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q <= '0;
      offered_q <= '0;
      ended_q <= '0;
      rec_q <= '0;
    end else begin
      if (cpl_valid) offered_q[cpl.tag] <= 1'b1;
      if (cpl_valid && cpl_ready_i) retired_q[cpl.tag] <= 1'b1;
      if (elem_valid && elem_ready_i && elem.last) ended_q[elem.tag] <= 1'b1;
      if (rec_valid_i) rec_q[rec_tag_i] <= 1'b1;
      if (instr_valid_i && instr_ready) begin
        retired_q[instr_tag] <= 1'b0;
        offered_q[instr_tag] <= 1'b0;
        ended_q[instr_tag] <= 1'b0;
        rec_q[instr_tag] <= 1'b0;
      end
    end
  end

  // core, translation and operand contracts
  logic commit_older_open;

  always_comb begin
    commit_older_open = 1'b0;
    for (int s = 0; s < LsuSlots; s++) begin
      if (slots[s].valid && !slots[s].killed && !retired_q[s] && !slots[s].committed &&
          (tag_t'(s) - dut_queue.head_q) < (commit_tag_i - dut_queue.head_q)) begin
        commit_older_open = 1'b1;
      end
    end

    if (!started_q) assume (!rst_ni);

    if (rst_ni) begin
      if (instr_valid_i) begin
        assume (((4'(instr_nf_i) + 4'd1) << instr_emul_i) <= 4'd8);
        assume ((32'(instr_evl_i) << instr_eew_i) <= (32'd64 << instr_emul_i));
        assume (instr_form_i inside {FormUnit, FormStrided} ||
                (32'(instr_evl_i) << instr_idx_eew_i) <= (32'd64 << instr_idx_emul_i));
        assume (!(instr_fof_i && (instr_store_i || instr_form_i != FormUnit)));
      end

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

      // Translation sends the record once the instruction's last beat is taken.
      if (rec_valid_i) assume (slots[rec_tag_i].valid && ended_q[rec_tag_i] && !rec_q[rec_tag_i]);
      if (fault_valid_i) begin
        assume (slots[fault_slot_i].valid && !offered_q[fault_slot_i] &&
                !(cpl_valid && cpl.tag == fault_slot_i));
      end
    end
  end

  // induction helpers, tying the address generator's stages and the queue to the checker
  tag_mask_t agu_holds;
  tag_mask_t agu_open;
  logic      queue_ok;
  tag_mask_t stage_ok;

  always_comb begin
    agu_holds = '0;
    agu_open  = '0;
    if (elem_valid) begin
      agu_holds[elem.tag] = 1'b1;
      agu_open[elem.tag]  = 1'b1;
    end
    if (dut_agu.a_valid_q) begin
      agu_holds[dut_agu.a_q.slot] = 1'b1;
      if (!dut_agu.closed_q[dut_agu.a_q.slot]) agu_open[dut_agu.a_q.slot] = 1'b1;
    end
    if (dut_agu.ctx_valid_q && !dut_agu.gen_done_q) begin
      agu_holds[dut_agu.ctx_q.slot] = 1'b1;
      if (!dut_agu.closed_q[dut_agu.ctx_q.slot]) agu_open[dut_agu.ctx_q.slot] = 1'b1;
    end

    queue_ok = (!dut_agu.u_setup.setup_valid_q || !dut_agu.u_setup.prep_valid_q ||
         dut_agu.u_setup.setup_q.slot != dut_agu.u_setup.prep_q.slot) &&
        (!dut_queue.cpl_valid_q || (dut_queue.cpl_sent_q[dut_queue.cpl_q.tag] &&
         dut_queue.valid_q[dut_queue.cpl_q.tag] && !dut_queue.retired_q[dut_queue.cpl_q.tag]));
    for (int s = 0; s < LsuSlots; s++) begin
      queue_ok = queue_ok && u_props.store_q[s] == slot_instr[s].store &&
          dut_queue.committed_q[s] == (dut_queue.valid_q[s] && u_props.committed_q[s]) &&
          (!dut_queue.valid_q[s] ||
           ((!dut_queue.rec_q[s] || ended_q[s]) &&
            (!dut_queue.retired_q[s] || dut_queue.cpl_sent_q[s]) &&
            (!dut_queue.cpl_sent_q[s] || dut_queue.rec_q[s]) &&
            (!dut_queue.cpl_sent_q[s] || dut_queue.retired_q[s] ||
             (dut_queue.cpl_valid_q && dut_queue.cpl_q.tag == tag_t'(s)))));
    end

    for (int s = 0; s < LsuSlots; s++) begin
      logic pending;
      logic setup_here;
      pending = alloc_valid && alloc_slot == tag_t'(s);
      setup_here = (dut_agu.u_setup.setup_valid_q && dut_agu.u_setup.setup_q.slot == tag_t'(s)) ||
          (dut_agu.u_setup.prep_valid_q && dut_agu.u_setup.prep_q.slot == tag_t'(s));
      stage_ok[s] = 1'b1;
      if (agu_holds[s]) begin
        stage_ok[s] = stage_ok[s] && slots[s].valid && !pending && !dut_queue.rec_q[s] &&
            !dut_agu.done_q[s] && dut_agu.u_setup.setup_seen_q[s] && !setup_here;
      end
      if (agu_open[s]) begin
        stage_ok[s] = stage_ok[s] && !ended_q[s];
      end
      if (elem_valid && elem.tag == tag_t'(s)) begin
        stage_ok[s] = stage_ok[s] && elem.store == slot_instr[s].store &&
            dut_agu.offered_q[s] && (!elem.last || dut_agu.closed_q[s]);
      end
      if (slots[s].valid && !pending && ended_q[s]) begin
        stage_ok[s] = stage_ok[s] && dut_agu.closed_q[s];
      end
      if (dut_agu.a_valid_q && dut_agu.a_q.slot == tag_t'(s)) begin
        stage_ok[s] = stage_ok[s] && dut_agu.a_q.store == slot_instr[s].store &&
            (!dut_agu.a_q.last || !dut_agu.ctx_valid_q || dut_agu.gen_done_q ||
             dut_agu.ctx_q.slot != tag_t'(s));
      end
      if (dut_agu.ctx_valid_q && !dut_agu.gen_done_q && dut_agu.ctx_q.slot == tag_t'(s)) begin
        stage_ok[s] = stage_ok[s] && dut_agu.ctx_ins_q.store == slot_instr[s].store;
      end
      if (setup_here) begin
        stage_ok[s] = stage_ok[s] && slots[s].valid && !ended_q[s] && !pending &&
            !dut_agu.offered_q[s] && !dut_agu.done_q[s] && dut_agu.u_setup.setup_seen_q[s];
      end
      if (slots[s].valid && !pending &&
          (dut_agu.offered_q[s] || ended_q[s] || dut_agu.done_q[s])) begin
        stage_ok[s] = stage_ok[s] && dut_agu.u_setup.setup_seen_q[s];
      end
      if (slots[s].valid && !pending && dut_agu.offered_q[s] && slot_instr[s].store) begin
        stage_ok[s] = stage_ok[s] && slots[s].committed;
      end
    end
  end

  queue_a :
  assert property (@(posedge clk_i) !rst_ni || queue_ok);
  stage_a :
  assert property (@(posedge clk_i) !rst_ni || &stage_ok);

  // cases the environment must reach
  tag_mask_t used_q;
  tag_mask_t reused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q   <= '0;
      reused_q <= '0;
    end else if (instr_valid_i && instr_ready) begin
      used_q[instr_tag]   <= 1'b1;
      reused_q[instr_tag] <= used_q[instr_tag];
    end
  end

  store_beat_c :
  cover property (@(posedge clk_i) rst_ni && elem_valid && elem_ready_i && elem.store);
  store_reused_c :
  cover property (@(posedge clk_i) rst_ni && elem_valid && elem_ready_i && elem.store &&
      reused_q[elem.tag]);
  indexed_store_c :
  cover property (@(posedge clk_i) rst_ni && elem_valid && elem.store &&
      slot_instr[elem.tag].form == FormIdxOrd);

  // outputs that no property reads
  logic unused;
  assign unused = ^{ord_pending, free_valid, free_slot, tval_req_valid, tval_req_slot,
                    tval_req_vreg, idx_pop, elem};

endmodule
