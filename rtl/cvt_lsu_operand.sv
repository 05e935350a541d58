module cvt_lsu_operand
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter cvt_lsu_cfg_t Cfg = LsuDefaultCfg,
    parameter type instr_t = cvt_lsu_pkg::lsu_instr_t,
    parameter type opreq_t = cvt_lsu_pkg::lsu_opreq_t,
    parameter type opdata_t = cvt_lsu_pkg::lsu_opdata_t
) (
    input logic clk_i,
    input logic rst_ni,

    output logic    opreq_valid_o,
    output opreq_t  opreq_o,
    input  logic    opreq_ready_i,
    input  logic    opdata_valid_i,
    input  opdata_t opdata_i,
    output logic    opdata_ready_o,

    input logic                     alloc_valid_i,
    input tag_t                     alloc_slot_i,
    input logic                     free_valid_i,
    input tag_t                     free_slot_i,
    input lsu_slot_t [LsuSlots-1:0] slot_i,
    input instr_t    [LsuSlots-1:0] slot_instr_i,

    output vreg_t     [LsuSlots-1:0] mask_o,
    output tag_mask_t                mask_valid_o,

    output logic       idx_valid_o,
    output lsu_index_t idx_o,
    input  logic       idx_pop_i,

    output logic                    sd_wr_valid_o,
    output tag_t                    sd_wr_slot_o,
    output reg_idx_t                sd_wr_row_o,
    output vreg_t                   sd_wr_data_o,
    output rows_t    [LsuSlots-1:0] sd_rows_o,

    input  logic     tval_req_valid_i,
    input  tag_t     tval_req_slot_i,
    input  reg_idx_t tval_req_vreg_i,
    output logic     tval_req_ready_o,
    output logic     tval_rsp_valid_o,
    output vreg_t    tval_rsp_o,

    output tag_mask_t op_busy_o
);

  localparam int unsigned TrackDepth = 8;
  localparam int unsigned TrackIdxW = $clog2(TrackDepth);
  localparam int unsigned TrackCountW = TrackIdxW + 1;
  localparam int unsigned IndexDepth = Cfg.index_regs;
  localparam int unsigned IndexCountW = $clog2(IndexDepth + 1);
  localparam int unsigned RegCountW = RegIdxW + 1;
  localparam int unsigned LagW = $clog2(LsuSlots + 1);
  localparam int unsigned NumKinds = 3;
  localparam int unsigned TotalW = 7;

  typedef logic [RegCountW-1:0] reg_count_t;
  typedef logic [LagW-1:0] lag_t;

  // an outstanding request; tval marks an index register fetched again for the queue
  typedef struct packed {
    tag_t         slot;
    lsu_op_kind_e kind;
    reg_idx_t     vreg;
    logic         tval;
  } track_t;

  lsu_opdata_t                operand;
  vreg_t                      operand_data;
  lsu_instr_t  [LsuSlots-1:0] instr;
  logic        [LsuSlots-1:0] slot_live;
  logic        [LsuSlots-1:0] slot_killed;
  logic        [LsuSlots-1:0] slot_indexed;
  reg_count_t  [LsuSlots-1:0] idx_total;
  reg_count_t  [LsuSlots-1:0] sd_total;
  logic        [LsuSlots-1:0] sd_legal;

  assign operand = lsu_opdata_t'(opdata_i);
  assign operand_data = operand.data;

  always_comb begin
    for (int s = 0; s < LsuSlots; s++) begin
      logic [TotalW-1:0] regs;
      instr[s] = lsu_instr_t'(slot_instr_i[s]);
      slot_killed[s] = slot_i[s].valid && slot_i[s].killed;
      slot_live[s] = slot_i[s].valid && !slot_i[s].killed &&
          !(free_valid_i && (free_slot_i == tag_t'(s)));
      slot_indexed[s] = (instr[s].form == FormIdxUnord) || (instr[s].form == FormIdxOrd);
      idx_total[s] = reg_count_t'(1) << instr[s].idx_emul;
      regs = (TotalW'(instr[s].nf) + TotalW'(1)) << instr[s].emul;
      sd_total[s] = reg_count_t'(regs);
      sd_legal[s] = regs <= TotalW'(GroupRegs);
    end
  end

  // per-slot fetch state
  logic       [LsuSlots-1:0]               mask_pend_q;
  tag_mask_t                               mask_valid_q;
  vreg_t      [LsuSlots-1:0]               mask_q;
  reg_count_t [LsuSlots-1:0]               idx_sent_q;
  reg_count_t [LsuSlots-1:0]               sd_sent_q;
  rows_t      [LsuSlots-1:0]               sd_rows_q;

  // remaining work of each kind
  logic       [NumKinds-1:0][LsuSlots-1:0] remain;

  always_comb begin
    for (int s = 0; s < LsuSlots; s++) begin
      remain[OpMask][s]  = mask_pend_q[s];
      remain[OpIndex][s] = slot_indexed[s] && (idx_sent_q[s] < idx_total[s]);
      remain[OpData][s]  = instr[s].store && (sd_sent_q[s] < sd_total[s]);
    end
  end

  // program order pointers
  //
  // Each kind walks the slots in allocation order. The lag counts allocated slots that the
  // pointer has not passed, so a pointer never runs ahead of the allocation. A pointer
  // leaves a slot in the cycle it is freed, because the queue may allocate it again in the
  // next cycle and its counters would then still be the old instruction's.
  tag_t       [   NumKinds-1:0] ptr_q;
  lag_t       [   NumKinds-1:0] lag_q;
  logic       [   NumKinds-1:0] cand;
  logic       [   NumKinds-1:0] pass;
  logic       [   NumKinds-1:0] take;

  // outstanding requests, in request order
  track_t     [ TrackDepth-1:0] track_q;
  logic       [  TrackIdxW-1:0] track_head_q;
  logic       [  TrackIdxW-1:0] track_tail_q;
  logic       [TrackCountW-1:0] track_count_q;
  logic       [ TrackDepth-1:0] track_valid;
  track_t                       track_head;
  logic                         track_push;
  logic                         track_pop;

  // index registers ahead of the address generator
  lsu_index_t [ IndexDepth-1:0] index_q;
  logic       [ IndexDepth-1:0] index_valid_q;
  logic       [ IndexDepth-1:0] index_keep;
  logic       [IndexCountW-1:0] index_count;
  logic       [IndexCountW-1:0] index_reserved;
  logic                         index_push;
  logic                         index_shift;

  // request held after a refused offer
  logic                         hold_valid_q;
  track_t                       hold_q;
  logic                         pick_valid;
  track_t                       pick;
  logic                         room;
  logic                         index_credit;
  logic                         active_q;

  // credits of the index FIFO
  always_comb begin
    index_count = '0;
    for (int e = 0; e < IndexDepth; e++) begin
      index_count += IndexCountW'(index_valid_q[e]);
    end
    index_reserved = index_count;
    for (int t = 0; t < TrackDepth; t++) begin
      if (track_valid[t] && (track_q[t].kind == OpIndex) && !track_q[t].tval) begin
        index_reserved += IndexCountW'(1);
      end
    end
    if (hold_valid_q && (hold_q.kind == OpIndex) && !hold_q.tval) begin
      index_reserved += IndexCountW'(1);
    end
    index_credit = (index_reserved < IndexCountW'(IndexDepth)) || (idx_pop_i && index_valid_q[0]);
  end

  // candidates at each pointer
  always_comb begin
    for (int k = 0; k < NumKinds; k++) begin
      cand[k] = (lag_q[k] != '0) && slot_live[ptr_q[k]] && remain[k][ptr_q[k]];
    end
    cand[OpIndex] = cand[OpIndex] && index_credit;
  end

  // priority: mask, tval, then index and store data in turn
  logic data_turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign room = active_q && !hold_valid_q && (track_count_q < TrackCountW'(TrackDepth));
  assign tval_req_ready_o = room && !cand[OpMask];

  always_comb begin
    take = '0;
    pick = '0;
    pick_valid = 1'b0;
    if (room) begin
      if (cand[OpMask]) begin
        take[OpMask] = 1'b1;
        pick.slot = ptr_q[OpMask];
        pick.kind = OpMask;
      end else if (tval_req_valid_i) begin
        pick.slot  = tval_req_slot_i;
        pick.kind  = OpIndex;
        pick.vreg  = tval_req_vreg_i;
        pick.tval  = 1'b1;
        pick_valid = 1'b1;
      end else if (cand[OpIndex] && !(cand[OpData] && data_turn_q)) begin
        take[OpIndex] = 1'b1;
        pick.slot = ptr_q[OpIndex];
        pick.kind = OpIndex;
        pick.vreg = reg_idx_t'(idx_sent_q[ptr_q[OpIndex]]);
      end else if (cand[OpData]) begin
        take[OpData] = 1'b1;
        pick.slot = ptr_q[OpData];
        pick.kind = OpData;
        pick.vreg = reg_idx_t'(sd_sent_q[ptr_q[OpData]]);
      end
      pick_valid = pick_valid || (take != '0);
    end
  end

  // pointer moves past a slot once nothing of its kind remains
  always_comb begin
    for (int k = 0; k < NumKinds; k++) begin
      tag_t p;
      p = ptr_q[k];
      pass[k] = (lag_q[k] != '0) && (!slot_live[p] || !remain[k][p]);
    end
    pass[OpMask] = pass[OpMask] || take[OpMask];
    pass[OpIndex] = pass[OpIndex] ||
        (take[OpIndex] && (idx_sent_q[ptr_q[OpIndex]] + reg_count_t'(1) == idx_total[ptr_q[OpIndex]]));
    pass[OpData] = pass[OpData] ||
        (take[OpData] && (sd_sent_q[ptr_q[OpData]] + reg_count_t'(1) == sd_total[ptr_q[OpData]]));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
      lag_q <= '0;
      data_turn_q <= 1'b0;
    end else begin
      for (int k = 0; k < NumKinds; k++) begin
        if (pass[k]) begin
          ptr_q[k] <= ptr_q[k] + tag_t'(1);
        end
        lag_q[k] <= lag_q[k] + lag_t'(alloc_valid_i) - lag_t'(pass[k]);
      end
      if (take[OpIndex] || take[OpData]) begin
        data_turn_q <= take[OpIndex] && cand[OpData];
      end
    end
  end

  // request port
  assign opreq_valid_o = hold_valid_q || pick_valid;

  always_comb begin
    lsu_opreq_t request;
    request.tag = hold_valid_q ? hold_q.slot : pick.slot;
    request.kind = hold_valid_q ? hold_q.kind : pick.kind;
    request.vreg = hold_valid_q ? hold_q.vreg : pick.vreg;
    opreq_o = opreq_t'(request);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_q <= '0;
    end else if (hold_valid_q) begin
      hold_valid_q <= !opreq_ready_i;
    end else if (pick_valid && !opreq_ready_i) begin
      hold_valid_q <= 1'b1;
      hold_q <= pick;
    end
  end

  // per-slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_pend_q <= '0;
      mask_valid_q <= '0;
      idx_sent_q <= '0;
      sd_sent_q <= '0;
      sd_rows_q <= '0;
    end else begin
      for (int s = 0; s < LsuSlots; s++) begin
        if (take[OpMask] && (ptr_q[OpMask] == tag_t'(s))) begin
          mask_pend_q[s] <= 1'b0;
        end
        if (take[OpIndex] && (ptr_q[OpIndex] == tag_t'(s))) begin
          idx_sent_q[s] <= idx_sent_q[s] + reg_count_t'(1);
        end
        if (take[OpData] && (ptr_q[OpData] == tag_t'(s))) begin
          sd_sent_q[s] <= sd_sent_q[s] + reg_count_t'(1);
        end
        if (track_pop && (track_head.slot == tag_t'(s)) && !track_head.tval &&
            !slot_killed[s]) begin
          if (track_head.kind == OpMask) begin
            mask_valid_q[s] <= 1'b1;
          end
          if (track_head.kind == OpData) begin
            sd_rows_q[s][track_head.vreg] <= 1'b1;
          end
        end
        if (free_valid_i && (free_slot_i == tag_t'(s))) begin
          mask_valid_q[s] <= 1'b0;
        end
        if (alloc_valid_i && (alloc_slot_i == tag_t'(s))) begin
          mask_pend_q[s] <= instr[s].masked;
          mask_valid_q[s] <= !instr[s].masked;
          idx_sent_q[s] <= '0;
          sd_sent_q[s] <= '0;
          sd_rows_q[s] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < LsuSlots; s++) begin
      if (alloc_valid_i && (alloc_slot_i == tag_t'(s))) begin
        mask_q[s] <= '1;
      end else if (track_pop && (track_head.slot == tag_t'(s)) && !track_head.tval &&
                   (track_head.kind == OpMask) && !slot_killed[s]) begin
        mask_q[s] <= operand_data;
      end
    end
  end

  assign mask_o = mask_q;
  assign mask_valid_o = mask_valid_q;
  assign sd_rows_o = sd_rows_q;

  // outstanding request FIFO
  assign track_push = opreq_valid_o && opreq_ready_i;
  assign track_pop = opdata_valid_i;
  assign track_head = track_q[track_head_q];
  assign opdata_ready_o = active_q;

  always_comb begin
    for (int t = 0; t < TrackDepth; t++) begin
      logic [TrackIdxW-1:0] age;
      age = TrackIdxW'(t) - track_head_q;
      track_valid[t] = TrackCountW'(age) < track_count_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_head_q  <= '0;
      track_tail_q  <= '0;
      track_count_q <= '0;
    end else begin
      if (track_push) begin
        track_tail_q <= track_tail_q + TrackIdxW'(1);
      end
      if (track_pop) begin
        track_head_q <= track_head_q + TrackIdxW'(1);
      end
      track_count_q <= track_count_q + TrackCountW'(track_push) - TrackCountW'(track_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_push) begin
      track_q[track_tail_q] <= hold_valid_q ? hold_q : pick;
    end
  end

  // data routing
  //
  // Data of a killed slot is dropped. A tval response is always passed on, because the queue
  // pairs responses with its requests in order.
  assign sd_wr_valid_o = track_pop && (track_head.kind == OpData) && !track_head.tval &&
      !slot_killed[track_head.slot];
  assign sd_wr_slot_o = track_head.slot;
  assign sd_wr_row_o = track_head.vreg;
  assign sd_wr_data_o = operand_data;

  assign tval_rsp_valid_o = track_pop && track_head.tval;
  assign tval_rsp_o = operand_data;

  assign index_push = track_pop && (track_head.kind == OpIndex) && !track_head.tval &&
      !slot_killed[track_head.slot];

  // index FIFO, head at entry 0
  //
  // Entries are in program order and a kill names an instruction and every younger one, so
  // the killed entries are always at the tail and the valid entries stay packed at entry 0.
  always_comb begin
    for (int e = 0; e < IndexDepth; e++) begin
      index_keep[e] = index_valid_q[e] && !slot_killed[index_q[e].slot];
    end
  end

  assign index_shift = idx_pop_i && index_valid_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_valid_q <= '0;
    end else begin
      for (int e = 0; e < IndexDepth; e++) begin
        logic next_valid;
        if (index_shift) begin
          next_valid = (e + 1 < IndexDepth) ? index_keep[(e+1)%IndexDepth] : 1'b0;
        end else begin
          next_valid = index_keep[e];
        end
        if (index_push && (IndexCountW'(e) == index_count - IndexCountW'(index_shift))) begin
          next_valid = 1'b1;
        end
        index_valid_q[e] <= next_valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < IndexDepth; e++) begin
      if (index_push && (IndexCountW'(e) == index_count - IndexCountW'(index_shift))) begin
        index_q[e].slot <= track_head.slot;
        index_q[e].vreg <= track_head.vreg;
        index_q[e].data <= operand_data;
      end else if (index_shift && (e + 1 < IndexDepth)) begin
        index_q[e] <= index_q[(e+1)%IndexDepth];
      end
    end
  end

  assign idx_valid_o = index_valid_q[0];
  assign idx_o = index_q[0];

  // busy slots, from registered state only
  always_comb begin
    op_busy_o = '0;
    if (hold_valid_q) begin
      op_busy_o[hold_q.slot] = 1'b1;
    end
    for (int t = 0; t < TrackDepth; t++) begin
      if (track_valid[t]) begin
        op_busy_o[track_q[t].slot] = 1'b1;
      end
    end
    for (int e = 0; e < IndexDepth; e++) begin
      if (index_valid_q[e]) begin
        op_busy_o[index_q[e].slot] = 1'b1;
      end
    end

    // A slot that is not killed stays busy while an operand of it is left to request, also
    // after its record is taken. Every pointer leaves a slot when it is freed, so a store
    // that retires with data rows unrequested, or an indexed slot whose registers the
    // address generator still drains, would otherwise lose them.
    for (int s = 0; s < LsuSlots; s++) begin
      if (slot_i[s].valid && !slot_i[s].killed &&
          (remain[OpMask][s] || remain[OpIndex][s] || remain[OpData][s])) begin
        op_busy_o[s] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // disable iff on the asynchronous reset is not a synchronous use of it
  // verilator lint_off SYNCASYNCNET

  // request port held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      opreq_valid_o && !opreq_ready_i |=> opreq_valid_o && $stable(
      opreq_o
  ));

  // no new request of a killed slot
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid && !pick.tval |-> !slot_i[pick.slot].killed && slot_i[pick.slot].valid);

  // data only for an outstanding request
  assert property (@(posedge clk_i) disable iff (!rst_ni) opdata_valid_i |-> track_count_q != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      track_count_q <= TrackCountW'(TrackDepth));

  // index FIFO bounds and packing
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      index_push |-> index_count - IndexCountW'(index_shift) < IndexCountW'(IndexDepth));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      index_reserved <= IndexCountW'(IndexDepth));
  for (genvar e = 1; e < IndexDepth; e++) begin : gen_index_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        index_valid_q[e] |-> index_valid_q[e-1]);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) idx_pop_i |-> idx_valid_o);

  // every store data row written once per instruction
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sd_wr_valid_o |-> !sd_rows_q[sd_wr_slot_o][sd_wr_row_o]);

  // nothing left to request when a slot that is not killed is freed
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i && !slot_i[free_slot_i].killed |->
      !remain[OpMask][free_slot_i] && !remain[OpIndex][free_slot_i] &&
      !remain[OpData][free_slot_i]);

  // the tval handshake and the request port agree
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tval_req_valid_i && tval_req_ready_o |-> pick_valid && pick.tval);

  // counts of a legal instruction
  for (genvar s = 0; s < LsuSlots; s++) begin : gen_slot_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_i[s].valid && instr[s].store |-> sd_legal[s]);
  end

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
