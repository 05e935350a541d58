module cvt_fault_unit_props
  import cvt_pkg::*;
#(
    parameter cvt_cfg_t Cfg = CvtDefaultCfg,
    parameter int unsigned LaneWordW = $bits(sb_lane_t),
    localparam int unsigned Lanes = Cfg.lanes,
    localparam int unsigned Entries = Cfg.sb_entries,
    localparam int unsigned IdxW = $clog2(Entries)
) (
    // a checker reads only the fields it checks
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    alloc_valid_i,
    input sb_alloc_t                               alloc_i,
    input logic                                    alloc_ready_o,
    input logic                                    result_valid_o,
    input result_t                                 result_o,
    input logic                                    result_ready_i,
    input logic                                    fault_valid_o,
    input fault_t                                  fault_o,
    input logic                                    fault_ready_i,
    input logic                                    trap_window_o,
    input logic                                    grant_valid_o,
    input trk_t                                    grant_trk_o,
    input logic                                    head_valid,
    input logic                                    head_store,
    input logic                                    head_squashed,
    input sb_lane_t  [ NumLanes-1:0]               head_lane,
    input logic      [ NumSlots-1:0]               slot_pending,
    input trk_t                                    slot_trk      [NumSlots],
    input logic      [     IdxW-1:0]               ring_head,
    input logic      [     IdxW-1:0]               ring_tail,
    input logic      [       IdxW:0]               ring_count,
    input logic                                    head_lanes_ok,
    input logic      [  Entries-1:0]               entry_valid,
    input tag_t      [  Entries-1:0]               entry_tag,
    input logic      [  Entries-1:0]               entry_last,
    input logic      [  Entries-1:0]               entry_squash,
    input logic      [LaneWordW-1:0]               lane_ram      [NumLanes][Entries],
    input logic      [  Entries-1:0][NumSlots-1:0] entry_pending,
    input logic      [  Entries-1:0][NumSlots-1:0] entry_resolved,
    input logic                                    result_last,
    input logic                                    fault_held,
    input logic      [  NumTags-1:0]               unit_open,
    input logic      [  NumTags-1:0]               unit_squash,
    input logic      [  NumTags-1:0]               unit_flushed,
    input logic      [ NumPorts-1:0]               t2_valid_i,
    input vtlb_rsp_t [ NumPorts-1:0]               t2_i,
    input logic      [ NumPorts-1:0]               m_wr_valid_i,
    input slot_wr_t  [ NumPorts-1:0]               m_wr_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // entries allocated and not yet seen at the result port, oldest at the head
  localparam int unsigned Depth = 2 * Entries;
  localparam int unsigned PtrW = $clog2(Depth);

  typedef struct packed {
    tag_t                  tag;
    logic                  inst;
    logic                  last;
    logic [Lanes-1:0]      active;
    elem_idx_t [Lanes-1:0] idx;
  } expect_t;

  logic alloc_take;
  logic result_take;
  logic fault_take;

  assign alloc_take  = alloc_valid_i && alloc_ready_o;
  assign result_take = result_valid_o && result_ready_i;
  assign fault_take  = fault_valid_o && fault_ready_i;

  // instances of one tag alternate
  logic    [NumTags-1:0] inst_q;

  expect_t [  Depth-1:0] expect_q;
  logic    [     PtrW:0] expect_head_q;
  logic    [     PtrW:0] expect_tail_q;
  logic    [     PtrW:0] expect_count;
  expect_t               expect_head;

  assign expect_count = expect_tail_q - expect_head_q;
  assign expect_head  = expect_q[expect_head_q[PtrW-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_head_q <= '0;
      expect_tail_q <= '0;
    end else begin
      if (alloc_take) expect_tail_q <= expect_tail_q + 1'b1;
      if (result_take) expect_head_q <= expect_head_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_take) begin
      expect_q[expect_tail_q[PtrW-1:0]].tag <= alloc_i.tag;
      expect_q[expect_tail_q[PtrW-1:0]].inst <= alloc_i.first ? !inst_q[alloc_i.tag] :
          inst_q[alloc_i.tag];
      expect_q[expect_tail_q[PtrW-1:0]].last <= alloc_i.last;
      for (int i = 0; i < Lanes; i++) begin
        expect_q[expect_tail_q[PtrW-1:0]].active[i] <= alloc_i.lane[i].active;
        expect_q[expect_tail_q[PtrW-1:0]].idx[i] <= alloc_i.lane[i].idx;
      end
    end
  end

  // result group against the oldest expected entry
  logic in_order;

  always_comb begin
    in_order = expect_count != '0 && result_o.tag == expect_head.tag;
    for (int i = 0; i < NumLanes; i++) begin
      if (i < Lanes) begin
        if (result_o.lane[i].valid != expect_head.active[i]) in_order = 1'b0;
        if (result_o.lane[i].valid && result_o.lane[i].idx != expect_head.idx[i]) in_order = 1'b0;
      end else if (result_o.lane[i].valid) begin
        in_order = 1'b0;
      end
    end
  end

  // squash is final within an instruction
  logic [NumTags-1:0] squashed_q;
  logic [NumTags-1:0] squashed_inst_q;
  logic               squash_final;
  logic               squash_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_q <= '0;
    end else if (alloc_take && alloc_i.first) begin
      inst_q[alloc_i.tag] <= !inst_q[alloc_i.tag];
    end
  end

  always_comb begin
    squash_seen  = squashed_q[result_o.tag] && squashed_inst_q[result_o.tag] == expect_head.inst;
    squash_final = 1'b1;
    for (int i = 0; i < Lanes; i++) begin
      if (result_o.lane[i].valid) begin
        if (squash_seen && !result_o.lane[i].squash) squash_final = 1'b0;
        if (result_o.lane[i].squash) squash_seen = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squashed_q <= '0;
      squashed_inst_q <= '0;
    end else begin
      if (result_take) begin
        squashed_q[result_o.tag] <= squash_seen;
        squashed_inst_q[result_o.tag] <= expect_head.inst;
      end
      if (alloc_take && alloc_i.first) begin
        squashed_q[alloc_i.tag] <= 1'b0;
      end
    end
  end

  // instructions between their first allocation and their fault record
  logic [NumTags-1:0] open_q;
  logic [NumTags-1:0] last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      last_q <= '0;
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        if (fault_take && fault_o.tag == tag_t'(t)) begin
          open_q[t] <= 1'b0;
          last_q[t] <= 1'b0;
        end else if (alloc_take && alloc_i.tag == tag_t'(t)) begin
          open_q[t] <= 1'b1;
          last_q[t] <= alloc_i.last;
        end
      end
    end
  end

  // a record is offered only once every group of its instruction has been taken
  logic record_ok;

  always_comb begin
    record_ok = open_q[fault_o.tag] && last_q[fault_o.tag];
    for (int k = 0; k < Depth; k++) begin
      if ((PtrW + 1)'(k) < expect_count &&
          expect_q[PtrW'(expect_head_q + (PtrW + 1)'(k))].tag == fault_o.tag) begin
        record_ok = 1'b0;
      end
    end
  end

  // grant only for a store lane of the head entry waiting on the granted tracker entry
  logic grant_ok;

  always_comb begin
    grant_ok = 1'b0;
    for (int i = 0; i < Lanes; i++) begin
      if (head_lane[i].active && head_lane[i].early == ResOk &&
          ((slot_pending[head_lane[i].slot1] && slot_trk[head_lane[i].slot1] == grant_trk_o) ||
           (head_lane[i].part2 && slot_pending[head_lane[i].slot2] &&
            slot_trk[head_lane[i].slot2] == grant_trk_o))) begin
        grant_ok = 1'b1;
      end
    end
    grant_ok = grant_ok && head_valid && head_store && !head_squashed;
  end

  // trap windows met since each tag's last record, and instructions allocated flushed
  logic [NumTags-1:0] window_q;
  logic [NumTags-1:0] flushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q  <= '0;
      flushed_q <= '0;
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        if (fault_take && fault_o.tag == tag_t'(t)) begin
          window_q[t]  <= 1'b0;
          flushed_q[t] <= 1'b0;
        end else begin
          if (trap_window_o) window_q[t] <= 1'b1;
          if (alloc_take && alloc_i.first && alloc_i.tag == tag_t'(t))
            flushed_q[t] <= alloc_i.flush;
        end
      end
    end
  end

  // ring entries against the expected groups still in the ring
  // field positions of a lane in its ram word
  localparam int unsigned ActiveBit = $bits(sb_lane_t) - 1;
  localparam int unsigned IdxLsb = $bits(sb_lane_t) - 1 - VaW - ElemIdxW;

  logic [PtrW:0] ring_first;
  logic          ring_pointers_ok;
  logic          ring_valid_ok;
  logic          ring_entries_ok;
  logic          head_word_ok;

  assign ring_first = expect_head_q + (PtrW + 1)'(result_valid_o);

  assign ring_pointers_ok = expect_count == ring_count + (PtrW + 1)'(result_valid_o) &&
      ring_count <= (IdxW + 1)'(Entries) && ring_tail == ring_head + ring_count[IdxW-1:0] &&
      expect_tail_q[IdxW-1:0] == ring_tail;

  always_comb begin
    ring_valid_ok   = 1'b1;
    ring_entries_ok = 1'b1;
    for (int n = 0; n < Entries; n++) begin
      logic [IdxW-1:0] age;
      age = IdxW'(n) - ring_head;
      if (entry_valid[n] != ({1'b0, age} < ring_count)) ring_valid_ok = 1'b0;
    end
    for (int k = 0; k < Entries; k++) begin
      logic [IdxW-1:0] entry;
      logic [PtrW-1:0] slot;
      entry = ring_head + IdxW'(k);
      slot  = PtrW'(ring_first + (PtrW + 1)'(k));
      if ((IdxW + 1)'(k) < ring_count) begin
        if (entry_tag[entry] != expect_q[slot].tag) ring_entries_ok = 1'b0;
        if (entry_last[entry] != expect_q[slot].last) ring_entries_ok = 1'b0;
        if (entry_squash[entry] && !unit_squash[expect_q[slot].tag]) ring_entries_ok = 1'b0;
        for (int i = 0; i < Lanes; i++) begin
          if (lane_ram[i][entry][ActiveBit] != expect_q[slot].active[i]) ring_entries_ok = 1'b0;
          if (expect_q[slot].active[i] &&
              lane_ram[i][entry][IdxLsb+:ElemIdxW] != expect_q[slot].idx[i]) begin
            ring_entries_ok = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    head_word_ok = ring_count != '0;
    for (int i = 0; i < Lanes; i++) begin
      if (head_lane[i].active != expect_q[ring_first[PtrW-1:0]].active[i]) head_word_ok = 1'b0;
      if (head_lane[i].active && head_lane[i].idx != expect_q[ring_first[PtrW-1:0]].idx[i])
        head_word_ok = 1'b0;
    end
  end

  // result and record registers
  logic result_squashed;
  logic result_state_ok;

  always_comb begin
    result_squashed = 1'b0;
    for (int i = 0; i < Lanes; i++) begin
      if (result_o.lane[i].valid && result_o.lane[i].squash) result_squashed = 1'b1;
    end
  end

  assign result_state_ok = (!result_valid_o || result_last == expect_head.last) &&
      (!result_last || (result_valid_o && fault_held && fault_o.tag == result_o.tag)) &&
      (!result_valid_o || !result_squashed || unit_squash[result_o.tag]);

  // open groups belong to the current instance of their tag
  logic [NumTags-1:0] tag_waiting;
  logic               groups_ok;
  logic               tags_ok;

  // newest group first, so that tag_waiting marks a later group of the same tag
  always_comb begin
    groups_ok   = 1'b1;
    tag_waiting = '0;
    for (int k = Depth - 1; k >= 0; k--) begin
      logic [PtrW-1:0] slot;
      tag_t            tag;
      slot = PtrW'(expect_head_q + (PtrW + 1)'(k));
      tag  = expect_q[slot].tag;
      if ((PtrW + 1)'(k) < expect_count) begin
        if (!open_q[tag] || expect_q[slot].inst != inst_q[tag]) groups_ok = 1'b0;
        if (expect_q[slot].last != (!tag_waiting[tag] && last_q[tag])) groups_ok = 1'b0;
        tag_waiting[tag] = 1'b1;
      end
    end
  end

  always_comb begin
    tags_ok = !fault_held || (open_q[fault_o.tag] && last_q[fault_o.tag]);
    for (int t = 0; t < NumTags; t++) begin
      logic held;
      held = fault_held && fault_o.tag == tag_t'(t);
      if (unit_open[t] != (open_q[t] && !held)) tags_ok = 1'b0;
      if (open_q[t] && last_q[t] && !tag_waiting[t] && !held) tags_ok = 1'b0;
      if (squashed_q[t] && squashed_inst_q[t] != inst_q[t]) tags_ok = 1'b0;
      if (squashed_q[t] && open_q[t] && !unit_squash[t]) tags_ok = 1'b0;
      if (flushed_q[t] && !unit_flushed[t]) tags_ok = 1'b0;
      if (unit_flushed[t] && !unit_squash[t]) tags_ok = 1'b0;
      if (!open_q[t] && unit_squash[t]) tags_ok = 1'b0;
    end
  end

  // a page slot is never both pending and resolved
  logic slots_ok;

  always_comb begin
    slots_ok = 1'b1;
    for (int n = 0; n < Entries; n++) begin
      if (|(entry_pending[n] & entry_resolved[n])) slots_ok = 1'b0;
    end
  end

  // a lookup result lands only on a slot not written since allocation
  logic lookups_ok;

  always_comb begin
    lookups_ok = 1'b1;
    for (int p = 0; p < NumPorts; p++) begin
      logic [IdxW-1:0] t2_entry;
      logic [IdxW-1:0] m_entry;
      t2_entry = t2_i[p].lk.sb[IdxW-1:0];
      m_entry  = m_wr_i[p].sb[IdxW-1:0];
      if (t2_valid_i[p] && t2_i[p].hit && entry_valid[t2_entry] &&
          (entry_pending[t2_entry][t2_i[p].lk.slot] ||
           entry_resolved[t2_entry][t2_i[p].lk.slot])) begin
        lookups_ok = 1'b0;
      end
      if (m_wr_valid_i[p] && entry_valid[m_entry] &&
          (entry_pending[m_entry][m_wr_i[p].slot] || entry_resolved[m_entry][m_wr_i[p].slot])) begin
        lookups_ok = 1'b0;
      end
    end
  end

  // the address generator and the front end keep their side of the instruction protocol
  logic alloc_ok;

  always_comb begin
    alloc_ok = 1'b1;
    if (alloc_i.first) begin
      if (open_q[alloc_i.tag]) alloc_ok = 1'b0;
      for (int t = 0; t < NumTags; t++) begin
        if (open_q[t] && !last_q[t]) alloc_ok = 1'b0;
      end
    end else if (!open_q[alloc_i.tag] || last_q[alloc_i.tag]) begin
      alloc_ok = 1'b0;
    end
    if (alloc_i.flush) begin
      if (!alloc_i.squash_all) alloc_ok = 1'b0;
      if (alloc_i.first && !window_q[alloc_i.tag] && !trap_window_o) alloc_ok = 1'b0;
      if (!alloc_i.first && !flushed_q[alloc_i.tag]) alloc_ok = 1'b0;
    end
  end

  instruction_protocol_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !alloc_valid_i || alloc_ok);

`ifdef FORMAL
  in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !result_valid_o || in_order);
  squash_final_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !result_valid_o || squash_final);
  one_record_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fault_valid_o || record_ok);
  grant_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !grant_valid_o || grant_ok);
  ring_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expect_count <= (PtrW + 1)'(Entries + 1));
  ring_pointers_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_pointers_ok);
  ring_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_valid_ok);
  ring_entries_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_entries_ok);
  head_word_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !head_lanes_ok || head_word_ok);
  result_state_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_state_ok);
  open_groups_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) groups_ok);
  tag_state_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tags_ok);
  slot_state_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slots_ok);
  lookup_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookups_ok);
`else
  in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o |-> in_order)
  else $error("cvt_fault_unit: result group out of allocation order or with lanes lost");
  squash_final_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o |-> squash_final)
  else $error("cvt_fault_unit: lane of tag %0d delivered after a squashed one", result_o.tag);
  one_record_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_valid_o |-> record_ok)
  else $error("cvt_fault_unit: fault record of tag %0d unexpected or early", fault_o.tag);
  grant_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o |-> grant_ok)
  else $error("cvt_fault_unit: grant for entry %0d not held by a head store lane", grant_trk_o);
  ring_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expect_count <= (PtrW + 1)'(Entries + 1))
  else $error("cvt_fault_unit: more entries held than the ring and result register");
  ring_pointers_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_pointers_ok)
  else $error("cvt_fault_unit: ring pointers disagree with the groups allocated and taken");
  ring_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_valid_ok)
  else $error("cvt_fault_unit: entry valid bits disagree with the ring pointers");
  ring_entries_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_count != '0 |-> ring_entries_ok)
  else $error("cvt_fault_unit: ring entry differs from its allocation");
  head_word_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_lanes_ok |-> head_word_ok)
  else $error("cvt_fault_unit: head lanes differ from the oldest entry in the ring");
  result_state_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o || result_last |->
      result_state_ok)
  else $error("cvt_fault_unit: result register and record disagree for tag %0d", result_o.tag);
  open_groups_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expect_count != '0 |-> groups_ok)
  else $error("cvt_fault_unit: group outstanding for a closed or older instruction");
  tag_state_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tags_ok)
  else $error("cvt_fault_unit: open, squash or flush state of a tag disagrees");
  slot_state_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slots_ok)
  else $error("cvt_fault_unit: page slot both pending and resolved");
  lookup_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |{t2_valid_i, m_wr_valid_i} |-> lookups_ok)
  else $error("cvt_fault_unit: lookup result for a slot already written");
`endif

endmodule
