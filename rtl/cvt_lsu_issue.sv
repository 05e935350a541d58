module cvt_lsu_issue
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter cvt_lsu_cfg_t Cfg = LsuDefaultCfg,
    parameter type instr_t = cvt_lsu_pkg::lsu_instr_t,
    parameter type result_t = cvt_pkg::result_t,
    parameter type fault_t = cvt_pkg::fault_t,
    parameter type pmp_req_t = cvt_lsu_pkg::lsu_pmp_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     alloc_valid_i,
    input tag_t                     alloc_slot_i,
    input lsu_slot_t [LsuSlots-1:0] slot_i,
    input instr_t    [LsuSlots-1:0] slot_instr_i,
    input vreg_t     [LsuSlots-1:0] mask_i,
    input tag_mask_t                mask_valid_i,

    input  logic    result_valid_i,
    input  result_t result_i,
    output logic    result_ready_o,
    input  logic    fault_valid_i,
    input  fault_t  fault_i,
    output logic    fault_ready_o,

    output logic     pmp_valid_o,
    output pmp_req_t pmp_o,
    input  logic     pmp_deny_i,

    input tag_mask_t ord_clear_i,

    input tag_mask_t                err_limit_valid_i,
    input elem_idx_t [LsuSlots-1:0] err_limit_k_i,

    output logic     req_valid_o,
    output lsu_req_t req_o,
    input  logic     req_ready_i,
    input  logic     req_direct_i,

    output logic                    lid_wr_valid_o,
    output lsu_req_t                lid_wr_o,
    input  logic     [ MaxLids-1:0] lid_free_i,
    input  logic     [         1:0] seg_credit_ret_i,
    output rows_t    [LsuSlots-1:0] rows_closed_o,

    output logic       rec_valid_o,
    output fault_t     rec_o,
    output logic       iss_fault_valid_o,
    output lsu_fault_t iss_fault_o,
    output logic       deny_valid_o,
    output tag_t       deny_slot_o,
    output elem_idx_t  deny_k_o,
    output logic       check_valid_o,
    output tag_t       check_slot_o,
    output elem_idx_t  check_k_o,
    output logic       check_drop_o,
    output logic       check_trim_o,

    output tag_mask_t                iss_limit_valid_o,
    output evl_t      [LsuSlots-1:0] iss_limit_k_o
);

  localparam int unsigned SegCreditW = 5;
  localparam evl_t NoLimit = '1;

  typedef struct packed {
    lsu_req_t            req;
    logic [LineOffW-1:0] first;
    logic [LineOffW-1:0] last;
    elem_idx_t           k_last;
    logic                multi;
  } stage_t;

  function automatic pmp_req_t pmp_of(line_t line, logic [LineOffW-1:0] first,
                                      logic [LineOffW-1:0] last, logic store);
    pmp_req_t pmp;
    pmp       = '0;
    pmp.pa    = {line, first};
    pmp.count = PmpCountW'(last) - PmpCountW'(first) + PmpCountW'(1);
    pmp.store = store;
    return pmp;
  endfunction


  // the instruction fields that deep paths read are copied into local registers a cycle
  // after allocation, which keeps the queue's output wiring off those paths. The line walker
  // sees the allocation a cycle late for the same reason.
  instr_t [LsuSlots-1:0] instr_q;
  logic                  alloc_q;
  tag_t                  alloc_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      instr_q      <= '0;
      alloc_q      <= 1'b0;
      alloc_slot_q <= '0;
    end else begin
      alloc_q      <= alloc_valid_i;
      alloc_slot_q <= alloc_slot_i;
      for (int s = 0; s < LsuSlots; s++) begin
        instr_q[s]        <= '0;
        instr_q[s].form   <= slot_instr_i[s].form;
        instr_q[s].store  <= slot_instr_i[s].store;
        instr_q[s].nf     <= slot_instr_i[s].nf;
        instr_q[s].eew    <= slot_instr_i[s].eew;
        instr_q[s].emul   <= slot_instr_i[s].emul;
        instr_q[s].masked <= slot_instr_i[s].masked;
        instr_q[s].evl    <= slot_instr_i[s].evl;
        instr_q[s].vstart <= slot_instr_i[s].vstart;
        instr_q[s].base   <= VaW'(slot_instr_i[s].base[PgOffW-1:0]);
      end
    end
  end

  // per-slot fault limits
  logic      [LsuSlots-1:0] squash_q;
  elem_idx_t [LsuSlots-1:0] squash_k_q;
  logic      [LsuSlots-1:0] denied_q;
  elem_idx_t [LsuSlots-1:0] denied_k_q;
  evl_t      [LsuSlots-1:0] limit;
  evl_t      [LsuSlots-1:0] limit_q;
  tag_mask_t                limit_any;
  tag_mask_t                limit_valid_q;
  tag_mask_t                killed;

  always_comb begin
    for (int s = 0; s < LsuSlots; s++) begin
      limit[s] = NoLimit;
      limit_any[s] = slot_i[s].fault || squash_q[s] || denied_q[s];
      if (slot_i[s].fault && evl_t'(slot_i[s].fault_k) < limit[s]) begin
        limit[s] = evl_t'(slot_i[s].fault_k);
      end
      if (squash_q[s] && evl_t'(squash_k_q[s]) < limit[s]) begin
        limit[s] = evl_t'(squash_k_q[s]);
      end
      if (denied_q[s] && evl_t'(denied_k_q[s]) < limit[s]) begin
        limit[s] = evl_t'(denied_k_q[s]);
      end
      killed[s] = slot_i[s].killed;
    end
  end

  // the ordering input counts from the cycle after it is seen high
  tag_mask_t ord_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_q <= '0;
    end else begin
      ord_q <= ord_clear_i;
    end
  end

  // result groups
  logic                     group_squash;
  tag_t                     group_squash_slot;
  elem_idx_t                group_squash_k;
  logic                     head_valid;
  tag_t                     head_slot;
  tag_mask_t                group_busy;
  logic                     head_drop;

  logic      [NumLanes-1:0] head_lead_valid;
  elem_idx_t [NumLanes-1:0] head_lead_k;
  logic      [NumLanes-1:0] head_lead_squash;
  line_t     [NumLanes-1:0] head_lead_line;
  logic      [NumLanes-1:0] head_lead_straddle;
  line_t     [NumLanes-1:0] head_lead_line2;
  logic                     walk_direct;

  logic                     elem_valid;
  logic                     elem_dead;
  logic                     elem_take;
  lsu_req_t                 elem_req;
  logic      [LineOffW-1:0] elem_first;
  logic      [LineOffW-1:0] elem_last;

  cvt_lsu_issue_group #(
      .Cfg     (Cfg),
      .instr_t (instr_t),
      .result_t(result_t)
  ) u_group (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .slot_instr_i   (instr_q),
      .result_valid_i (result_valid_i),
      .result_i       (result_i),
      .result_ready_o (result_ready_o),
      .direct_i       (walk_direct),
      .squash_valid_o (group_squash),
      .squash_slot_o  (group_squash_slot),
      .squash_k_o     (group_squash_k),
      .head_valid_o   (head_valid),
      .head_slot_o    (head_slot),
      .busy_o         (group_busy),
      .limit_i        (limit_q[head_slot]),
      .drop_i         (head_drop),
      .lead_valid_o   (head_lead_valid),
      .lead_k_o       (head_lead_k),
      .lead_squash_o  (head_lead_squash),
      .lead_line_o    (head_lead_line),
      .lead_straddle_o(head_lead_straddle),
      .lead_line2_o   (head_lead_line2),
      .elem_valid_o   (elem_valid),
      .elem_dead_o    (elem_dead),
      .elem_take_i    (elem_take),
      .elem_req_o     (elem_req),
      .elem_first_o   (elem_first),
      .elem_last_o    (elem_last)
  );

  // translation records
  logic   running_q;
  logic   record_q;
  fault_t record_data_q;
  logic   record_pass;

  assign fault_ready_o = running_q && !record_q;

  // line walker
  tag_mask_t                walk_setup_done;
  logic                     walk_arm_valid;
  logic                     walk_start;
  logic                     walk_start_ready;
  logic                     walk_lead;
  logic                     walk_ended;
  logic                     walk_emit_ok;
  logic                     walk_active;
  tag_t                     walk_slot;
  logic                     walk_dropped;
  logic                     walk_valid;
  logic                     walk_emit;
  lsu_req_t                 walk_req;
  logic      [LineOffW-1:0] walk_first;
  logic      [LineOffW-1:0] walk_last;

  // leaders come from the group head, or straight from the port when the group is empty
  logic      [NumLanes-1:0] lead_valid;
  elem_idx_t [NumLanes-1:0] lead_k;
  logic      [NumLanes-1:0] lead_squash;
  line_t     [NumLanes-1:0] lead_line;
  logic      [NumLanes-1:0] lead_straddle;
  line_t     [NumLanes-1:0] lead_line2;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      if (head_valid) begin
        lead_valid[l]    = head_lead_valid[l];
        lead_k[l]        = head_lead_k[l];
        lead_squash[l]   = head_lead_squash[l];
        lead_line[l]     = head_lead_line[l];
        lead_straddle[l] = head_lead_straddle[l];
        lead_line2[l]    = head_lead_line2[l];
      end else begin
        lead_valid[l]    = result_i.lane[l].valid;
        lead_k[l]        = result_i.lane[l].idx;
        lead_squash[l]   = result_i.lane[l].squash;
        lead_line[l]     = result_i.lane[l].pa[PaW-1:LineOffW];
        lead_straddle[l] = result_i.lane[l].straddle;
        lead_line2[l]    = result_i.lane[l].pa2[PaW-1:LineOffW];
      end
    end
  end

  // The walker is armed with the next unit-stride instruction in ring order before its
  // results arrive, so that it can build the first line in the cycle the leader is offered.
  tag_t      arm_ptr_q;
  tag_mask_t armable_q;
  logic      arm_here;
  logic      arm_line;
  logic      arm_skip;

  assign arm_here = armable_q[arm_ptr_q];
  assign arm_line = instr_q[arm_ptr_q].form == FormUnit && !killed[arm_ptr_q];
  assign walk_arm_valid = arm_here && arm_line && walk_setup_done[arm_ptr_q]
                        && (!instr_q[arm_ptr_q].masked || mask_valid_i[arm_ptr_q]);
  assign walk_start = walk_arm_valid && walk_start_ready;
  assign arm_skip = arm_here && !arm_line;

  cvt_lsu_issue_line #(
      .instr_t(instr_t)
  ) u_line (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_valid_i  (alloc_q),
      .alloc_slot_i   (alloc_slot_q),
      .slot_instr_i   (instr_q),
      .mask_i         (mask_i),
      .setup_done_o   (walk_setup_done),
      .arm_valid_i    (walk_arm_valid),
      .arm_slot_i     (arm_ptr_q),
      .start_ready_o  (walk_start_ready),
      .start_i        (walk_start),
      .lead_i         (walk_lead),
      .lead_valid_i   (lead_valid),
      .lead_k_i       (lead_k),
      .lead_squash_i  (lead_squash),
      .lead_line_i    (lead_line),
      .lead_straddle_i(lead_straddle),
      .lead_line2_i   (lead_line2),
      .ended_i        (walk_ended),
      .killed_i       (killed[walk_slot]),
      .limit_i        (limit),
      .emit_ok_i      (walk_emit_ok),
      .active_o       (walk_active),
      .slot_o         (walk_slot),
      .dropped_o      (walk_dropped),
      .emit_valid_o   (walk_valid),
      .emit_o         (walk_emit),
      .emit_req_o     (walk_req),
      .emit_first_o   (walk_first),
      .emit_last_o    (walk_last)
  );

  // head group dispatch
  tag_mask_t started_q;
  logic      walk_seen_q;
  logic      walk_live;
  logic      head_line;
  logic      head_ours;

  assign head_line = instr_q[head_slot].form == FormUnit;
  assign head_ours = walk_active && (walk_slot == head_slot);
  assign walk_live = walk_active && walk_seen_q;
  assign walk_direct = result_valid_i && result_ready_o && (group_busy == '0) && walk_active
                     && (result_i.tag == walk_slot) && !killed[walk_slot];

  always_comb begin
    walk_lead = walk_direct;
    head_drop = 1'b0;
    if (head_valid) begin
      if (killed[head_slot]) begin
        head_drop = 1'b1;
      end else if (head_line) begin
        if (head_ours) begin
          walk_lead = 1'b1;
          head_drop = 1'b1;
        end else if (started_q[head_slot]) begin
          head_drop = 1'b1;
        end
      end else if (!walk_live && elem_dead) begin
        head_drop = 1'b1;
      end
    end
  end

  // Once the walker has seen a group of its own, a group of another slot at the head means
  // that its results are over.
  assign walk_ended = (walk_seen_q && head_valid && head_slot != walk_slot)
                    || (record_q && record_data_q.tag == walk_slot);

  // issue stages
  logic                      i1_q;
  stage_t                    i1_data_q;
  pmp_req_t                  pmp_q;
  logic                      i2_q;
  stage_t                    i2_data_q;
  logic                      i2_fresh_q;
  logic                      i2_deny_q;
  logic                      i2_held_q;
  lid_t                      i2_lid_q;
  logic                      replay_q;
  stage_t                    replay_data_q;
  logic     [  MaxParts-1:0] replay_parts_q;
  line_be_t                  replay_be_q;
  logic                      held_q;
  stage_t                    held_data_q;

  logic     [   MaxLids-1:0] lid_free_q;
  logic     [SegCreditW-1:0] credit_q;

  // stage 2 decision
  evl_t                      i2_limit;
  logic                      i2_deny;
  logic                      i2_drop;
  logic                      i2_fault;
  logic                      i2_replay;
  logic                      i2_above;
  logic                      i2_first_past;
  logic                      i2_cut;
  logic                      i2_trim;
  logic                      i1_first_past;
  logic                      i1_fault;
  logic                      i2_live;
  logic                      i2_ok;
  logic                      i2_send;
  logic                      i2_leave;
  lid_t                      i2_lid;
  lsu_req_t                  i2_req;
  logic                      lid_any;
  lid_t                      lid_pick;
  logic                      credit_any;
  logic                      need_credit;

  assign i2_limit = limit[i2_data_q.req.slot];
  assign i2_deny  = i2_fresh_q ? pmp_deny_i : i2_deny_q;

  // part kept in I1 and a deny found in either stage
  logic      check_stay_q;
  elem_idx_t check_k_q;
  logic      check_drop_q;
  logic      check_trim_q;
  logic      deny_found;
  tag_t      deny_slot;
  elem_idx_t deny_k;
  logic      deny_store;
  logic      deny_part2;

  // Each fault source is compared on its own rather than through the minimum, which
  // keeps the chain of compares off the path into the builder and the group. A response
  // error is compared from the load path's register, because the queue's fault shows it
  // two or more cycles after the response.
  function automatic logic known_fault(tag_t slot, elem_idx_t k);
    return (slot_i[slot].fault && k >= slot_i[slot].fault_k)
        || (squash_q[slot] && k >= squash_k_q[slot])
        || (denied_q[slot] && k >= denied_k_q[slot])
        || (err_limit_valid_i[slot] && k >= err_limit_k_i[slot]);
  endfunction

  always_comb begin
    i2_first_past = known_fault(i2_data_q.req.slot, i2_data_q.req.first_k);
    i2_above      = known_fault(i2_data_q.req.slot, i2_data_q.k_last);
    i1_first_past = known_fault(i1_data_q.req.slot, check_k_q);
  end

  // A part that waits in I1 is checked again in every cycle, and while I1 keeps it, each
  // answer is for that part. A deny of a single part faults it in I1 at its first answer,
  // because the request ahead of it in I2 may wait for as long as the part does. The cut
  // that the deny makes in I2 was compared a cycle ahead, as for the store path.
  assign i1_fault = check_stay_q && pmp_deny_i && !killed[i1_data_q.req.slot] && !i1_first_past;
  assign i2_cut = i1_fault && check_drop_q;
  assign i2_trim = i1_fault && check_trim_q;

  // A load offered at the memory port stays offered until it is taken, whatever the kills
  // and fault limits do meanwhile. A request offered to the store path is checked again in
  // every cycle until it is taken, so a kill or a new fault can still drop or cut it.
  assign i2_live = i2_q && !i2_held_q;
  assign i2_drop = i2_live && (killed[i2_data_q.req.slot] || i2_first_past || i2_cut);
  assign i2_fault = i2_live && !i2_drop && i2_deny && !i2_data_q.multi;
  assign i2_replay = i2_live && !i2_drop && (i2_deny || i2_above || i2_trim) && i2_data_q.multi;
  assign need_credit = !i2_data_q.req.store && (i2_data_q.req.kind == ReqSeg);
  assign credit_any = credit_q != '0;
  assign i2_ok       = i2_held_q || (i2_live && !i2_drop && !i2_deny && !i2_above && !i2_trim
                     && ord_q[i2_data_q.req.slot] && (i2_data_q.req.store || lid_any)
                     && (!need_credit || credit_any));
  assign i2_send = i2_ok && req_ready_i;
  assign i2_leave = i2_drop || i2_fault || i2_replay || i2_send;
  assign i2_lid = i2_data_q.req.store ? '0 : (i2_held_q ? i2_lid_q : lid_pick);

  always_comb begin
    i2_req     = i2_data_q.req;
    i2_req.lid = i2_lid;
  end

  always_comb begin
    lid_any  = 1'b0;
    lid_pick = '0;
    for (int l = MaxLids - 1; l >= 0; l--) begin
      if (lid_free_q[l]) begin
        lid_any  = 1'b1;
        lid_pick = lid_t'(l);
      end
    end
  end

  // stage 1 and its sources
  logic   i1_to_i2;
  logic   i1_to_held;
  logic   i1_load_ok;
  logic   build_ok;
  logic   i1_load;
  stage_t i1_next;
  logic   replay_take;
  logic   replay_stop;
  logic   held_take;

  assign i1_to_i2   = i1_q && !i1_fault && (!i2_q || i2_leave) && !i2_replay;
  assign i1_to_held = i1_q && !i1_fault && i2_replay;
  assign i1_load_ok = (!i1_q || i1_to_i2) && !i2_replay;
  assign build_ok   = i1_load_ok && !replay_q && !held_q;

  // replay: one field part at a time, in field order
  stage_t                   replay_part;
  logic     [ MaxParts-1:0] replay_parts_next;
  line_be_t                 replay_be_next;
  logic                     replay_left;
  lsu_req_t                 replay_req;
  logic     [ LineOffW-1:0] replay_first;
  logic     [ LineOffW-1:0] replay_last;
  logic     [PmpCountW-1:0] replay_count;

  cvt_lsu_issue_replay u_replay (
      .req_i  (replay_data_q.req),
      .parts_i(replay_parts_q),
      .be_i   (replay_be_q),
      .eew_i  (instr_q[replay_data_q.req.slot].eew),
      .req_o  (replay_req),
      .first_o(replay_first),
      .last_o (replay_last),
      .count_o(replay_count),
      .parts_o(replay_parts_next),
      .be_o   (replay_be_next)
  );

  always_comb begin
    replay_part       = replay_data_q;
    replay_part.req   = replay_req;
    replay_part.first = replay_first;
    replay_part.last  = replay_last;
  end

  // a replay ends a cycle after its last part, which keeps the part search off the control path
  assign replay_left = (replay_data_q.req.kind == ReqElem) ? (replay_parts_q != '0) :
      (replay_be_q != '0);

  assign replay_stop = replay_q && (killed[replay_data_q.req.slot] || !replay_left
                                 || (deny_found && deny_slot == replay_data_q.req.slot));
  assign replay_take = replay_q && !replay_stop && i1_load_ok;
  assign held_take = !replay_q && held_q && i1_load_ok;

  // builder
  assign walk_emit_ok = build_ok;
  assign elem_take     = build_ok && !walk_live && head_valid && !head_line
                       && !killed[head_slot] && elem_valid;

  pmp_req_t i1_pmp_next;

  always_comb begin
    i1_load = 1'b0;
    i1_next = '0;
    if (replay_take) begin
      i1_load = 1'b1;
      i1_next = replay_part;
    end else if (held_take) begin
      i1_load = 1'b1;
      i1_next = held_data_q;
    end else if (walk_emit) begin
      i1_load       = 1'b1;
      i1_next.req   = walk_req;
      i1_next.first = walk_first;
      i1_next.last  = walk_last;
    end else if (elem_take) begin
      i1_load       = 1'b1;
      i1_next.req   = elem_req;
      i1_next.first = elem_first;
      i1_next.last  = elem_last;
    end

    // a replay part knows its byte count, which keeps two adders off its check
    i1_pmp_next = pmp_of(i1_next.req.line, i1_next.first, i1_next.last, i1_next.req.store);
    if (replay_take) begin
      i1_pmp_next.count = replay_count;
    end
  end

  // request completion between stage 1 and stage 2
  stage_t    i2_next;
  lsu_req_t  i2_next_req;
  elem_idx_t i2_next_k_last;
  logic      i2_next_multi;

  cvt_lsu_issue_complete u_complete (
      .req_i   (i1_data_q.req),
      .first_i (i1_data_q.first),
      .last_i  (i1_data_q.last),
      .nf_i    (instr_q[i1_data_q.req.slot].nf),
      .eew_i   (instr_q[i1_data_q.req.slot].eew),
      .emul_i  (instr_q[i1_data_q.req.slot].emul),
      .req_o   (i2_next_req),
      .k_last_o(i2_next_k_last),
      .multi_o (i2_next_multi)
  );

  always_comb begin
    i2_next        = i1_data_q;
    i2_next.req    = i2_next_req;
    i2_next.k_last = i2_next_k_last;
    i2_next.multi  = i2_next_multi;
  end

  // the stage is picked from a register, which keeps the answer off the select
  assign deny_found = i2_fault || i1_fault;
  assign deny_slot  = check_stay_q ? i1_data_q.req.slot : i2_data_q.req.slot;
  assign deny_k     = check_stay_q ? check_k_q : i2_data_q.req.first_k;
  assign deny_store = check_stay_q ? i1_data_q.req.store : i2_data_q.req.store;
  assign deny_part2 = check_stay_q ? i2_next_req.first_part2 : i2_data_q.req.first_part2;

  // rows below the first segment of a request that leaves
  // an instruction is read a few fields at a time
  // verilator lint_off UNUSEDSIGNAL
  instr_t out_instr;
  // verilator lint_on UNUSEDSIGNAL
  rows_t  out_below;

  assign out_instr = instr_q[i2_data_q.req.slot];

  always_comb begin
    elem_idx_t seg;
    logic [5:0] row_start;
    logic [2:0] emul_mask;
    seg = (i2_data_q.req.kind == ReqLine) ? i2_data_q.req.first_k : i2_data_q.req.part[0].seg;
    row_start = 6'((12'(seg) << out_instr.eew) >> LineOffW);
    emul_mask = (3'd1 << out_instr.emul) - 3'd1;
    for (int r = 0; r < GroupRegs; r++) begin
      out_below[r] = 6'(3'(r) & emul_mask) < row_start;
    end
  end

  // record pass
  tag_mask_t in_issue;

  always_comb begin
    in_issue = group_busy;
    if (walk_active) begin
      in_issue[walk_slot] = 1'b1;
    end
    if (arm_here && arm_line) begin
      in_issue[arm_ptr_q] = 1'b1;
    end
    if (i1_q) begin
      in_issue[i1_data_q.req.slot] = 1'b1;
    end
    if (i2_q) begin
      in_issue[i2_data_q.req.slot] = 1'b1;
    end
    if (replay_q) begin
      in_issue[replay_data_q.req.slot] = 1'b1;
    end
    if (held_q) begin
      in_issue[held_data_q.req.slot] = 1'b1;
    end
  end

  assign record_pass = record_q && !in_issue[record_data_q.tag];

  // state
  logic                      rec_valid_q;
  fault_t                    rec_q;
  logic                      iss_fault_valid_q;
  lsu_fault_t                iss_fault_q;
  rows_t      [LsuSlots-1:0] rows_closed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q         <= 1'b0;
      limit_q           <= '1;
      limit_valid_q     <= '0;
      arm_ptr_q         <= '0;
      armable_q         <= '0;
      walk_seen_q       <= 1'b0;
      record_q          <= 1'b0;
      record_data_q     <= '0;
      rec_valid_q       <= 1'b0;
      rec_q             <= '0;
      squash_q          <= '0;
      squash_k_q        <= '0;
      denied_q          <= '0;
      denied_k_q        <= '0;
      started_q         <= '0;
      rows_closed_q     <= '0;
      i1_q              <= 1'b0;
      i1_data_q         <= '0;
      pmp_q             <= '0;
      i2_q              <= 1'b0;
      i2_data_q         <= '0;
      i2_fresh_q        <= 1'b0;
      i2_deny_q         <= 1'b0;
      i2_held_q         <= 1'b0;
      i2_lid_q          <= '0;
      check_stay_q      <= 1'b0;
      check_k_q         <= '0;
      check_drop_q      <= 1'b0;
      check_trim_q      <= 1'b0;
      replay_q          <= 1'b0;
      replay_data_q     <= '0;
      replay_parts_q    <= '0;
      replay_be_q       <= '0;
      held_q            <= 1'b0;
      held_data_q       <= '0;
      lid_free_q        <= MaxLids'((64'd1 << Cfg.load_ids) - 64'd1);
      credit_q          <= SegCreditW'(Cfg.rsp_lines);
      iss_fault_valid_q <= 1'b0;
      iss_fault_q       <= '0;
    end else begin
      running_q     <= 1'b1;
      limit_q       <= limit;
      limit_valid_q <= limit_any;

      // records
      if (fault_valid_i && fault_ready_o) begin
        record_q      <= 1'b1;
        record_data_q <= fault_i;
      end
      rec_valid_q <= record_pass;
      if (record_pass) begin
        record_q                         <= 1'b0;
        rec_q                            <= record_data_q;
        rows_closed_q[record_data_q.tag] <= '1;
      end

      // fault limits
      if (group_squash && (!squash_q[group_squash_slot]
                           || group_squash_k < squash_k_q[group_squash_slot])) begin
        squash_q[group_squash_slot]   <= 1'b1;
        squash_k_q[group_squash_slot] <= group_squash_k;
      end
      if (deny_found && (!denied_q[deny_slot] || deny_k < denied_k_q[deny_slot])) begin
        denied_q[deny_slot]   <= 1'b1;
        denied_k_q[deny_slot] <= deny_k;
      end
      // arming in ring order
      if (walk_start || arm_skip) begin
        arm_ptr_q            <= arm_ptr_q + 1'b1;
        armable_q[arm_ptr_q] <= 1'b0;
      end
      if (alloc_q) begin
        armable_q[alloc_slot_q] <= 1'b1;
      end
      if (walk_start) begin
        started_q[arm_ptr_q] <= 1'b1;
        walk_seen_q          <= 1'b0;
      end else if (walk_lead) begin
        walk_seen_q <= 1'b1;
      end

      // stage 1
      if (i1_load) begin
        i1_q      <= 1'b1;
        i1_data_q <= i1_next;
        pmp_q     <= i1_pmp_next;
      end else if (i1_to_i2 || i1_to_held || i1_fault) begin
        i1_q <= 1'b0;
      end
      check_stay_q <= check_valid_o && !i1_to_i2 && !i1_to_held && !i1_fault;
      check_k_q    <= check_k_o;
      check_drop_q <= check_drop_o;
      check_trim_q <= check_trim_o;

      // stage 2
      i2_fresh_q <= i1_to_i2;
      if (i1_to_i2) begin
        i2_q      <= 1'b1;
        i2_data_q <= i2_next;
      end else if (i2_leave) begin
        i2_q <= 1'b0;
      end
      if (i2_fresh_q) begin
        i2_deny_q <= pmp_deny_i;
      end

      // request waiting at the port
      i2_held_q <= i2_ok && !req_ready_i && req_direct_i;
      if (i2_ok && !i2_held_q) begin
        i2_lid_q <= lid_pick;
      end

      // replay and the request it holds back
      if (i2_replay) begin
        replay_q       <= 1'b1;
        replay_data_q  <= i2_data_q;
        replay_parts_q <= '0;
        for (int p = 0; p < MaxParts; p++) begin
          replay_parts_q[p] <= i2_data_q.req.part[p].valid;
        end
        replay_be_q <= i2_data_q.req.be;
      end else if (replay_stop) begin
        replay_q <= 1'b0;
      end else if (replay_take) begin
        replay_parts_q <= replay_parts_next;
        replay_be_q    <= replay_be_next;
      end
      if (i1_to_held) begin
        held_q      <= 1'b1;
        held_data_q <= i1_data_q;
      end else if (held_take) begin
        held_q <= 1'b0;
      end

      // identifiers and credits
      lid_free_q <= (lid_free_q & ~((i2_send && !i2_data_q.req.store) ?
                                    ({{(MaxLids - 1){1'b0}}, 1'b1} << i2_lid) : '0)) | lid_free_i;
      credit_q <= credit_q - SegCreditW'(i2_send && need_credit) + SegCreditW'(seg_credit_ret_i);

      // faults found here
      iss_fault_valid_q <= deny_found;
      if (deny_found) begin
        iss_fault_q            <= '0;
        iss_fault_q.slot       <= deny_slot;
        iss_fault_q.k          <= deny_k;
        iss_fault_q.cause      <= deny_store ? LsuCauseStoreAccess : LsuCauseLoadAccess;
        iss_fault_q.part2      <= deny_part2;
        iss_fault_q.tval_valid <= 1'b0;
      end

      // rows
      if (i2_send) begin
        rows_closed_q[i2_data_q.req.slot] <= rows_closed_q[i2_data_q.req.slot] | out_below;
      end

      // a new instruction clears its slot
      if (alloc_valid_i) begin
        squash_q[alloc_slot_i]      <= 1'b0;
        denied_q[alloc_slot_i]      <= 1'b0;
        started_q[alloc_slot_i]     <= 1'b0;
        limit_q[alloc_slot_i]       <= NoLimit;
        limit_valid_q[alloc_slot_i] <= 1'b0;
        rows_closed_q[alloc_slot_i] <= '0;
      end
    end
  end

  // outputs
  assign pmp_valid_o       = i1_q;
  assign pmp_o             = pmp_q;
  assign req_valid_o       = i2_ok;
  assign req_o             = i2_req;
  assign lid_wr_valid_o    = i2_send && !i2_data_q.req.store;
  assign lid_wr_o          = i2_req;
  assign rows_closed_o     = rows_closed_q;
  assign rec_valid_o       = rec_valid_q;
  assign rec_o             = rec_q;
  assign iss_fault_valid_o = iss_fault_valid_q;
  assign iss_fault_o       = iss_fault_q;
  assign deny_valid_o      = deny_found;
  assign deny_slot_o       = deny_slot;
  assign deny_k_o          = deny_k;

  // part under PMP check and the request in stage 2, for cuts in the cycle of the answer
  logic check_i2;

  assign check_valid_o = i1_q && !i2_next_multi;
  assign check_slot_o  = i1_data_q.req.slot;
  assign check_k_o     = i2_next_req.first_k;
  assign check_i2      = check_valid_o && i2_q && i2_data_q.req.slot == check_slot_o;
  assign check_drop_o  = check_i2 && i2_data_q.req.first_k >= check_k_o;
  assign check_trim_o  = check_i2 && i2_data_q.k_last >= check_k_o && !check_drop_o;
  assign iss_limit_valid_o = limit_valid_q;
  assign iss_limit_k_o     = limit_q;

  // assertions
`ifndef SYNTHESIS
  // disable iff on the asynchronous reset is not a synchronous use of it
  // verilator lint_off SYNCASYNCNET
  tag_mask_t                order_seen_q;
  rows_t     [LsuSlots-1:0] rows_past_q;
  logic                     alloc_past_q;
  tag_t                     alloc_slot_past_q;

  // single-part denies answered so far, taken from the check port alone
  logic                     answer_check_q;
  tag_t                     answer_slot_q;
  elem_idx_t                answer_k_q;
  logic                     answer_deny;
  tag_mask_t                deny_seen_q;
  elem_idx_t [LsuSlots-1:0] deny_seen_k_q;

  assign answer_deny = answer_check_q && pmp_deny_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_check_q <= 1'b0;
      answer_slot_q  <= '0;
      answer_k_q     <= '0;
      deny_seen_q    <= '0;
      deny_seen_k_q  <= '0;
    end else begin
      answer_check_q <= check_valid_o;
      answer_slot_q  <= check_slot_o;
      answer_k_q     <= check_k_o;
      if (answer_deny && (!deny_seen_q[answer_slot_q]
                          || answer_k_q < deny_seen_k_q[answer_slot_q])) begin
        deny_seen_q[answer_slot_q]   <= 1'b1;
        deny_seen_k_q[answer_slot_q] <= answer_k_q;
      end
      if (alloc_valid_i) begin
        deny_seen_q[alloc_slot_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_seen_q      <= '0;
      rows_past_q       <= '0;
      alloc_past_q      <= 1'b0;
      alloc_slot_past_q <= '0;
    end else begin
      order_seen_q <= order_seen_q | ord_clear_i;
      if (alloc_valid_i) begin
        order_seen_q[alloc_slot_i] <= ord_clear_i[alloc_slot_i];
      end
      rows_past_q       <= rows_closed_q;
      alloc_past_q      <= alloc_valid_i;
      alloc_slot_past_q <= alloc_slot_i;
    end
  end

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_o && !req_ready_i && req_direct_i |=> req_valid_o && $stable(
      req_o
  ));
  a_req_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_o |-> order_seen_q[req_o.slot]);
  a_req_below_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   i2_ok && !i2_held_q |-> evl_t'(i2_data_q.k_last) < i2_limit);
  a_req_below_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   i2_ok && !i2_held_q && err_limit_valid_i[i2_data_q.req.slot] |->
                   i2_data_q.k_last < err_limit_k_i[i2_data_q.req.slot]);
  a_req_has_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_o |-> req_o.be != '0);
  a_lid_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   i2_send && !i2_data_q.req.store |-> lid_free_q[i2_lid]);
  a_lid_free_unused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lid_free_i & lid_free_q) == '0);
  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= SegCreditW'(Cfg.rsp_lines));
  a_credit_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) i2_send && need_credit |-> credit_any);
  a_replay_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) i2_replay |-> !replay_q && !held_q);
  a_deny_one_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(i1_fault && i2_fault));
  a_req_below_deny :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   i2_ok && !i2_held_q && deny_seen_q[i2_data_q.req.slot] |->
                   i2_data_q.k_last < deny_seen_k_q[i2_data_q.req.slot]);
  a_req_below_deny_now :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   i2_ok && !i2_held_q && answer_deny && answer_slot_q == i2_data_q.req.slot |->
                   i2_data_q.k_last < answer_k_q);
  a_mask_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   walk_start && slot_instr_i[arm_ptr_q].masked |-> mask_valid_i[arm_ptr_q]);
  a_walk_emit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_emit |-> walk_valid);
  a_walk_no_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !walk_dropped);
  a_record_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rec_valid_o |-> rows_closed_o[rec_o.tag] == '1);
  a_fault_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fault_valid_i && !fault_ready_o |=> fault_valid_i && $stable(
      fault_i
  ));

  for (genvar s = 0; s < LsuSlots; s++) begin : g_rows
    a_rows_monotonic :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(alloc_past_q && alloc_slot_past_q == tag_t'(s))
                     |-> (rows_closed_q[s] & rows_past_q[s]) == rows_past_q[s]);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
