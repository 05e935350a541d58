module cvt_fault_unit
  import cvt_pkg::*;
#(
  parameter cvt_cfg_t Cfg = CvtDefaultCfg,
  parameter type result_t = cvt_pkg::result_t,
  parameter type fault_t = cvt_pkg::fault_t
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     alloc_valid_i,
  input  sb_alloc_t                alloc_i,
  output logic                     alloc_ready_o,
  output sb_idx_t                  alloc_idx_o,
  input  logic      [NumPorts-1:0] t2_valid_i,
  input  vtlb_rsp_t [NumPorts-1:0] t2_i,
  input  logic      [NumPorts-1:0] m_wr_valid_i,
  input  slot_wr_t  [NumPorts-1:0] m_wr_i,
  input  logic                     res_valid_i,
  input  resolve_t                 res_i,
  input  gen_ctx_t  [ NumGens-1:0] gen_ctx_i,
  output logic                     result_valid_o,
  output result_t                  result_o,
  input  logic                     result_ready_i,
  output logic                     fault_valid_o,
  output fault_t                   fault_o,
  input  logic                     fault_ready_i,
  output logic      [ NumTags-1:0] tag_squash_o,
  output logic      [ NumTags-1:0] tag_done_o,
  output logic                     trap_window_o,
  output logic      [  MaxTrk-1:0] trk_pending_o,
  output logic                     grant_valid_o,
  output trk_t                     grant_trk_o
);

  localparam int unsigned Entries = Cfg.sb_entries;
  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned IdxW = $clog2(Entries);

  localparam int unsigned PageW = VaW - PgOffW;
  localparam int unsigned NextLowW = 46;

  typedef logic [IdxW-1:0] ring_idx_t;
  typedef logic [IdxW:0] ring_cnt_t;
  typedef logic [PageW-1:0] page_t;

  // The low bits of the following page are stored beside the lane, where they fill the
  // two RAM columns that the lane takes anyway, so only a short carry is left to do
  // after the read.
  typedef struct packed {
    logic [NextLowW-1:0] next_low;
    logic                low_ones;
    sb_lane_t            lane;
  } lane_word_t;

  localparam int unsigned WordW = $bits(lane_word_t);

  // ring pointers
  ring_idx_t head_q;
  ring_idx_t tail_q;
  ring_cnt_t count_q;
  logic      alloc_fire;
  logic      release_fire;

  assign alloc_ready_o = count_q != ring_cnt_t'(Entries);
  assign alloc_fire = alloc_valid_i && alloc_ready_o;
  assign alloc_idx_o = sb_idx_t'(tail_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (alloc_fire) begin
        tail_q <= tail_q + 1'b1;
      end
      if (release_fire) begin
        head_q <= head_q + 1'b1;
      end
      if (alloc_fire != release_fire) begin
        count_q <= alloc_fire ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Entry fields and page slots at the tail are written in every cycle the
  // tail is free, not only on allocation, to keep alloc_valid_i off their
  // enables. The tail entry is not valid, so nothing reads the values.
  logic [Entries-1:0] ent_valid_q;
  tag_t [Entries-1:0] ent_tag_q;
  logic [Entries-1:0] ent_gen_q;
  logic [Entries-1:0] ent_store_q;
  logic [Entries-1:0] ent_fof_q;
  logic [Entries-1:0] ent_last_q;
  logic [Entries-1:0] ent_squash_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q <= '0;
      ent_tag_q <= '0;
      ent_gen_q <= '0;
      ent_store_q <= '0;
      ent_fof_q <= '0;
      ent_last_q <= '0;
      ent_squash_q <= '0;
    end else begin
      if (release_fire) begin
        ent_valid_q[head_q] <= 1'b0;
      end
      if (alloc_fire) begin
        ent_valid_q[tail_q] <= 1'b1;
      end
      if (alloc_ready_o) begin
        ent_tag_q[tail_q] <= alloc_i.tag;
        ent_gen_q[tail_q] <= alloc_i.gen;
        ent_store_q[tail_q] <= alloc_i.store;
        ent_fof_q[tail_q] <= alloc_i.fof;
        ent_last_q[tail_q] <= alloc_i.last;
        ent_squash_q[tail_q] <= alloc_i.squash_all;
      end
    end
  end

  // lane rams, read one cycle ahead of release
  lane_word_t [NumLanes-1:0] ram_wdata;
  lane_word_t [NumLanes-1:0] ram_rdata;
  lane_word_t [NumLanes-1:0] words_q;
  lane_word_t [NumLanes-1:0] head_word;
  sb_lane_t   [NumLanes-1:0] head_lane;
  page_t      [NumLanes-1:0] head_next;
  logic                      lanes_held_q;
  logic                      ram_fresh_q;
  logic                      head_lanes_ok;
  logic                      read_en;
  ring_idx_t                 read_idx;

  assign head_lanes_ok = ram_fresh_q || lanes_held_q;
  assign head_word = ram_fresh_q ? ram_rdata : words_q;

  always_comb begin
    for (int i = 0; i < NumLanes; i++) begin
      head_lane[i] = head_word[i].lane;
      head_next[i] = {
        head_word[i].lane.va[VaW-1:PgOffW+NextLowW] + head_word[i].low_ones,
        head_word[i].next_low
      };
    end
  end

  // following page, low part
  always_comb begin
    for (int i = 0; i < NumLanes; i++) begin
      ram_wdata[i].lane = alloc_i.lane[i];
      ram_wdata[i].next_low = alloc_i.lane[i].va[PgOffW+:NextLowW] + 1'b1;
      ram_wdata[i].low_ones = &alloc_i.lane[i].va[PgOffW+:NextLowW];
    end
  end

  // Read the entry after the head while the head's lanes are known, and the
  // head itself otherwise. Only entries allocated before this cycle are read,
  // so a word is never read in the cycle it is written.
  assign read_idx = head_lanes_ok ? head_q + 1'b1 : head_q;
  assign read_en = head_lanes_ok ? (count_q > ring_cnt_t'(1)) : (count_q != '0);

  for (genvar i = 0; i < NumLanes; i++) begin : gen_lane_ram
    if (i < Lanes) begin : gen_ram
      cvt_ram_1r1w #(
          .Words(Entries),
          .Width(WordW)
      ) u_lane_ram (
          .clk_i  (clk_i),
          .re_i   (read_en),
          .raddr_i(read_idx),
          .rdata_o(ram_rdata[i]),
          .we_i   (alloc_fire),
          .waddr_i(tail_q),
          .wdata_i(ram_wdata[i])
      );
    end else begin : gen_none
      assign ram_rdata[i] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_held_q <= 1'b0;
      ram_fresh_q  <= 1'b0;
    end else begin
      lanes_held_q <= head_lanes_ok && !release_fire;
      ram_fresh_q  <= read_en && (release_fire == head_lanes_ok);
    end
  end

  always_ff @(posedge clk_i) begin
    words_q <= head_word;
  end

  // page slots
  logic      [NumSlots-1:0] slot_pending;
  logic      [NumSlots-1:0] slot_resolved;
  trk_t                     slot_trk      [NumSlots];
  res_kind_e                slot_check    [NumSlots];
  logic      [NumSlots-1:0] slot_bare;
  ppn_t                     slot_ppn      [NumSlots];
  pgsize_e                  slot_psize    [NumSlots];

  cvt_fault_slots #(
      .Cfg(Cfg)
  ) u_slots (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .entry_valid_i  (ent_valid_q),
      .entry_store_i  (ent_store_q),
      .entry_gen_i    (ent_gen_q),
      .tail_write_i   (alloc_ready_o),
      .tail_idx_i     (tail_q),
      .alloc_store_i  (alloc_i.store),
      .alloc_gen_i    (alloc_i.gen),
      .alloc_init_i   (alloc_i.slot_init),
      .alloc_res_i    (alloc_i.slot_res),
      .t2_valid_i     (t2_valid_i),
      .t2_i           (t2_i),
      .m_wr_valid_i   (m_wr_valid_i),
      .m_wr_i         (m_wr_i),
      .res_valid_i    (res_valid_i),
      .res_i          (res_i),
      .gen_ctx_i      (gen_ctx_i),
      .head_idx_i     (head_q),
      .head_pending_o (slot_pending),
      .head_resolved_o(slot_resolved),
      .head_trk_o     (slot_trk),
      .head_check_o   (slot_check),
      .head_bare_o    (slot_bare),
      .head_ppn_o     (slot_ppn),
      .head_psize_o   (slot_psize),
      .trk_pending_o  (trk_pending_o)
  );

  // per-lane release check
  logic      [NumLanes-1:0] lane_done;
  logic      [NumLanes-1:0] lane_fault;
  res_kind_e                lane_fault_kind [NumLanes];
  va_t                      lane_tval       [NumLanes];
  logic      [NumLanes-1:0] lane_pending;
  trk_t                     lane_pending_trk[NumLanes];
  pa_t                      lane_pa         [NumLanes];
  pgsize_e                  lane_psize      [NumLanes];
  pa_t                      lane_pa2        [NumLanes];
  pgsize_e                  lane_psize2     [NumLanes];

  for (genvar i = 0; i < NumLanes; i++) begin : gen_lane
    if (i < Lanes) begin : gen_check
      cvt_fault_lane u_lane (
          .lane_i         (head_lane[i]),
          .next_page_i    (head_next[i]),
          .slot_pending_i (slot_pending),
          .slot_resolved_i(slot_resolved),
          .slot_trk_i     (slot_trk),
          .slot_check_i   (slot_check),
          .slot_bare_i    (slot_bare),
          .slot_ppn_i     (slot_ppn),
          .slot_psize_i   (slot_psize),
          .done_o         (lane_done[i]),
          .fault_o        (lane_fault[i]),
          .fault_kind_o   (lane_fault_kind[i]),
          .tval_o         (lane_tval[i]),
          .pending_o      (lane_pending[i]),
          .pending_trk_o  (lane_pending_trk[i]),
          .pa_o           (lane_pa[i]),
          .psize_o        (lane_psize[i]),
          .pa2_o          (lane_pa2[i]),
          .psize2_o       (lane_psize2[i])
      );
    end else begin : gen_none
      assign lane_done[i] = 1'b1;
      assign lane_fault[i] = 1'b0;
      assign lane_fault_kind[i] = ResOk;
      assign lane_tval[i] = '0;
      assign lane_pending[i] = 1'b0;
      assign lane_pending_trk[i] = '0;
      assign lane_pa[i] = '0;
      assign lane_psize[i] = PgSize4K;
      assign lane_pa2[i] = '0;
      assign lane_psize2[i] = PgSize4K;
    end
  end

  // head entry
  logic head_valid;
  tag_t head_tag;
  logic head_store;
  logic head_fof;
  logic head_last;
  logic head_squash_all;

  assign head_valid = (count_q != '0) && head_lanes_ok;
  assign head_tag = ent_tag_q[head_q];
  assign head_store = ent_store_q[head_q];
  assign head_fof = ent_fof_q[head_q];
  assign head_last = ent_last_q[head_q];
  assign head_squash_all = ent_squash_q[head_q];

  // instruction state
  logic [NumTags-1:0] open_q;
  logic [NumTags-1:0] squash_q;
  logic [NumTags-1:0] flushed_q;
  logic               flush_active_q;
  tag_t               flush_tag_q;
  logic [NumTags-1:0] flush_set;
  logic               head_flushed;
  logic               head_squashed;

  assign head_flushed  = flushed_q[head_tag] || (flush_active_q && (head_tag != flush_tag_q));
  assign head_squashed = head_squash_all || squash_q[head_tag] || head_flushed;

  // Every instruction that is open at some cycle of a trap's flush window is
  // flushed, including one whose first entry is allocated inside the window.
  // The front end marks an instruction that met the window before its first
  // allocation, and such an entry flushes its tag whenever it arrives.
  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      flush_set[t] = (flush_active_q && (tag_t'(t) != flush_tag_q) &&
          (open_q[t] || (alloc_fire && alloc_i.first && (alloc_i.tag == tag_t'(t))))) ||
          (alloc_fire && alloc_i.flush && (alloc_i.tag == tag_t'(t)));
    end
  end

  // lowest fault
  logic                     lanes_done;
  logic                     fault_reached;
  logic                     fault_found;
  logic      [NumLanes-1:0] lane_squash;
  res_kind_e                fault_kind;
  va_t                      fault_tval;
  elem_idx_t                fault_idx;

  logic      [NumLanes-1:0] fault_below;
  logic      [NumLanes-1:0] done_below;
  logic      [NumLanes-1:0] first_fault;

  // one-hot lowest fault, selected by and-or rather than a priority chain
  always_comb begin
    for (int i = 0; i < NumLanes; i++) begin
      fault_below[i] = |(lane_fault & NumLanes'((1 << i) - 1));
      done_below[i]  = &(lane_done | ~NumLanes'((1 << i) - 1));
    end
    first_fault = lane_fault & ~fault_below;
    lanes_done = &lane_done;
    fault_found = |lane_fault;
    fault_reached = |(first_fault & done_below);
    lane_squash = fault_below | lane_fault | {NumLanes{head_squashed}};

    fault_kind = ResOk;
    fault_tval = '0;
    fault_idx = '0;
    for (int i = 0; i < NumLanes; i++) begin
      fault_kind = res_kind_e'(fault_kind | (lane_fault_kind[i] & {2{first_fault[i]}}));
      fault_tval |= lane_tval[i] & {VaW{first_fault[i]}};
      fault_idx |= head_lane[i].idx & {ElemIdxW{first_fault[i]}};
    end
  end

  // release
  logic    settled;
  logic    result_space;
  logic    fault_space;
  logic    entry_fault;
  logic    entry_trim;
  cause_e  entry_cause;
  result_t result_q;
  logic    result_valid_q;
  fault_t  fault_q;
  logic    fault_valid_q;
  logic    result_last_q;
  logic    fault_fire;

  assign settled = head_squashed || lanes_done || fault_reached;
  assign result_space = !result_valid_q || result_ready_i;
  assign fault_space = !fault_valid_q || fault_fire;
  assign release_fire = head_valid && settled && result_space && (!head_last || fault_space);

  assign entry_fault = !head_squashed && fault_found;
  assign entry_trim = head_fof && (fault_idx != '0);

  always_comb begin
    if (fault_kind == ResAccessFault) begin
      entry_cause = head_store ? CauseStoreAccess : CauseLoadAccess;
    end else begin
      entry_cause = head_store ? CauseStorePage : CauseLoadPage;
    end
  end

  // result group
  result_t result_d;

  always_comb begin
    result_d = '0;
    result_d.tag = head_tag;
    for (int i = 0; i < Lanes; i++) begin
      if (head_lane[i].active) begin
        result_d.lane[i].valid = 1'b1;
        result_d.lane[i].idx = head_lane[i].idx;
        result_d.lane[i].squash = lane_squash[i];
        if (!lane_squash[i]) begin
          result_d.lane[i].pa = lane_pa[i];
          result_d.lane[i].psize = lane_psize[i];
          if (head_lane[i].part2) begin
            result_d.lane[i].straddle = 1'b1;
            result_d.lane[i].pa2 = lane_pa2[i];
            result_d.lane[i].psize2 = lane_psize2[i];
          end
        end
      end
    end
  end

  // fault record
  logic      rec_valid_q;
  outcome_e  rec_outcome_q;
  cause_e    rec_cause_q;
  va_t       rec_tval_q;
  elem_idx_t rec_idx_q;
  fault_t    record_d;

  always_comb begin
    record_d = '0;
    record_d.tag = head_tag;
    record_d.outcome = OutcomeComplete;
    record_d.cause = CauseNone;
    if (head_flushed) begin
      record_d.outcome = OutcomeFlush;
    end else if (entry_fault) begin
      record_d.outcome = entry_trim ? OutcomeTrim : OutcomeTrap;
      record_d.cause = entry_cause;
      record_d.tval = fault_tval;
      record_d.idx = fault_idx;
    end else if (rec_valid_q) begin
      record_d.outcome = rec_outcome_q;
      record_d.cause = rec_cause_q;
      record_d.tval = rec_tval_q;
      record_d.idx = rec_idx_q;
    end else if (head_squash_all) begin
      record_d.outcome = OutcomeFlush;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else if (release_fire) begin
      rec_valid_q <= !head_last && (rec_valid_q || entry_fault);
    end
  end

  // the held fault tracks the head until a fault is captured
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_outcome_q <= OutcomeComplete;
      rec_cause_q <= CauseNone;
      rec_tval_q <= '0;
      rec_idx_q <= '0;
    end else if (!rec_valid_q) begin
      rec_outcome_q <= entry_trim ? OutcomeTrim : OutcomeTrap;
      rec_cause_q <= entry_cause;
      rec_tval_q <= fault_tval;
      rec_idx_q <= fault_idx;
    end
  end

  // tag state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      squash_q <= '0;
      flushed_q <= '0;
      flush_active_q <= 1'b0;
      flush_tag_q <= '0;
    end else begin
      squash_q  <= (squash_q & ~tag_done_o) | flush_set;
      flushed_q <= (flushed_q & ~tag_done_o) | flush_set;
      if (alloc_fire && alloc_i.first) begin
        open_q[alloc_i.tag] <= 1'b1;
      end
      if (release_fire && head_last) begin
        open_q[head_tag] <= 1'b0;
      end
      if (flush_active_q && tag_done_o[flush_tag_q]) begin
        flush_active_q <= 1'b0;
      end
      if (release_fire && entry_fault) begin
        squash_q[head_tag] <= 1'b1;
        if (!entry_trim) begin
          flush_active_q <= 1'b1;
          flush_tag_q <= head_tag;
        end
      end
    end
  end

  assign trap_window_o = flush_active_q;

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      tag_squash_o[t] = squash_q[t] || (flush_active_q && (tag_t'(t) != flush_tag_q));
      tag_done_o[t]   = fault_fire && (fault_q.tag == tag_t'(t));
    end
  end

  // output registers
  // The record is loaded with the last group of its instruction but stays
  // hidden while that group is held, so both valids come from flops.
  assign fault_fire = fault_valid_o && fault_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_last_q  <= 1'b0;
      fault_valid_q  <= 1'b0;
    end else begin
      if (release_fire) begin
        result_valid_q <= 1'b1;
        result_last_q  <= head_last;
      end else if (result_ready_i) begin
        result_valid_q <= 1'b0;
        result_last_q  <= 1'b0;
      end
      if (release_fire && head_last) begin
        fault_valid_q <= 1'b1;
      end else if (fault_fire) begin
        fault_valid_q <= 1'b0;
      end
    end
  end

  // The data registers load whenever their output is free, so their enables
  // do not wait for the release decision. The valid bits qualify them.
  always_ff @(posedge clk_i) begin
    if (result_space) begin
      result_q <= result_d;
    end
    if (fault_space) begin
      fault_q <= record_d;
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_o = result_q;
  assign fault_valid_o = fault_valid_q && !(result_valid_q && result_last_q);
  assign fault_o = fault_q;

  // D-bit grant for the lowest waiting store lane of the head
  logic grant_cond;
  trk_t grant_cond_trk;
  logic grant_q;
  trk_t grant_trk_q;

  always_comb begin
    logic blocked;
    grant_cond = 1'b0;
    grant_cond_trk = '0;
    blocked = !head_valid || !head_store || head_squashed;
    for (int i = 0; i < NumLanes; i++) begin
      if (!blocked && !(lane_done[i] && !lane_fault[i])) begin
        grant_cond = lane_pending[i];
        grant_cond_trk = lane_pending_trk[i];
        blocked = 1'b1;
      end
    end
  end

  // The grant is registered. A broadcast that resolves the granted store slots
  // drops it, so it is never held for a tracker entry that has just been freed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= 1'b0;
      grant_trk_q <= '0;
    end else begin
      grant_q <= grant_cond &&
          !(res_valid_i && res_i.store_ok && (res_i.res_trk == grant_cond_trk));
      grant_trk_q <= grant_cond_trk;
    end
  end

  assign grant_valid_o = grant_q;
  assign grant_trk_o   = grant_trk_q;

  logic unused;
  assign unused = ^{alloc_i.size, alloc_i.slot_used};

`ifndef SYNTHESIS
  // disable iff on the asynchronous reset is not a synchronous use of it
  // verilator lint_off SYNCASYNCNET

  // outputs held until accepted
  // verilog_format: off
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o && !result_ready_i |=> result_valid_o && $stable(result_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fault_valid_o && !fault_ready_i |=> fault_valid_o && $stable(fault_o));
  // verilog_format: on

  // the record follows the last group of its instruction
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_fire && head_last |=> result_valid_o && !fault_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !result_valid_q |-> !result_last_q);

  // ring never overflows
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= ring_cnt_t'(Entries));
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_fire |-> !ent_valid_q[tail_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_fire |-> ent_valid_q[head_q]);

  // a delivered lane never leaves a part pending
  for (genvar i = 0; i < NumLanes; i++) begin : gen_deliver_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        release_fire && result_d.lane[i].valid && !result_d.lane[i].squash |->
        head_lane[i].early == ResOk && slot_resolved[head_lane[i].slot1] &&
        (!head_lane[i].part2 || slot_resolved[head_lane[i].slot2]));
  end

  // one record per instruction
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_fire && alloc_i.first |-> !open_q[alloc_i.tag]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_fire && head_last |-> open_q[head_tag]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_fire && entry_fault && !entry_trim |-> !flush_active_q);

  // grant only for a store slot of the head entry pending on the granted tracker entry
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_o |-> count_q != '0 && head_store && !head_squashed &&
      (|(slot_pending & {slot_trk[3] == grant_trk_o, slot_trk[2] == grant_trk_o,
                         slot_trk[1] == grant_trk_o, slot_trk[0] == grant_trk_o})));

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
