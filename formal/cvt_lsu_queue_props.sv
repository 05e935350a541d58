module cvt_lsu_queue_props
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter int unsigned InfoW = ElemIdxW + 1 + LsuCauseW + 1 + VaW,
    parameter int unsigned FreeBound = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic instr_valid_i,
    input logic instr_ready_o,
    input tag_t instr_tag_o,

    input logic kill_valid_i,
    input tag_t kill_tag_i,

    input logic                       cpl_valid_o,
    input logic [$bits(lsu_cpl_t)-1:0] cpl_o,
    input logic                       cpl_ready_i,

    input logic                     free_valid_o,
    input tag_t                     free_slot_o,
    input lsu_slot_t [LsuSlots-1:0] slot_o,
    input logic                     first_hold_o,

    input logic       beat_first_i,
    input tag_t       beat_first_slot_i,
    input tag_mask_t  agu_idle_i,
    input logic       agu_fault_valid_i,
    input lsu_fault_t agu_fault_i,

    input logic       rec_valid_i,
    input tag_t       rec_tag_i,
    input outcome_e   rec_outcome_i,
    input elem_idx_t  rec_idx_i,
    input lsu_cause_e rec_cause_i,
    input logic       iss_fault_valid_i,
    input lsu_fault_t iss_fault_i,

    input logic       ld_fault_valid_i,
    input lsu_fault_t ld_fault_i,
    input tag_mask_t  ld_idle_i,
    input tag_mask_t  st_busy_i,
    input tag_mask_t  op_busy_i,
    input logic       tval_req_ready_i,

    // queue state the induction ties to the ghost state
    input tag_t                            ring_head,
    input tag_t                            ring_tail,
    input tag_mask_t                       slot_retired,
    input tag_mask_t                       slot_cpl_sent,
    input tag_mask_t                       slot_beat,
    input tag_mask_t                       slot_rec,
    input tag_mask_t                       slot_pending,
    input logic      [LsuSlots-1:0][InfoW-1:0] slot_fault_info,
    input logic                            tval_busy,
    input tag_t                            tval_slot
);

  localparam int unsigned KeyW = ElemIdxW + 1;
  localparam int unsigned NumSources = 4;

  typedef logic [KeyW-1:0] key_t;

  lsu_cpl_t cpl;
  logic     instr_fire;
  logic     cpl_fire;

  assign cpl = lsu_cpl_t'(cpl_o);
  assign instr_fire = instr_valid_i && instr_ready_o;
  assign cpl_fire = cpl_valid_o && cpl_ready_i;

  // ghost ring
  tag_t      head_q;
  tag_t      tail_q;
  tag_mask_t alloc_q;
  tag_mask_t killed_q;
  tag_mask_t retired_q;
  tag_mask_t offered_q;
  tag_mask_t beat_q;
  tag_mask_t rec_q;
  logic      held_q;
  lsu_cpl_t  held_cpl_q;
  logic      freed_q;
  tag_t      freed_slot_q;
  logic      alloc_pulse_q;
  tag_t      alloc_tag_q;
  tag_mask_t kill_hit;
  logic      full;
  tag_mask_t ring_span;
  tag_mask_t taken;

  always_comb begin
    full = head_q == tail_q && alloc_q[head_q];
    for (int s = 0; s < LsuSlots; s++) begin
      kill_hit[s] = kill_valid_i && alloc_q[s] && !retired_q[s] &&
          ((tag_t'(s) - head_q) >= (kill_tag_i - head_q));
      ring_span[s] = full || ((tag_t'(s) - head_q) < (tail_q - head_q));
    end
  end

  // a head slot can be freed in the cycle its record is taken
  always_comb begin
    taken = retired_q;
    if (cpl_fire) taken[cpl.tag] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      alloc_q <= '0;
      killed_q <= '0;
      retired_q <= '0;
      offered_q <= '0;
      beat_q <= '0;
      rec_q <= '0;
      held_q <= 1'b0;
      held_cpl_q <= '0;
      freed_q <= 1'b0;
      freed_slot_q <= '0;
      alloc_pulse_q <= 1'b0;
      alloc_tag_q <= '0;
    end else begin
      freed_q <= free_valid_o;
      freed_slot_q <= free_slot_o;
      alloc_pulse_q <= instr_fire;
      alloc_tag_q <= instr_tag_o;
      killed_q <= killed_q | kill_hit;
      if (cpl_valid_o) offered_q[cpl.tag] <= 1'b1;
      if (cpl_fire) retired_q[cpl.tag] <= 1'b1;
      if (beat_first_i) beat_q[beat_first_slot_i] <= 1'b1;
      if (rec_valid_i) rec_q[rec_tag_i] <= 1'b1;
      held_q <= cpl_valid_o && !cpl_ready_i;
      held_cpl_q <= cpl;

      if (free_valid_o) begin
        alloc_q[free_slot_o] <= 1'b0;
        head_q <= head_q + tag_t'(1);
      end

      if (instr_fire) begin
        alloc_q[instr_tag_o] <= 1'b1;
        killed_q[instr_tag_o] <= 1'b0;
        retired_q[instr_tag_o] <= 1'b0;
        offered_q[instr_tag_o] <= 1'b0;
        beat_q[instr_tag_o] <= 1'b0;
        rec_q[instr_tag_o] <= 1'b0;
        tail_q <= tail_q + tag_t'(1);
      end
    end
  end

  // ghost lowest fault, sources in tie order
  logic       [NumSources-1:0] src_valid;
  tag_t       [NumSources-1:0] src_slot;
  key_t       [NumSources-1:0] src_key;
  lsu_cause_e [NumSources-1:0] src_cause;

  tag_mask_t                   low_valid_q;
  key_t       [  LsuSlots-1:0] low_key_q;
  lsu_cause_e [  LsuSlots-1:0] low_cause_q;
  tag_mask_t                   low_valid_d;
  key_t       [  LsuSlots-1:0] low_key_d;
  lsu_cause_e [  LsuSlots-1:0] low_cause_d;

  always_comb begin
    src_valid = {rec_valid_i && rec_outcome_i inside {OutcomeTrap, OutcomeTrim},
                 ld_fault_valid_i, iss_fault_valid_i, agu_fault_valid_i};
    src_slot = {rec_tag_i, ld_fault_i.slot, iss_fault_i.slot, agu_fault_i.slot};
    src_key = {{rec_idx_i, 1'b0}, {ld_fault_i.k, ld_fault_i.part2},
               {iss_fault_i.k, iss_fault_i.part2}, {agu_fault_i.k, agu_fault_i.part2}};
    src_cause = {rec_cause_i, ld_fault_i.cause, iss_fault_i.cause, agu_fault_i.cause};

    low_valid_d = low_valid_q;
    low_key_d = low_key_q;
    low_cause_d = low_cause_q;
    for (int a = 0; a < NumSources; a++) begin
      for (int s = 0; s < LsuSlots; s++) begin
        if (src_valid[a] && src_slot[a] == tag_t'(s) && alloc_q[s] &&
            (!low_valid_d[s] || src_key[a] < low_key_d[s])) begin
          low_valid_d[s] = 1'b1;
          low_key_d[s] = src_key[a];
          low_cause_d[s] = src_cause[a];
        end
      end
    end
    if (instr_fire) begin
      low_valid_d[instr_tag_o] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q <= '0;
      low_key_q <= '0;
      low_cause_q <= '{default: LsuCauseNone};
    end else begin
      low_valid_q <= low_valid_d;
      low_key_q <= low_key_d;
      low_cause_q <= low_cause_d;
    end
  end

  // cycles a killed head waits with every free condition met
  logic [3:0] wait_q;
  logic       head_ready;

  assign head_ready = alloc_q[head_q] && killed_q[head_q] &&
      (!beat_q[head_q] || rec_q[head_q]) && !op_busy_i[head_q] && ld_idle_i[head_q] &&
      !st_busy_i[head_q] && agu_idle_i[head_q] && cpl_ready_i && tval_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (head_ready && !free_valid_o) begin
      wait_q <= (wait_q == 4'hf) ? wait_q : wait_q + 4'd1;
    end else begin
      wait_q <= '0;
    end
  end

  // expressions checked
  logic      cpl_new;
  logic      alloc_order;
  logic      cpl_in_flight;
  logic      cpl_once;
  logic      cpl_not_killed;
  logic      cpl_held;
  logic      cpl_after_record;
  logic      free_order;
  logic      free_killed;
  logic      free_retired;
  logic      free_no_offer;
  logic      hold_exact;
  tag_mask_t fault_kept;
  logic      free_bound;
  logic      ring_state;
  logic      tval_live;
  logic      slot_clean;

  assign cpl_new = cpl_valid_o && !held_q;

  always_comb begin
    alloc_order = !instr_fire || (instr_tag_o == tail_q && !alloc_q[instr_tag_o]);
    cpl_in_flight = !cpl_valid_o || (alloc_q[cpl.tag] && !retired_q[cpl.tag]);
    cpl_once = !cpl_new || !offered_q[cpl.tag];
    cpl_not_killed = !cpl_new || !killed_q[cpl.tag];
    cpl_held = !held_q || (cpl_valid_o && cpl == held_cpl_q);
    cpl_after_record = !cpl_valid_o || rec_q[cpl.tag];

    free_order = !free_valid_o || (free_slot_o == head_q && alloc_q[free_slot_o]);
    free_killed = !free_valid_o || taken[free_slot_o] ||
        (killed_q[free_slot_o] && (!beat_q[free_slot_o] || rec_q[free_slot_o]) &&
         !op_busy_i[free_slot_o] && ld_idle_i[free_slot_o] && !st_busy_i[free_slot_o] &&
         agu_idle_i[free_slot_o]);
    free_retired = !free_valid_o || !taken[free_slot_o] || !op_busy_i[free_slot_o];
    free_no_offer = !free_valid_o || !cpl_valid_o || cpl_ready_i || cpl.tag != free_slot_o;

    hold_exact = first_hold_o == |(alloc_q & killed_q & beat_q & ~rec_q);

    for (int s = 0; s < LsuSlots; s++) begin
      fault_kept[s] = !alloc_q[s] ||
          (slot_o[s].fault == low_valid_q[s] &&
           (!low_valid_q[s] ||
            (slot_o[s].fault_k == low_key_q[s][KeyW-1:1] &&
             slot_fault_info[s][InfoW-1-:KeyW] == low_key_q[s] &&
             slot_fault_info[s][InfoW-KeyW-1-:LsuCauseW] == low_cause_q[s])));
    end

    free_bound = !head_ready || free_valid_o || wait_q < 4'(FreeBound - 1);

    ring_state = ring_head == head_q && ring_tail == tail_q;
    for (int s = 0; s < LsuSlots; s++) begin
      ring_state = ring_state && alloc_q[s] == ring_span[s] && slot_o[s].valid == alloc_q[s];
      if (alloc_q[s]) begin
        ring_state = ring_state && slot_o[s].killed == killed_q[s] &&
            slot_retired[s] == retired_q[s] && slot_beat[s] == beat_q[s] &&
            slot_rec[s] == rec_q[s] &&
            slot_cpl_sent[s] == offered_q[s];
      end
    end
    for (int s = 0; s < LsuSlots; s++) begin
      if (alloc_q[s] && (retired_q[s] || offered_q[s])) begin
        ring_state = ring_state && !slot_pending[s] && rec_q[s] &&
            (!retired_q[s] || (offered_q[s] && !(cpl_valid_o && cpl.tag == tag_t'(s))));
      end
      if (alloc_q[s] && offered_q[s] && !retired_q[s]) begin
        ring_state = ring_state && cpl_valid_o && cpl.tag == tag_t'(s);
      end
    end
    tval_live = !tval_busy || (alloc_q[tval_slot] && (killed_q[tval_slot] || slot_pending[tval_slot]));

    // nothing of a commit, kill or fault in the free cycle stays with the slot, and a kill
    // in the allocation cycle may already name the new instruction
    slot_clean = 1'b1;
    if (freed_q) begin
      slot_clean = slot_clean && !slot_o[freed_slot_q].valid && !slot_o[freed_slot_q].committed &&
          !slot_o[freed_slot_q].killed && !slot_o[freed_slot_q].stop &&
          !slot_o[freed_slot_q].fault;
    end
    if (alloc_pulse_q) begin
      slot_clean = slot_clean && !slot_o[alloc_tag_q].committed && !slot_o[alloc_tag_q].killed &&
          (!slot_o[alloc_tag_q].stop || kill_valid_i) && !slot_o[alloc_tag_q].fault;
    end
  end

`ifdef FORMAL
  alloc_order_a :
  assert property (@(posedge clk_i) !rst_ni || alloc_order);
  cpl_in_flight_a :
  assert property (@(posedge clk_i) !rst_ni || cpl_in_flight);
  cpl_once_a :
  assert property (@(posedge clk_i) !rst_ni || cpl_once);
  cpl_not_killed_a :
  assert property (@(posedge clk_i) !rst_ni || cpl_not_killed);
  cpl_held_a :
  assert property (@(posedge clk_i) !rst_ni || cpl_held);
  cpl_after_record_a :
  assert property (@(posedge clk_i) !rst_ni || cpl_after_record);
  free_order_a :
  assert property (@(posedge clk_i) !rst_ni || free_order);
  free_killed_a :
  assert property (@(posedge clk_i) !rst_ni || free_killed);
  free_retired_a :
  assert property (@(posedge clk_i) !rst_ni || free_retired);
  free_no_offer_a :
  assert property (@(posedge clk_i) !rst_ni || free_no_offer);
  first_hold_a :
  assert property (@(posedge clk_i) !rst_ni || hold_exact);
  fault_kept_a :
  assert property (@(posedge clk_i) !rst_ni || &fault_kept);
  free_bound_a :
  assert property (@(posedge clk_i) !rst_ni || free_bound);
  ring_state_a :
  assert property (@(posedge clk_i) !rst_ni || ring_state);
  tval_live_a :
  assert property (@(posedge clk_i) !rst_ni || tval_live);
  slot_clean_a :
  assert property (@(posedge clk_i) !rst_ni || slot_clean);
`else
  alloc_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      instr_fire |-> instr_tag_o == tail_q && !alloc_q[instr_tag_o]);

  cpl_in_flight_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_o |-> alloc_q[cpl.tag] && !retired_q[cpl.tag]);

  cpl_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_new |-> !offered_q[cpl.tag]);

  cpl_not_killed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_new |-> !killed_q[cpl.tag]);

  cpl_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o));

  cpl_after_record_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_o |-> rec_q[cpl.tag]);

  free_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_o |-> free_slot_o == head_q && alloc_q[free_slot_o]);

  free_killed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_o && !taken[free_slot_o] |->
      killed_q[free_slot_o] && (!beat_q[free_slot_o] || rec_q[free_slot_o]) &&
      !op_busy_i[free_slot_o] && ld_idle_i[free_slot_o] && !st_busy_i[free_slot_o] &&
      agu_idle_i[free_slot_o]);

  free_retired_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_o && taken[free_slot_o] |-> !op_busy_i[free_slot_o]);

  free_no_offer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_o && cpl_valid_o && !cpl_ready_i |-> cpl.tag != free_slot_o);

  first_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_hold_o == |(alloc_q & killed_q & beat_q & ~rec_q));

  fault_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &fault_kept);

  free_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (head_ready && !free_valid_o) [* FreeBound - 1] |=> !head_ready || free_valid_o);

  ring_state_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_state);

  tval_live_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tval_live);

  slot_clean_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_clean);
`endif

endmodule
