module cvt_lsu_order_props
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter int unsigned Depth = 8,
    parameter int unsigned Lids  = MaxLids
) (
    input logic clk_i,
    input logic rst_ni,

    input logic instr_valid_i,
    input logic instr_ready_o,
    input tag_t instr_tag_o,

    input lsu_slot_t [LsuSlots-1:0] slot_o,
    input tag_mask_t                ord_clear_i,

    input logic     req_valid_i,
    input lsu_req_t req_i,
    input logic     req_ready_o,
    input logic     req_direct_o,

    input logic                            mem_req_valid_o,
    input logic [$bits(lsu_mem_req_t)-1:0] mem_req_o,
    input logic                            mem_req_ready_i,

    input logic mem_rsp_valid_i,
    input logic mem_rsp_ready_o,
    input lid_t mem_rsp_lid_i,
    input logic mem_rsp_err_i,

    input logic      deny_valid_i,
    input tag_t      deny_slot_i,
    input elem_idx_t deny_k_i
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = PtrW + 1;

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [CountW-1:0] count_t;

  lsu_mem_req_t mem_req;
  logic         instr_fire;
  logic         req_take;
  logic         direct;
  logic         mem_take;

  assign mem_req = lsu_mem_req_t'(mem_req_o);
  assign instr_fire = instr_valid_i && instr_ready_o;
  assign req_take = req_valid_i && req_ready_o && !req_direct_o;
  assign direct = req_valid_i && req_direct_o;
  assign mem_take = mem_req_valid_o && mem_req_ready_i;

  // ordering input seen since the cycle after acceptance
  tag_mask_t ord_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_seen_q <= '0;
    end else begin
      ord_seen_q <= ord_seen_q | ord_clear_i;
      if (instr_fire) begin
        ord_seen_q[instr_tag_o] <= 1'b0;
      end
    end
  end

  // requests taken by the store path, oldest first
  ptr_t                  head_q;
  count_t                count_q;
  tag_t      [Depth-1:0] slot_q;
  logic      [Depth-1:0] store_q;
  lid_t      [Depth-1:0] lid_q;
  elem_idx_t [Depth-1:0] first_k_q;
  logic      [Depth-1:0] stale_q;
  logic      [Depth-1:0] dead_q;
  logic      [Depth-1:0] offered_q;
  logic      [Depth-1:0] cut_q;

  logic      [Depth-1:0] dead_now;
  logic                  owner_found;
  ptr_t                  owner;
  count_t                skipped;
  ptr_t                  tail;

  // loads sent, by identifier, and the response errors taken for them
  tag_t      [    Lids-1:0] sent_slot_q;
  elem_idx_t [    Lids-1:0] sent_k_q;
  logic                     err_now;
  tag_t                     err_slot;
  elem_idx_t                err_k;
  logic                     direct_held_q;

  // lowest response error or PMP deny of each slot, seen from the cycle after
  tag_mask_t                fault_seen_q;
  elem_idx_t [LsuSlots-1:0] fault_seen_k_q;

  always_comb begin
    err_now  = 1'b0;
    err_slot = '0;
    err_k    = '0;
    for (int l = 0; l < Lids; l++) begin
      if (mem_rsp_lid_i == lid_t'(l)) begin
        err_now  = mem_rsp_valid_i && mem_rsp_ready_o && mem_rsp_err_i;
        err_slot = sent_slot_q[l];
        err_k    = sent_k_q[l];
      end
    end
  end

  // An entry not yet offered whose slot is killed, or that lies at or above a response
  // error or a PMP deny of its slot found since the entry was taken, can never be offered
  // again, so it is counted as dropped at once. The store path drops it later, at its
  // queue head.
  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      dead_now[e] = dead_q[e] ||
          (!offered_q[e] && !stale_q[e] && (slot_o[slot_q[e]].killed || cut_q[e]));
    end

    owner_found = 1'b0;
    owner = head_q;
    skipped = count_q;
    for (int i = Depth - 1; i >= 0; i--) begin
      if (count_t'(i) < count_q && !dead_now[head_q+ptr_t'(i)]) begin
        owner_found = 1'b1;
        owner = head_q + ptr_t'(i);
        skipped = count_t'(i);
      end
    end
    tail = head_q + ptr_t'(count_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      count_q <= '0;
      stale_q <= '0;
      dead_q <= '0;
      offered_q <= '0;
      cut_q <= '0;
      fault_seen_q <= '0;
      fault_seen_k_q <= '0;
      direct_held_q <= 1'b0;
    end else begin
      for (int e = 0; e < Depth; e++) begin
        dead_q[e] <= dead_now[e];
        if (instr_fire && slot_q[e] == instr_tag_o) begin
          stale_q[e] <= 1'b1;
        end
        if ((err_now && slot_q[e] == err_slot && first_k_q[e] >= err_k) ||
            (deny_valid_i && slot_q[e] == deny_slot_i && first_k_q[e] >= deny_k_i)) begin
          cut_q[e] <= 1'b1;
        end
      end
      for (int s = 0; s < LsuSlots; s++) begin
        logic      seen;
        elem_idx_t k;
        seen = fault_seen_q[s];
        k = fault_seen_k_q[s];
        if (err_now && err_slot == tag_t'(s) && (!seen || err_k < k)) begin
          seen = 1'b1;
          k = err_k;
        end
        if (deny_valid_i && deny_slot_i == tag_t'(s) && (!seen || deny_k_i < k)) begin
          seen = 1'b1;
          k = deny_k_i;
        end
        if (instr_fire && instr_tag_o == tag_t'(s)) begin
          seen = 1'b0;
        end
        fault_seen_q[s]   <= seen;
        fault_seen_k_q[s] <= k;
      end
      direct_held_q <= direct && !mem_req_ready_i;
      if (mem_req_valid_o && owner_found && !direct) begin
        offered_q[owner] <= 1'b1;
      end

      head_q  <= head_q + ptr_t'(skipped) + ptr_t'(mem_take && owner_found && !direct);
      count_q <= count_q - skipped - count_t'(mem_take && owner_found && !direct) +
          count_t'(req_take);

      if (req_take) begin
        stale_q[tail] <= 1'b0;
        dead_q[tail] <= 1'b0;
        offered_q[tail] <= 1'b0;
        cut_q[tail] <= (err_now && req_i.slot == err_slot && req_i.first_k >= err_k) ||
            (deny_valid_i && req_i.slot == deny_slot_i && req_i.first_k >= deny_k_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_take) begin
      slot_q[tail]    <= req_i.slot;
      store_q[tail]   <= req_i.store;
      lid_q[tail]     <= req_i.lid;
      first_k_q[tail] <= req_i.first_k;
    end
    for (int l = 0; l < Lids; l++) begin
      if (mem_take && !mem_req.store && mem_req.lid == lid_t'(l)) begin
        sent_slot_q[l] <= direct ? req_i.slot : slot_q[owner];
        sent_k_q[l]    <= direct ? req_i.first_k : first_k_q[owner];
      end
    end
  end

  // expressions checked
  logic order_ok;
  logic match_ok;
  logic depth_ok;
  logic rule_ok;

  // A load that finds the store path empty is offered straight from issue, so it owns the
  // port only while no older request is left in the path.
  always_comb begin
    order_ok = !mem_req_valid_o || (direct ? !owner_found && ord_seen_q[req_i.slot] :
        owner_found && !stale_q[owner] && ord_seen_q[slot_q[owner]]);
    match_ok = !mem_req_valid_o ||
        (direct ? !mem_req.store && mem_req.lid == req_i.lid :
         !owner_found || (mem_req.store == store_q[owner] &&
                          (mem_req.store || mem_req.lid == lid_q[owner])));
    depth_ok = count_q - skipped + count_t'(req_take) <= count_t'(Depth);

    // no request first offered at or above a response error or a PMP deny of its slot
    // found before
    rule_ok = 1'b1;
    if (mem_req_valid_o && direct && !direct_held_q) begin
      rule_ok = !(fault_seen_q[req_i.slot] && req_i.first_k >= fault_seen_k_q[req_i.slot]);
    end else if (mem_req_valid_o && !direct && owner_found && !offered_q[owner]) begin
      rule_ok = !(fault_seen_q[slot_q[owner]] &&
                  first_k_q[owner] >= fault_seen_k_q[slot_q[owner]]);
    end
  end

`ifdef FORMAL
  mem_order_a :
  assert property (@(posedge clk_i) !rst_ni || order_ok);
  mem_match_a :
  assert property (@(posedge clk_i) !rst_ni || match_ok);
  shadow_depth_a :
  assert property (@(posedge clk_i) !rst_ni || depth_ok);
  mem_below_fault_a :
  assert property (@(posedge clk_i) !rst_ni || rule_ok);
`else
  // verilator lint_off SYNCASYNCNET
  mem_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_valid_o |-> order_ok)
  else
    $error(
        "cvt_lsu_order_props: memory request offered before the ordering input of its instruction"
    );

  mem_match_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_valid_o |-> match_ok)
  else $error("cvt_lsu_order_props: memory request does not match the oldest request taken");

  shadow_depth_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q - skipped + count_t'(req_take) <= count_t'(Depth));

  mem_below_fault_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_valid_o |-> rule_ok)
  else
    $error(
        "cvt_lsu_order_props: request offered at or above a fault of its instruction found before"
    );
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
