module cvt_lsu_queue_formal
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter int unsigned KeyBits = 3,
    parameter int unsigned AddrBits = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                instr_valid_i,
    input lsu_form_e           instr_form_i,
    input logic                instr_store_i,
    input logic                instr_fof_i,
    input logic [         2:0] instr_nf_i,
    input logic [         1:0] instr_eew_i,
    input logic [         1:0] instr_idx_eew_i,
    input logic [AddrBits-1:0] instr_base_i,
    input logic [AddrBits-1:0] instr_stride_i,

    input logic commit_valid_i,
    input tag_t commit_tag_i,
    input logic kill_valid_i,
    input tag_t kill_tag_i,
    input logic cpl_ready_i,

    input logic      beat_first_i,
    input tag_t      beat_first_slot_i,
    input tag_mask_t agu_idle_i,

    input logic       [           2:0] fault_valid_i,
    input tag_t       [           2:0] fault_slot_i,
    input logic       [2:0][KeyBits-1:0] fault_k_i,
    input logic       [           2:0] fault_part2_i,
    input lsu_cause_e [           2:0] fault_cause_i,
    input logic       [           2:0] fault_tval_valid_i,
    input logic       [2:0][AddrBits-1:0] fault_tval_i,

    input logic                rec_valid_i,
    input tag_t                rec_tag_i,
    input outcome_e            rec_outcome_i,
    input cause_e              rec_cause_i,
    input logic [KeyBits-1:0]  rec_idx_i,
    input logic [AddrBits-1:0] rec_tval_i,

    input tag_mask_t ld_idle_i,
    input tag_mask_t st_busy_i,
    input tag_mask_t op_busy_i,

    input logic        tval_req_ready_i,
    input logic        tval_rsp_valid_i,
    input logic [15:0] tval_rsp_i
);

  localparam int unsigned Agu = 0;
  localparam int unsigned Iss = 1;
  localparam int unsigned Ld = 2;

  lsu_instr_t                     instr;
  logic                           instr_ready;
  tag_t                           instr_tag;
  logic                           cpl_valid;
  lsu_cpl_t                       cpl;
  tag_mask_t                      ord_pending;
  logic                           alloc_valid;
  tag_t                           alloc_slot;
  logic                           free_valid;
  tag_t                           free_slot;
  lsu_slot_t  [LsuSlots-1:0]      slots;
  lsu_instr_t [LsuSlots-1:0]      slot_instr;
  logic                           first_hold;
  lsu_fault_t [           2:0]    faults;
  fault_t                         rec;
  logic                           tval_req_valid;
  tag_t                           tval_req_slot;
  reg_idx_t                       tval_req_vreg;

  // narrow fields, the rest held at zero
  always_comb begin
    instr = '0;
    instr.form = instr_form_i;
    instr.store = instr_store_i;
    instr.fof = instr_fof_i;
    instr.nf = instr_nf_i;
    instr.eew = instr_eew_i;
    instr.idx_eew = instr_idx_eew_i;
    instr.base = va_t'(instr_base_i);
    instr.stride = va_t'(instr_stride_i);

    for (int i = 0; i < 3; i++) begin
      faults[i] = '0;
      faults[i].slot = fault_slot_i[i];
      faults[i].k = elem_idx_t'(fault_k_i[i]);
      faults[i].cause = fault_cause_i[i];
      faults[i].part2 = fault_part2_i[i];
      faults[i].tval_valid = fault_tval_valid_i[i];
      faults[i].tval = va_t'(fault_tval_i[i]);
    end

    rec = '0;
    rec.tag = rec_tag_i;
    rec.outcome = rec_outcome_i;
    rec.cause = rec_cause_i;
    rec.idx = elem_idx_t'(rec_idx_i);
    rec.tval = va_t'(rec_tval_i);
  end

  cvt_lsu_queue dut (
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
      .agu_fault_valid_i(fault_valid_i[Agu]),
      .agu_fault_i      (faults[Agu]),
      .rec_valid_i      (rec_valid_i),
      .rec_i            (rec),
      .iss_fault_valid_i(fault_valid_i[Iss]),
      .iss_fault_i      (faults[Iss]),
      .ld_fault_valid_i (fault_valid_i[Ld]),
      .ld_fault_i       (faults[Ld]),
      .ld_idle_i        (ld_idle_i),
      .st_busy_i        (st_busy_i),
      .op_busy_i        (op_busy_i),
      .tval_req_valid_o (tval_req_valid),
      .tval_req_slot_o  (tval_req_slot),
      .tval_req_vreg_o  (tval_req_vreg),
      .tval_req_ready_i (tval_req_ready_i),
      .tval_rsp_valid_i (tval_rsp_valid_i),
      .tval_rsp_i       (vreg_t'(tval_rsp_i))
  );

  cvt_lsu_queue_props u_props (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .instr_valid_i    (instr_valid_i),
      .instr_ready_o    (instr_ready),
      .instr_tag_o      (instr_tag),
      .kill_valid_i     (kill_valid_i),
      .kill_tag_i       (kill_tag_i),
      .cpl_valid_o      (cpl_valid),
      .cpl_o            (cpl),
      .cpl_ready_i      (cpl_ready_i),
      .free_valid_o     (free_valid),
      .free_slot_o      (free_slot),
      .slot_o           (slots),
      .first_hold_o     (first_hold),
      .beat_first_i     (beat_first_i),
      .beat_first_slot_i(beat_first_slot_i),
      .agu_idle_i       (agu_idle_i),
      .agu_fault_valid_i(fault_valid_i[Agu]),
      .agu_fault_i      (faults[Agu]),
      .rec_valid_i      (rec_valid_i),
      .rec_tag_i        (rec.tag),
      .rec_outcome_i    (rec.outcome),
      .rec_idx_i        (rec.idx),
      .rec_cause_i      (lsu_cause_e'(rec.cause)),
      .iss_fault_valid_i(fault_valid_i[Iss]),
      .iss_fault_i      (faults[Iss]),
      .ld_fault_valid_i (fault_valid_i[Ld]),
      .ld_fault_i       (faults[Ld]),
      .ld_idle_i        (ld_idle_i),
      .st_busy_i        (st_busy_i),
      .op_busy_i        (op_busy_i),
      .tval_req_ready_i (tval_req_ready_i),
      .ring_head        (dut.head_q),
      .ring_tail        (dut.tail_q),
      .slot_retired     (dut.retired_q),
      .slot_cpl_sent    (dut.cpl_sent_q),
      .slot_beat        (dut.beat_q),
      .slot_rec         (dut.rec_q),
      .slot_pending     (dut.pending_q),
      .slot_fault_info  (dut.fault_info_q),
      .tval_busy        (dut.tval_busy),
      .tval_slot        (dut.tval_slot)
  );

  // the formal flow starts this register from its declared value, so reset comes first
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // refetch answered only while outstanding
  logic refetch_q;
  tag_t refetch_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refetch_q <= 1'b0;
      refetch_slot_q <= '0;
    end else if (tval_req_valid && tval_req_ready_i) begin
      refetch_q <= 1'b1;
      refetch_slot_q <= tval_req_slot;
    end else if (tval_rsp_valid_i) begin
      refetch_q <= 1'b0;
    end
  end

  // core and unit contracts
  logic [LsuSlots-1:0] open_slots;
  logic                commit_older_open;

  always_comb begin
    commit_older_open = 1'b0;
    for (int s = 0; s < LsuSlots; s++) begin
      open_slots[s] = slots[s].valid && !slots[s].killed && !u_props.retired_q[s];
      if (open_slots[s] && !slots[s].committed &&
          (tag_t'(s) - dut.head_q) < (commit_tag_i - dut.head_q)) begin
        commit_older_open = 1'b1;
      end
    end

    if (!started_q) assume (!rst_ni);

    if (rst_ni) begin
      if (commit_valid_i) begin
        assume (open_slots[commit_tag_i] && !slots[commit_tag_i].committed && !commit_older_open);
      end
      if (kill_valid_i) begin
        assume (open_slots[kill_tag_i] && !slots[kill_tag_i].committed);
      end
      if (commit_valid_i && kill_valid_i) begin
        assume ((commit_tag_i - dut.head_q) < (kill_tag_i - dut.head_q));
      end

      if (beat_first_i) begin
        assume (slots[beat_first_slot_i].valid && !u_props.beat_q[beat_first_slot_i] && !first_hold);
      end
      if (rec_valid_i) begin
        assume (slots[rec_tag_i].valid && !u_props.rec_q[rec_tag_i]);
      end
      // The record is offered only once every unit is done with the slot, so no fault
      // follows it.
      for (int i = 0; i < 3; i++) begin
        if (fault_valid_i[i]) begin
          assume (slots[fault_slot_i[i]].valid && !u_props.offered_q[fault_slot_i[i]] &&
                  !(cpl_valid && cpl.tag == fault_slot_i[i]));
        end
      end

      if (tval_rsp_valid_i) assume (refetch_q);
      if (refetch_q) assume (op_busy_i[refetch_slot_q]);
    end
  end

  // cases the environment must reach
  logic wrapped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrapped_q <= 1'b0;
    end else if (instr_valid_i && instr_ready && instr_tag == tag_t'(LsuSlots - 1)) begin
      wrapped_q <= 1'b1;
    end
  end

  refetch_c :
  cover property (@(posedge clk_i) rst_ni && tval_rsp_valid_i);
  kill_beat_c :
  cover property (@(posedge clk_i) rst_ni && |(u_props.kill_hit & u_props.beat_q));
  free_killed_c :
  cover property (@(posedge clk_i) rst_ni && free_valid && slots[free_slot].killed);
  free_retiring_c :
  cover property (@(posedge clk_i) rst_ni && free_valid && cpl_valid && cpl_ready_i &&
      cpl.tag == free_slot);
  trap_record_c :
  cover property (@(posedge clk_i) rst_ni && cpl_valid && cpl_ready_i && cpl.outcome == OutcomeTrap);
  ring_wrap_c :
  cover property (@(posedge clk_i) rst_ni && wrapped_q && instr_valid_i && instr_ready &&
      instr_tag == '0);

  // outputs that no property reads
  logic unused;
  assign unused = ^{ord_pending, alloc_valid, alloc_slot, slot_instr, tval_req_vreg};

endmodule
