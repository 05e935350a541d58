module cvt_lsu_queue
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    // the ring has one slot per tag whatever the configuration
    /* verilator lint_off UNUSEDPARAM */
    parameter cvt_lsu_cfg_t Cfg = LsuDefaultCfg,
    /* verilator lint_on UNUSEDPARAM */
    parameter type instr_t = cvt_lsu_pkg::lsu_instr_t,
    parameter type cpl_t = cvt_lsu_pkg::lsu_cpl_t,
    parameter type fault_t = cvt_pkg::fault_t
) (
    input logic clk_i,
    // rst_ni also gates instr_ready_o
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic   instr_valid_i,
    input  instr_t instr_i,
    output logic   instr_ready_o,
    output tag_t   instr_tag_o,

    input logic commit_valid_i,
    input tag_t commit_tag_i,
    input logic kill_valid_i,
    input tag_t kill_tag_i,

    output logic cpl_valid_o,
    output cpl_t cpl_o,
    input  logic cpl_ready_i,

    output tag_mask_t ord_pending_o,

    output logic                     alloc_valid_o,
    output tag_t                     alloc_slot_o,
    output logic                     free_valid_o,
    output tag_t                     free_slot_o,
    output tag_t                     head_o,
    output lsu_slot_t [LsuSlots-1:0] slot_o,
    output instr_t    [LsuSlots-1:0] slot_instr_o,
    output logic                     first_hold_o,

    input logic       beat_first_i,
    input tag_t       beat_first_slot_i,
    input tag_mask_t  agu_idle_i,
    input logic       agu_fault_valid_i,
    input lsu_fault_t agu_fault_i,

    input logic       rec_valid_i,
    input fault_t     rec_i,
    input logic       iss_fault_valid_i,
    input lsu_fault_t iss_fault_i,

    input logic       ld_fault_valid_i,
    input lsu_fault_t ld_fault_i,
    input tag_mask_t  ld_idle_i,

    input tag_mask_t st_busy_i,

    input  tag_mask_t op_busy_i,
    output logic      tval_req_valid_o,
    output tag_t      tval_req_slot_o,
    output reg_idx_t  tval_req_vreg_o,
    input  logic      tval_req_ready_i,
    input  logic      tval_rsp_valid_i,
    input  vreg_t     tval_rsp_i
);

  localparam int unsigned KeyW = ElemIdxW + 1;
  localparam int unsigned NumSources = 4;

  // fault sources in tie order
  localparam int unsigned SrcAgu = 0;
  localparam int unsigned SrcIss = 1;
  localparam int unsigned SrcLd = 2;
  localparam int unsigned SrcRec = 3;

  // a fault is ordered by field index, then first part before second
  typedef logic [KeyW-1:0] key_t;

  typedef struct packed {
    key_t       key;
    lsu_cause_e cause;
    logic       tval_valid;
    va_t        tval;
  } fault_info_t;

  // slot state
  logic        [  LsuSlots-1:0]                 valid_q;
  logic        [  LsuSlots-1:0]                 committed_q;
  logic        [  LsuSlots-1:0]                 killed_q;
  logic        [  LsuSlots-1:0]                 retired_q;
  logic        [  LsuSlots-1:0]                 cpl_sent_q;
  logic        [  LsuSlots-1:0]                 beat_q;
  logic        [  LsuSlots-1:0]                 rec_q;
  logic        [  LsuSlots-1:0]                 flush_q;
  logic        [  LsuSlots-1:0]                 stop_q;
  logic        [  LsuSlots-1:0]                 fault_q;
  logic        [  LsuSlots-1:0]                 pending_q;
  fault_info_t [  LsuSlots-1:0]                 fault_info_q;
  elem_idx_t   [  LsuSlots-1:0]                 seg_q;
  instr_t      [  LsuSlots-1:0]                 instr_q;
  tag_t                                         head_q;
  tag_t                                         tail_q;

  logic        [  LsuSlots-1:0]                 valid_d;
  logic        [  LsuSlots-1:0]                 committed_d;
  logic        [  LsuSlots-1:0]                 killed_d;
  logic        [  LsuSlots-1:0]                 retired_d;
  logic        [  LsuSlots-1:0]                 cpl_sent_d;
  logic        [  LsuSlots-1:0]                 beat_d;
  logic        [  LsuSlots-1:0]                 rec_d;
  logic        [  LsuSlots-1:0]                 flush_d;
  logic        [  LsuSlots-1:0]                 stop_d;
  logic        [  LsuSlots-1:0]                 fault_d;
  logic        [  LsuSlots-1:0]                 pending_d;
  fault_info_t [  LsuSlots-1:0]                 fault_info_d;
  elem_idx_t   [  LsuSlots-1:0]                 seg_d;

  logic                                         alloc_valid_q;
  tag_t                                         alloc_slot_q;
  logic                                         cpl_valid_q;
  cpl_t                                         cpl_q;

  logic                                         instr_fire;
  logic                                         cpl_fire;
  tag_t                                         cpl_tag;
  tag_t                                         kill_age;
  logic        [  LsuSlots-1:0]                 kill_hit;
  logic                                         free_fire;
  logic                                         free_retired;
  logic                                         free_retiring;
  logic                                         free_killed;

  logic        [NumSources-1:0]                 src_valid;
  logic        [NumSources-1:0]                 src_own;
  tag_t        [NumSources-1:0]                 src_slot;
  fault_info_t [NumSources-1:0]                 src_info;
  logic        [NumSources-1:0][NumSources-1:0] src_before;
  logic        [NumSources-1:0][  LsuSlots-1:0] src_hit;
  logic        [NumSources-1:0][  LsuSlots-1:0] src_win;
  logic        [  LsuSlots-1:0]                 report_hit;

  logic        [  LsuSlots-1:0]                 cpl_ready;
  logic                                         cpl_load;
  tag_t                                         cpl_sel;
  cpl_t                                         cpl_next;

  logic                                         tval_start;
  tag_t                                         tval_start_slot;
  logic                                         tval_busy;
  tag_t                                         tval_slot;
  logic                                         tval_done;
  elem_idx_t                                    tval_done_k;
  logic                                         tval_done_part2;
  elem_idx_t                                    tval_done_seg;
  logic                                         tval_done_formed;
  va_t                                          tval_done_value;
  logic                                         tval_accept;

  // instruction port
  assign instr_ready_o = rst_ni && !valid_q[tail_q];
  assign instr_tag_o = tail_q;
  assign instr_fire = instr_valid_i && instr_ready_o;

  // kill reaches the named slot and every younger slot still in flight
  assign kill_age = kill_tag_i - head_q;
  always_comb begin
    for (int s = 0; s < LsuSlots; s++) begin
      kill_hit[s] = kill_valid_i && valid_q[s] && !retired_q[s] &&
          ((tag_t'(s) - head_q) >= kill_age);
    end
  end

  // fault sources
  always_comb begin
    src_valid[SrcAgu] = agu_fault_valid_i;
    src_own[SrcAgu] = 1'b1;
    src_slot[SrcAgu] = agu_fault_i.slot;
    src_info[SrcAgu] = '{
        key: {agu_fault_i.k, agu_fault_i.part2},
        cause: agu_fault_i.cause,
        tval_valid: agu_fault_i.tval_valid,
        tval: agu_fault_i.tval
    };

    src_valid[SrcIss] = iss_fault_valid_i;
    src_own[SrcIss] = 1'b1;
    src_slot[SrcIss] = iss_fault_i.slot;
    src_info[SrcIss] = '{
        key: {iss_fault_i.k, iss_fault_i.part2},
        cause: iss_fault_i.cause,
        tval_valid: iss_fault_i.tval_valid,
        tval: iss_fault_i.tval
    };

    src_valid[SrcLd] = ld_fault_valid_i;
    src_own[SrcLd] = 1'b1;
    src_slot[SrcLd] = ld_fault_i.slot;
    src_info[SrcLd] = '{
        key: {ld_fault_i.k, ld_fault_i.part2},
        cause: ld_fault_i.cause,
        tval_valid: ld_fault_i.tval_valid,
        tval: ld_fault_i.tval
    };

    // the record names no part, and translation squashes its field, so no other
    // source can report the same field
    src_valid[SrcRec] = rec_valid_i && (rec_i.outcome inside {OutcomeTrap, OutcomeTrim});
    src_own[SrcRec] = 1'b0;
    src_slot[SrcRec] = rec_i.tag;
    src_info[SrcRec] = '{
        key: {rec_i.idx, 1'b0},
        cause: lsu_cause_e'(rec_i.cause),
        tval_valid: 1'b1,
        tval: rec_i.tval
    };
  end

  // lowest fault per slot, every pair compared at once
  always_comb begin
    for (int a = 0; a < NumSources; a++) begin
      for (int b = 0; b < NumSources; b++) begin
        if (a < b) begin
          src_before[a][b] = src_info[a].key <= src_info[b].key;
        end else begin
          src_before[a][b] = src_info[a].key < src_info[b].key;
        end
      end
    end

    for (int a = 0; a < NumSources; a++) begin
      for (int s = 0; s < LsuSlots; s++) begin
        src_hit[a][s] = src_valid[a] && (src_slot[a] == tag_t'(s)) && valid_q[s];
      end
    end

    for (int a = 0; a < NumSources; a++) begin
      for (int s = 0; s < LsuSlots; s++) begin
        src_win[a][s] = src_hit[a][s] && (!fault_q[s] || (src_info[a].key < fault_info_q[s].key));
        for (int b = 0; b < NumSources; b++) begin
          if (b != a && src_hit[b][s] && !src_before[a][b]) begin
            src_win[a][s] = 1'b0;
          end
        end
      end
    end

    for (int s = 0; s < LsuSlots; s++) begin
      report_hit[s] = 1'b0;
      for (int a = 0; a < NumSources; a++) begin
        report_hit[s] = report_hit[s] || src_hit[a][s];
      end
    end
  end

  // tval and segment of the stored fault
  always_comb begin
    tval_start = 1'b0;
    tval_start_slot = '0;
    for (int s = LsuSlots - 1; s >= 0; s--) begin
      if (valid_q[s] && !killed_q[s] && pending_q[s] && !report_hit[s]) begin
        tval_start = 1'b1;
        tval_start_slot = tag_t'(s);
      end
    end
  end

  assign tval_accept = tval_done && valid_q[tval_slot] && pending_q[tval_slot] &&
      (fault_info_q[tval_slot].key == {tval_done_k, tval_done_part2});

  cvt_lsu_queue_tval u_tval (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_valid_i    (tval_start),
      .start_slot_i     (tval_start_slot),
      .start_k_i        (fault_info_q[tval_start_slot].key[KeyW-1:1]),
      .start_part2_i    (fault_info_q[tval_start_slot].key[0]),
      .start_form_tval_i(!fault_info_q[tval_start_slot].tval_valid),
      .start_form_i     (instr_q[tval_start_slot].form),
      .start_nf_i       (instr_q[tval_start_slot].nf),
      .start_eew_i      (instr_q[tval_start_slot].eew),
      .start_idx_eew_i  (instr_q[tval_start_slot].idx_eew),
      .start_base_i     (instr_q[tval_start_slot].base),
      .start_stride_i   (instr_q[tval_start_slot].stride),
      .killed_i         (killed_q | kill_hit),
      .op_busy_i        (op_busy_i),
      .busy_o           (tval_busy),
      .slot_o           (tval_slot),
      .done_valid_o     (tval_done),
      .done_k_o         (tval_done_k),
      .done_part2_o     (tval_done_part2),
      .done_seg_o       (tval_done_seg),
      .done_tval_valid_o(tval_done_formed),
      .done_tval_o      (tval_done_value),
      .tval_req_valid_o (tval_req_valid_o),
      .tval_req_slot_o  (tval_req_slot_o),
      .tval_req_vreg_o  (tval_req_vreg_o),
      .tval_req_ready_i (tval_req_ready_i),
      .tval_rsp_valid_i (tval_rsp_valid_i),
      .tval_rsp_i       (tval_rsp_i)
  );

  // completion record, oldest ready slot first
  assign cpl_fire = cpl_valid_o && cpl_ready_i;
  assign cpl_tag  = cpl_o.tag;

  always_comb begin
    for (int s = 0; s < LsuSlots; s++) begin
      cpl_ready[s] = valid_q[s] && !killed_q[s] && !kill_hit[s] && !cpl_sent_q[s] &&
          rec_q[s] && !pending_q[s] && !report_hit[s] &&
          (instr_q[s].store ? !st_busy_i[s] : ld_idle_i[s]);
    end

    cpl_load = 1'b0;
    cpl_sel  = '0;
    for (int age = LsuSlots - 1; age >= 0; age--) begin
      if (cpl_ready[head_q+tag_t'(age)]) begin
        cpl_load = 1'b1;
        cpl_sel  = head_q + tag_t'(age);
      end
    end
    if (cpl_valid_q) begin
      cpl_load = 1'b0;
    end

    cpl_next = '0;
    cpl_next.tag = cpl_sel;
    if (flush_q[cpl_sel]) begin
      cpl_next.outcome = OutcomeFlush;
    end else if (fault_q[cpl_sel]) begin
      if (instr_q[cpl_sel].fof && (seg_q[cpl_sel] != '0)) begin
        cpl_next.outcome = OutcomeTrim;
      end else begin
        cpl_next.outcome = OutcomeTrap;
      end
      cpl_next.cause = fault_info_q[cpl_sel].cause;
      cpl_next.tval  = fault_info_q[cpl_sel].tval;
      cpl_next.idx   = seg_q[cpl_sel];
    end else begin
      cpl_next.outcome = OutcomeComplete;
    end
  end

  // a new record is offered in the cycle its slot becomes ready and is held if not taken
  assign cpl_valid_o = cpl_valid_q || cpl_load;
  assign cpl_o = cpl_valid_q ? cpl_q : cpl_next;

  // free rule, head slot only
  // The head is freed in the cycle its record is taken, because the core may not name a
  // retired instruction again and its tag can be reused from the next cycle.
  assign free_retiring = cpl_fire && (cpl_tag == head_q);
  assign free_retired = (retired_q[head_q] || free_retiring) && !op_busy_i[head_q];
  assign free_killed = killed_q[head_q] && (!beat_q[head_q] || rec_q[head_q]) &&
      !op_busy_i[head_q] && ld_idle_i[head_q] && !st_busy_i[head_q] && agu_idle_i[head_q] &&
      !(cpl_valid_q && (cpl_q.tag == head_q));
  assign free_fire = valid_q[head_q] && (free_retired || free_killed) &&
      !(tval_busy && (tval_slot == head_q));

  assign free_valid_o = free_fire;
  assign free_slot_o = head_q;
  assign head_o = head_q;

  // slot next state
  always_comb begin
    valid_d = valid_q;
    committed_d = committed_q;
    killed_d = killed_q | kill_hit;
    retired_d = retired_q;
    cpl_sent_d = cpl_sent_q;
    beat_d = beat_q;
    rec_d = rec_q;
    flush_d = flush_q;
    stop_d = stop_q | kill_hit;
    fault_d = fault_q;
    pending_d = pending_q;
    fault_info_d = fault_info_q;
    seg_d = seg_q;

    if (commit_valid_i) begin
      committed_d[commit_tag_i] = 1'b1;
    end

    if (beat_first_i) begin
      beat_d[beat_first_slot_i] = 1'b1;
    end

    if (rec_valid_i && valid_q[rec_i.tag]) begin
      rec_d[rec_i.tag] = 1'b1;
      if (rec_i.outcome == OutcomeFlush) begin
        flush_d[rec_i.tag] = 1'b1;
      end
    end

    if (cpl_load) begin
      cpl_sent_d[cpl_sel] = 1'b1;
    end

    if (cpl_fire) begin
      retired_d[cpl_tag] = 1'b1;
    end

    if (tval_accept) begin
      pending_d[tval_slot] = 1'b0;
      seg_d[tval_slot] = tval_done_seg;
      if (tval_done_formed) begin
        fault_info_d[tval_slot].tval = tval_done_value;
        fault_info_d[tval_slot].tval_valid = 1'b1;
      end
    end

    // a lower fault replaces the stored one and its tval is formed again
    for (int s = 0; s < LsuSlots; s++) begin
      for (int a = 0; a < NumSources; a++) begin
        if (src_hit[a][s] && src_own[a]) begin
          stop_d[s] = 1'b1;
        end
        if (src_win[a][s]) begin
          fault_d[s] = 1'b1;
          pending_d[s] = 1'b1;
          fault_info_d[s] = src_info[a];
        end
      end
    end

    // A commit, kill or fault report in the cycle the head is freed belongs to its
    // instruction, so none of it is kept for the slot's next one.
    if (free_fire) begin
      valid_d[head_q] = 1'b0;
      committed_d[head_q] = 1'b0;
      killed_d[head_q] = 1'b0;
      stop_d[head_q] = 1'b0;
      fault_d[head_q] = 1'b0;
      pending_d[head_q] = 1'b0;
    end

    if (instr_fire) begin
      valid_d[tail_q] = 1'b1;
      committed_d[tail_q] = 1'b0;
      killed_d[tail_q] = 1'b0;
      retired_d[tail_q] = 1'b0;
      cpl_sent_d[tail_q] = 1'b0;
      beat_d[tail_q] = 1'b0;
      rec_d[tail_q] = 1'b0;
      flush_d[tail_q] = 1'b0;
      stop_d[tail_q] = 1'b0;
      fault_d[tail_q] = 1'b0;
      pending_d[tail_q] = 1'b0;
      fault_info_d[tail_q] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      committed_q <= '0;
      killed_q <= '0;
      retired_q <= '0;
      cpl_sent_q <= '0;
      beat_q <= '0;
      rec_q <= '0;
      flush_q <= '0;
      stop_q <= '0;
      fault_q <= '0;
      pending_q <= '0;
      fault_info_q <= '0;
      seg_q <= '0;
      instr_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      alloc_valid_q <= 1'b0;
      alloc_slot_q <= '0;
      cpl_valid_q <= 1'b0;
      cpl_q <= '0;
    end else begin
      valid_q <= valid_d;
      committed_q <= committed_d;
      killed_q <= killed_d;
      retired_q <= retired_d;
      cpl_sent_q <= cpl_sent_d;
      beat_q <= beat_d;
      rec_q <= rec_d;
      flush_q <= flush_d;
      stop_q <= stop_d;
      fault_q <= fault_d;
      pending_q <= pending_d;
      fault_info_q <= fault_info_d;
      seg_q <= seg_d;
      if (instr_fire) begin
        instr_q[tail_q] <= instr_i;
      end
      if (free_fire) begin
        head_q <= head_q + tag_t'(1);
      end
      if (instr_fire) begin
        tail_q <= tail_q + tag_t'(1);
      end
      alloc_valid_q <= instr_fire;
      if (instr_fire) begin
        alloc_slot_q <= tail_q;
      end
      if (cpl_load && !cpl_ready_i) begin
        cpl_valid_q <= 1'b1;
        cpl_q <= cpl_next;
      end else if (cpl_fire) begin
        cpl_valid_q <= 1'b0;
      end
    end
  end

  // broadcast state
  assign alloc_valid_o = alloc_valid_q;
  assign alloc_slot_o  = alloc_slot_q;
  assign slot_instr_o  = instr_q;

  always_comb begin
    first_hold_o = 1'b0;
    for (int s = 0; s < LsuSlots; s++) begin
      slot_o[s].valid = valid_q[s];
      slot_o[s].committed = committed_q[s];
      slot_o[s].killed = killed_q[s];
      slot_o[s].fault = fault_q[s];
      slot_o[s].fault_k = fault_info_q[s].key[KeyW-1:1];
      // The address generator registers its beats, so it must see a kill in the kill
      // cycle to offer nothing new of the slot from the next one.
      slot_o[s].stop = stop_q[s] || kill_hit[s];
      ord_pending_o[s] = valid_q[s] && instr_q[s].store && !(rec_q[s] && !st_busy_i[s]);
      if (valid_q[s] && killed_q[s] && beat_q[s] && !rec_q[s]) begin
        first_hold_o = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  tag_t                expected_alloc_q;
  tag_t                expected_free_q;
  logic [LsuSlots-1:0] commit_older_open;
  logic                commit_in_order;
  logic                fields_fit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_alloc_q <= '0;
      expected_free_q  <= '0;
    end else begin
      if (instr_fire) begin
        expected_alloc_q <= expected_alloc_q + tag_t'(1);
      end
      if (free_fire) begin
        expected_free_q <= expected_free_q + tag_t'(1);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < LsuSlots; s++) begin
      commit_older_open[s] = valid_q[s] && !killed_q[s] && !retired_q[s] && !committed_q[s] &&
          ((tag_t'(s) - head_q) < (commit_tag_i - head_q));
    end
    commit_in_order = commit_older_open == '0;
    fields_fit = ((7'(instr_i.nf) + 7'd1) << instr_i.emul) <= 7'd8;
  end

  // instruction port
  m_instr_stable :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      instr_valid_i && !instr_ready_o |=> instr_valid_i && $stable(
      instr_i
  ));

  m_instr_limits :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      instr_fire |-> fields_fit &&
      ((32'(instr_i.evl) * (32'(instr_i.nf) + 32'd1)) <= 32'd512) &&
      ((32'(instr_i.evl) << instr_i.eew) <= (32'd64 << instr_i.emul)) &&
      (instr_i.form inside {FormUnit, FormStrided} ||
       ((32'(instr_i.evl) << instr_i.idx_eew) <= (32'd64 << instr_i.idx_emul))) &&
      (!instr_i.fof || (instr_i.form == FormUnit && !instr_i.store)));

  a_alloc_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      instr_fire |-> instr_tag_o == expected_alloc_q && !valid_q[instr_tag_o]);

  // commit and kill
  m_commit_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid_i |-> valid_q[commit_tag_i] && !killed_q[commit_tag_i] &&
      !retired_q[commit_tag_i] && !committed_q[commit_tag_i] && commit_in_order);

  m_kill_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      kill_valid_i |-> valid_q[kill_tag_i] && !killed_q[kill_tag_i] &&
      !retired_q[kill_tag_i] && !committed_q[kill_tag_i]);

  m_commit_kill_order :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid_i && kill_valid_i |-> (commit_tag_i - head_q) < (kill_tag_i - head_q));

  // unit reports
  m_beat_first_slot :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      beat_first_i |-> valid_q[beat_first_slot_i] && !beat_q[beat_first_slot_i] && !first_hold_o);

  m_record_once :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_i |-> valid_q[rec_i.tag] && !rec_q[rec_i.tag]);

  m_fault_slot :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      (agu_fault_valid_i |-> valid_q[agu_fault_i.slot]) and
      (iss_fault_valid_i |-> valid_q[iss_fault_i.slot]) and
      (ld_fault_valid_i |-> valid_q[ld_fault_i.slot]));

  // completion
  a_cpl_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(
      cpl_o
  ));

  a_cpl_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cpl_load |-> !cpl_sent_q[cpl_sel]) and (cpl_fire |-> !retired_q[cpl_tag]));

  a_cpl_after_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid_o |-> rec_q[cpl_tag]);

  a_cpl_not_killed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_load |=> !killed_q[$past(cpl_sel)]);

  a_cpl_ordering_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid_o |-> !ord_pending_o[cpl_tag]);

  // a new instruction starts with its slot clean
  a_slot_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_o |-> !committed_q[alloc_slot_o] && !killed_q[alloc_slot_o] &&
      !stop_q[alloc_slot_o] && !fault_q[alloc_slot_o] && !retired_q[alloc_slot_o] &&
      !cpl_sent_q[alloc_slot_o] && !rec_q[alloc_slot_o]);

  // free rule
  a_free_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_o |-> free_slot_o == expected_free_q && valid_q[free_slot_o]);

  a_free_no_operand :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_o |-> !op_busy_i[free_slot_o]);

  a_free_killed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_o && !retired_q[free_slot_o] && !free_retiring |-> killed_q[free_slot_o] &&
      (!beat_q[free_slot_o] || rec_q[free_slot_o]) && ld_idle_i[free_slot_o] &&
      !st_busy_i[free_slot_o] && agu_idle_i[free_slot_o]);

  a_free_retired :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_o |-> killed_q[free_slot_o] || retired_q[free_slot_o] || free_retiring);

  for (genvar s = 0; s < LsuSlots; s++) begin : gen_slot_checks
    a_first_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[s] && killed_q[s] && beat_q[s] && !rec_q[s] |-> first_hold_o);

    a_fault_lowers :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[s] && fault_q[s] && !(free_fire && head_q == tag_t'(s)) |=>
        fault_q[s] && fault_info_q[s].key <= $past(
        fault_info_q[s].key
    ));

    a_stop_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[s] && stop_q[s] && !(free_fire && head_q == tag_t'(s)) |=> stop_q[s]);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
