module cvt_lsu_agu
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter cvt_lsu_cfg_t Cfg = LsuDefaultCfg,
    parameter type instr_t = cvt_lsu_pkg::lsu_instr_t,
    parameter type elem_req_t = cvt_pkg::elem_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     alloc_valid_i,
    input tag_t                     alloc_slot_i,
    input lsu_slot_t [LsuSlots-1:0] slot_i,
    input instr_t    [LsuSlots-1:0] slot_instr_i,
    input logic                     first_hold_i,

    input  vreg_t      [LsuSlots-1:0] mask_i,
    input  tag_mask_t                 mask_valid_i,
    input  logic                      idx_valid_i,
    input  lsu_index_t                idx_i,
    output logic                      idx_pop_o,

    output logic      elem_valid_o,
    output elem_req_t elem_o,
    input  logic      elem_ready_i,

    output logic       beat_first_o,
    output tag_t       beat_first_slot_o,
    output tag_mask_t  agu_idle_o,
    output logic       agu_fault_valid_o,
    output lsu_fault_t agu_fault_o
);

  localparam int unsigned Lanes = NumLanes;
  localparam int unsigned LaneW = $clog2(NumLanes);
  localparam int unsigned SegPosW = LaneW + 1;
  localparam int unsigned MaxSegs = VlenBits;
  localparam int unsigned PosW = ElemIdxW + 1;
  localparam int unsigned FieldsW = PosW + 3;
  localparam int unsigned FieldOffW = 6;
  localparam int unsigned ChunkBits = 64;
  localparam int unsigned Chunks = MaxSegs / ChunkBits;
  localparam int unsigned ChunkW = $clog2(ChunkBits);
  localparam int unsigned IdxCountW = RegIdxW + 1;
  localparam int unsigned PerRegW = ChunkW + 1;
  localparam int unsigned WrapLowW = 3;

  typedef logic [PosW-1:0] pos_t;
  typedef logic [FieldsW-1:0] fields_t;
  typedef logic [SegPosW-1:0] seg_pos_t;
  typedef logic [IdxCountW-1:0] idx_count_t;

  // odd multiples 1, 3, 5 and 7 of the stride, lowest first
  typedef va_t [3:0] stride_odd_t;

  // constants of the instruction in the sequencer
  typedef struct packed {
    tag_t        slot;
    logic        any;
    logic        lead_valid;
    logic        lead_at_split;
    elem_idx_t   lead_seg;
    pos_t        split_k;
    fields_t     fields;
    stride_odd_t stride_odd;
  } ctx_t;

  // window between the sequencer and the address adders
  typedef struct packed {
    logic                 active;
    logic [LaneW-1:0]     seg;
    logic [FieldOffW-1:0] off;
    elem_idx_t            k;
  } win_lane_t;

  typedef struct packed {
    tag_t                  slot;
    logic                  store;
    logic                  fof;
    logic [1:0]            size;
    logic                  last;
    va_t                   x;
    va_t [Lanes-1:0]       y;
    win_lane_t [Lanes-1:0] lane;
  } window_t;

  // helpers

  function automatic va_t stride_times(stride_odd_t odd, logic [3:0] count);
    case (count)
      4'd0: stride_times = '0;
      4'd1: stride_times = odd[0];
      4'd2: stride_times = odd[0] << 1;
      4'd3: stride_times = odd[1];
      4'd4: stride_times = odd[0] << 2;
      4'd5: stride_times = odd[2];
      4'd6: stride_times = odd[1] << 1;
      4'd7: stride_times = odd[3];
      default: stride_times = odd[0] << 3;
    endcase
  endfunction

  // segments that a full window of eight fields advances from a field below nf
  function automatic logic [3:0] window_segs(logic [2:0] field, logic [2:0] nf);
    case (nf)
      3'd0: window_segs = 4'd8;
      3'd1: window_segs = 4'd4;
      3'd2: window_segs = (field == 3'd0) ? 4'd2 : 4'd3;
      3'd3: window_segs = 4'd2;
      3'd4: window_segs = (field >= 3'd2) ? 4'd2 : 4'd1;
      3'd5: window_segs = (field >= 3'd4) ? 4'd2 : 4'd1;
      3'd6: window_segs = (field >= 3'd6) ? 4'd2 : 4'd1;
      default: window_segs = 4'd1;
    endcase
  endfunction

  // slot bookkeeping

  logic [LsuSlots-1:0] alloc_hit;
  logic [LsuSlots-1:0] offered_q;
  logic [LsuSlots-1:0] closed_q;
  logic [LsuSlots-1:0] done_q;

  always_comb begin
    for (int s = 0; s < LsuSlots; s++) begin
      alloc_hit[s] = alloc_valid_i && (alloc_slot_i == tag_t'(s));
    end
  end

  // setup stages

  logic        next_valid;
  tag_t        next_slot;
  logic        next_any;
  elem_idx_t   next_first_seg;
  pos_t        next_first_k;
  logic        next_lead_valid;
  logic        next_lead_at_split;
  elem_idx_t   next_lead_seg;
  pos_t        next_split_k;
  fields_t     next_fields;
  va_t         next_seg_addr;
  stride_odd_t next_stride_odd;
  logic        ctx_free;
  logic        ctx_finish;
  logic        ctx_load;

  cvt_lsu_agu_setup #(
      .instr_t(instr_t)
  ) u_setup (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .alloc_valid_i       (alloc_valid_i),
      .alloc_slot_i        (alloc_slot_i),
      .slot_i              (slot_i),
      .slot_instr_i        (slot_instr_i),
      .mask_i              (mask_i),
      .mask_valid_i        (mask_valid_i),
      .seq_free_i          (ctx_free),
      .next_valid_o        (next_valid),
      .next_slot_o         (next_slot),
      .next_any_o          (next_any),
      .next_first_seg_o    (next_first_seg),
      .next_first_k_o      (next_first_k),
      .next_lead_valid_o   (next_lead_valid),
      .next_lead_at_split_o(next_lead_at_split),
      .next_lead_seg_o     (next_lead_seg),
      .next_split_k_o      (next_split_k),
      .next_fields_o       (next_fields),
      .next_seg_addr_o     (next_seg_addr),
      .next_stride_odd_o   (next_stride_odd)
  );

  // sequencer state of the current instruction

  logic             ctx_valid_q;
  ctx_t             ctx_q;
  instr_t           ctx_ins_q;
  logic             gen_done_q;
  logic             lead_phase_q;
  idx_count_t       pop_count_q;
  pos_t             win_seg_q;
  logic       [2:0] win_field_q;
  pos_t             win_k_q;
  va_t              win_addr_q;

  tag_t             ctx_slot;
  lsu_slot_t        ctx_state;
  logic             ctx_unit;
  logic             ctx_indexed;
  vreg_t            ctx_mask;

  assign ctx_slot = ctx_q.slot;
  assign ctx_state = slot_i[ctx_slot];
  assign ctx_unit = ctx_ins_q.form == FormUnit;
  assign ctx_indexed = ctx_ins_q.form == FormIdxUnord || ctx_ins_q.form == FormIdxOrd;
  assign ctx_mask = mask_i[ctx_slot];

  // window decode

  logic     [    SegPosW-1:0] lane_seg       [Lanes+1];
  logic     [            2:0] lane_field     [Lanes+1];
  logic     [        Lanes:0] lane_in_reg;
  logic     [      Lanes-1:0] lane_active;
  logic     [      Lanes-1:0] win_mask;
  logic     [2*ChunkBits-1:0] mask_pair;
  logic     [      LaneW-1:0] mask_chunk;
  logic     [      LaneW-1:0] mask_next;
  logic     [    PerRegW-1:0] per_reg;
  logic     [    PerRegW-1:0] seg_left;
  logic     [     ChunkW-1:0] reg_elem;
  logic     [     ChunkW-1:0] idx_byte;
  vreg_t                      idx_shifted;
  logic     [      LaneW-1:0] reg_shift;
  reg_idx_t                   win_reg;
  seg_pos_t                   win_count;
  logic                       win_cross;
  logic                       win_last;
  logic                       win_any;
  va_t      [      Lanes-1:0] idx_value;
  seg_pos_t                   win_step_segs;
  logic     [            2:0] win_step_field;

  always_comb begin
    // field and segment of each lane, lane 8 being the next window's start
    begin
      logic [2:0] field;
      seg_pos_t seg;
      field = win_field_q;
      seg   = '0;
      for (int l = 0; l <= Lanes; l++) begin
        lane_seg[l]   = seg;
        lane_field[l] = field;
        if (field == ctx_ins_q.nf) begin
          field = '0;
          seg   = seg + 1'b1;
        end else begin
          field = field + 1'b1;
        end
      end
    end

    // mask bits of the window's segments
    mask_chunk = win_seg_q[ElemIdxW-1:ChunkW];
    mask_next = mask_chunk + 1'b1;
    mask_pair[ChunkBits-1:0] = ctx_mask[mask_chunk*ChunkBits+:ChunkBits];
    if (mask_chunk == LaneW'(Chunks - 1)) begin
      mask_pair[2*ChunkBits-1:ChunkBits] = '0;
    end else begin
      mask_pair[2*ChunkBits-1:ChunkBits] = ctx_mask[mask_next*ChunkBits+:ChunkBits];
    end
    win_mask = Lanes'(mask_pair >> win_seg_q[ChunkW-1:0]);
    if (!ctx_ins_q.masked) begin
      win_mask = '1;
    end

    // an indexed window stays within one index register
    per_reg   = PerRegW'(ChunkBits) >> ctx_ins_q.idx_eew;
    reg_elem  = win_seg_q[ChunkW-1:0] & ChunkW'(per_reg - 1'b1);
    seg_left  = per_reg - PerRegW'(reg_elem);
    reg_shift = LaneW'(ChunkW) - LaneW'(ctx_ins_q.idx_eew);
    win_reg   = reg_idx_t'(win_seg_q[ElemIdxW-1:0] >> reg_shift);
    for (int l = 0; l <= Lanes; l++) begin
      lane_in_reg[l] = !ctx_indexed || (PerRegW'(lane_seg[l]) < seg_left);
    end

    win_count = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (lane_in_reg[l]) begin
        win_count = seg_pos_t'(l + 1);
      end
    end
    win_cross = 1'b0;
    win_step_segs = '0;
    win_step_field = '0;
    for (int l = 0; l <= Lanes; l++) begin
      if (win_count == seg_pos_t'(l)) begin
        win_cross = !lane_in_reg[l];
        win_step_segs = lane_seg[l];
        win_step_field = lane_field[l];
      end
    end
    win_last = (fields_t'(win_k_q) + fields_t'(win_count)) >= ctx_q.fields;

    for (int l = 0; l < Lanes; l++) begin
      lane_active[l] = lane_in_reg[l] && (fields_t'(win_k_q) + fields_t'(l) < ctx_q.fields) &&
          win_mask[lane_seg[l][LaneW-1:0]];
    end
    win_any = |lane_active;

    // index values of the window's segments, zero-extended
    idx_byte = win_seg_q[ChunkW-1:0] << ctx_ins_q.idx_eew;
    idx_shifted = idx_i.data >> {idx_byte, 3'b000};
    for (int j = 0; j < Lanes; j++) begin
      case (ctx_ins_q.idx_eew)
        2'd0: idx_value[j] = va_t'(idx_shifted[j*8+:8]);
        2'd1: idx_value[j] = va_t'(idx_shifted[j*16+:16]);
        2'd2: idx_value[j] = va_t'(idx_shifted[j*32+:32]);
        default: idx_value[j] = va_t'(idx_shifted[j*64+:64]);
      endcase
    end
  end

  // sequencer step

  logic                    a_free;
  logic                    head_ours;
  logic                    head_ready;
  logic                    w_emit;
  logic                    w_step;
  logic                    w_gen_end;
  logic                    w_lead_next;
  window_t                 w_win;
  pos_t                    lead_k;
  logic       [PgOffW-1:0] lead_off;
  idx_count_t              idx_regs;

  assign idx_regs = idx_count_t'(1) << ctx_ins_q.idx_emul;
  assign head_ours = ctx_valid_q && ctx_indexed && !ctx_state.killed && idx_valid_i &&
      (idx_i.slot == ctx_slot) && (pop_count_q < idx_regs);
  assign head_ready = !ctx_indexed || (head_ours && (idx_i.vreg == win_reg));

  // the first leader of a unit-stride run, then the second page's
  always_comb begin
    if (ctx_q.lead_at_split) begin
      lead_k = ctx_q.split_k;
    end else begin
      lead_k = pos_t'(ctx_q.lead_seg) * (pos_t'(ctx_ins_q.nf) + 1'b1);
    end
    lead_off = PgOffW'(lead_phase_q ? lead_k : win_k_q) << ctx_ins_q.eew;
  end

  always_comb begin
    w_emit = 1'b0;
    w_step = 1'b0;
    w_gen_end = 1'b0;
    w_lead_next = 1'b0;

    w_win = '0;
    w_win.slot = ctx_slot;
    w_win.store = ctx_ins_q.store;
    w_win.fof = ctx_ins_q.fof && !ctx_ins_q.store;
    w_win.size = ctx_ins_q.eew;
    w_win.x = ctx_ins_q.base;

    if (ctx_valid_q && !gen_done_q) begin
      if (closed_q[ctx_slot]) begin
        w_gen_end = 1'b1;
      end else if (ctx_state.stop || !ctx_q.any) begin
        // the output stage drops this beat when nothing of the slot was offered
        w_win.last = 1'b1;
        w_emit = a_free;
        w_gen_end = a_free;
      end else if (ctx_unit) begin
        w_win.lane[0].active = lead_phase_q ? ctx_q.lead_valid : 1'b1;
        w_win.lane[0].k = elem_idx_t'(lead_phase_q ? lead_k : win_k_q);
        w_win.y[0] = va_t'(lead_off);
        w_win.last = lead_phase_q;
        w_emit = a_free;
        w_gen_end = a_free && lead_phase_q;
        w_lead_next = a_free && !lead_phase_q;
      end else if (head_ready) begin
        for (int l = 0; l < Lanes; l++) begin
          w_win.lane[l].active = lane_active[l];
          w_win.lane[l].seg = lane_seg[l][LaneW-1:0];
          w_win.lane[l].off = FieldOffW'(lane_field[l]) << ctx_ins_q.eew;
          w_win.lane[l].k = elem_idx_t'(win_k_q + pos_t'(l));
        end
        if (ctx_indexed) begin
          w_win.y = idx_value;
        end else begin
          w_win.x = win_addr_q;
          for (int j = 0; j < Lanes; j++) begin
            w_win.y[j] = stride_times(ctx_q.stride_odd, 4'(j));
          end
        end
        w_win.last = win_last;
        // windows with no active lane are skipped unless they end the instruction
        w_step = a_free || !(win_any || win_last);
        w_emit = a_free && (win_any || win_last);
        w_gen_end = w_step && win_last;
      end
    end
  end

  // index register pops
  always_comb begin
    idx_pop_o = 1'b0;
    if (head_ours) begin
      if (gen_done_q) begin
        idx_pop_o = 1'b1;
      end else if (idx_i.vreg < win_reg) begin
        idx_pop_o = 1'b1;
      end else if (w_step && (win_cross || win_last)) begin
        idx_pop_o = 1'b1;
      end
    end
  end

  // the next instruction loads in the cycle its predecessor's last window leaves
  always_comb begin
    logic gen_done_now;
    logic drain_done;
    gen_done_now = gen_done_q || w_gen_end;
    drain_done = !ctx_indexed || ctx_state.killed ||
        (pop_count_q + idx_count_t'(idx_pop_o) == idx_regs);
    ctx_finish = ctx_valid_q && gen_done_now && drain_done;
  end

  assign ctx_free = !ctx_valid_q || ctx_finish;
  assign ctx_load = ctx_free && next_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q <= 1'b0;
      gen_done_q <= 1'b0;
      lead_phase_q <= 1'b0;
      pop_count_q <= '0;
      win_seg_q <= '0;
      win_field_q <= '0;
      win_k_q <= '0;
    end else if (ctx_load) begin
      ctx_valid_q <= 1'b1;
      gen_done_q <= 1'b0;
      lead_phase_q <= 1'b0;
      pop_count_q <= '0;
      win_seg_q <= pos_t'(next_first_seg);
      win_field_q <= '0;
      win_k_q <= next_first_k;
    end else begin
      if (ctx_finish) begin
        ctx_valid_q <= 1'b0;
      end
      if (w_gen_end) begin
        gen_done_q <= 1'b1;
      end
      if (w_lead_next) begin
        lead_phase_q <= 1'b1;
      end
      if (idx_pop_o) begin
        pop_count_q <= pop_count_q + 1'b1;
      end
      if (w_step) begin
        win_seg_q <= win_seg_q + pos_t'(win_step_segs);
        win_field_q <= win_step_field;
        win_k_q <= win_k_q + pos_t'(win_count);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctx_load) begin
      ctx_q.slot <= next_slot;
      ctx_q.any <= next_any;
      ctx_q.lead_valid <= next_lead_valid;
      ctx_q.lead_at_split <= next_lead_at_split;
      ctx_q.lead_seg <= next_lead_seg;
      ctx_q.split_k <= next_split_k;
      ctx_q.fields <= next_fields;
      ctx_q.stride_odd <= next_stride_odd;
      ctx_ins_q <= slot_instr_i[next_slot];
      win_addr_q <= next_seg_addr;
    end else if (w_step) begin
      // Only a strided window reads this address, and its windows always hold every
      // lane, so the step is looked up from the field rather than taken from the lane chain.
      win_addr_q <= va_sum(win_addr_q,
                           stride_times(ctx_q.stride_odd, window_segs(win_field_q, ctx_ins_q.nf)),
                           1'b0);
    end
  end

  // window register

  logic                  a_valid_q;
  window_t               a_q;
  elem_req_t             o_sum;
  lsu_slot_t             o_state;
  logic      [Lanes-1:0] o_wrap;
  logic      [Lanes-1:0] o_keep;
  logic                  o_wrap_any;
  logic      [LaneW-1:0] o_wrap_lane;
  logic                  o_end;
  logic                  o_drop;
  logic                  o_load;
  logic                  elem_free;
  logic                  elem_valid_q;
  elem_req_t             elem_q;
  elem_req_t             elem_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else if (w_emit) begin
      a_valid_q <= 1'b1;
    end else if (o_drop || o_load) begin
      a_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_emit) begin
      a_q <= w_win;
    end
  end

  // address adders and wrap check

  assign o_state   = slot_i[a_q.slot];
  assign elem_free = !elem_valid_q || elem_ready_i;
  assign a_free    = !a_valid_q || o_drop || o_load;

  always_comb begin
    o_sum = '0;
    o_sum.tag = a_q.slot;
    o_sum.store = a_q.store;
    o_sum.fof = a_q.fof;
    o_sum.size = a_q.size;
    o_sum.last = a_q.last;
    for (int l = 0; l < Lanes; l++) begin
      o_sum.lane[l].active = a_q.lane[l].active;
      o_sum.lane[l].idx = a_q.lane[l].k;
      o_sum.lane[l].va = a_q.x + a_q.y[a_q.lane[l].seg] + va_t'(a_q.lane[l].off);
    end
  end

  always_comb begin
    logic [WrapLowW:0] size_less;
    logic              seen;
    size_less = (WrapLowW + 1)'((1 << a_q.size) - 1);
    seen = 1'b0;
    o_wrap_lane = '0;
    for (int l = 0; l < Lanes; l++) begin
      o_wrap[l] = a_q.lane[l].active && (&o_sum.lane[l].va[VaW-1:WrapLowW]) &&
          (({1'b0, o_sum.lane[l].va[WrapLowW-1:0]} + size_less) > (WrapLowW + 1)'(7));
      if (o_wrap[l] && !seen) begin
        o_wrap_lane = LaneW'(l);
      end
      seen = seen || o_wrap[l];
      o_keep[l] = a_q.lane[l].active && !seen;
    end
    o_wrap_any = |o_wrap;
  end

  // output

  // A stopped slot keeps only its last beat, emptied, and only when it has offered one.
  always_comb begin
    logic stopped_here;
    stopped_here = a_valid_q && !closed_q[a_q.slot] && o_state.stop;
    o_end = stopped_here && a_q.last && offered_q[a_q.slot];
    o_drop = a_valid_q && (closed_q[a_q.slot] || (stopped_here && !o_end));
    o_load = a_valid_q && !o_drop && elem_free &&
        (o_end || ((!a_q.store || o_state.committed) && (offered_q[a_q.slot] || !first_hold_i)));
  end

  always_comb begin
    elem_d = o_sum;
    for (int l = 0; l < Lanes; l++) begin
      elem_d.lane[l].active = o_keep[l] && !o_end;
    end
    elem_d.last = a_q.last || o_wrap_any || o_end;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elem_valid_q <= 1'b0;
    end else if (o_load) begin
      elem_valid_q <= 1'b1;
    end else if (elem_ready_i) begin
      elem_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (o_load) begin
      elem_q <= elem_d;
    end
  end

  assign elem_valid_o = elem_valid_q;
  assign elem_o = elem_q;

  // first beats and wrap faults

  logic       beat_first_q;
  tag_t       beat_first_slot_q;
  logic       fault_valid_q;
  lsu_fault_t fault_q;
  logic [LaneW-1:0] fault_lane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_first_q <= 1'b0;
      beat_first_slot_q <= '0;
      fault_valid_q <= 1'b0;
    end else begin
      beat_first_q <= o_load && !offered_q[a_q.slot];
      if (o_load) begin
        beat_first_slot_q <= a_q.slot;
      end
      fault_valid_q <= o_load && !o_end && o_wrap_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (o_load) begin
      fault_q.slot <= a_q.slot;
      fault_q.k <= '0;
      fault_q.cause <= a_q.store ? LsuCauseStoreMisaligned : LsuCauseLoadMisaligned;
      fault_q.part2 <= 1'b0;
      fault_q.tval_valid <= 1'b1;
      fault_q.tval <= '0;
      fault_lane_q <= o_wrap_lane;
    end
  end

  // The element register loads with the fault register and holds the same lanes, so
  // the index and tval are read from it to keep the lane choice off the adders' path.
  always_comb begin
    agu_fault_o = fault_q;
    agu_fault_o.k = elem_q.lane[fault_lane_q].idx;
    agu_fault_o.tval = elem_q.lane[fault_lane_q].va;
  end

  assign beat_first_o = beat_first_q;
  assign beat_first_slot_o = beat_first_slot_q;
  assign agu_fault_valid_o = fault_valid_q;

  // per-slot progress

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q <= '0;
      closed_q <= '0;
      done_q <= '1;
    end else begin
      for (int s = 0; s < LsuSlots; s++) begin
        if (alloc_hit[s]) begin
          offered_q[s] <= 1'b0;
          closed_q[s] <= 1'b0;
          done_q[s] <= 1'b0;
        end else begin
          if (o_load && a_q.slot == tag_t'(s)) begin
            offered_q[s] <= 1'b1;
            if (elem_d.last) begin
              closed_q[s] <= 1'b1;
            end
          end
          if (o_drop && a_q.slot == tag_t'(s) && a_q.last && !closed_q[s]) begin
            closed_q[s] <= 1'b1;
            done_q[s]   <= 1'b1;
          end
          if (elem_valid_q && elem_ready_i && elem_q.last && elem_q.tag == tag_t'(s)) begin
            done_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < LsuSlots; s++) begin
      agu_idle_o[s] = done_q[s] && !alloc_hit[s] && !(ctx_valid_q && ctx_slot == tag_t'(s)) &&
          !(a_valid_q && a_q.slot == tag_t'(s));
    end
  end

  // unused fields
  logic unused_bits;
  assign unused_bits = ^{ctx_ins_q.emul, ctx_ins_q.evl, ctx_ins_q.vstart, ctx_ins_q.stride,
      ctx_state.valid, ctx_state.committed, ctx_state.fault, ctx_state.fault_k, o_state.valid,
      o_state.killed, o_state.fault, o_state.fault_k};

  // build checks
  if (Cfg.index_regs < 1) begin : g_index_regs_check
    $error("the address generator needs at least one index register ahead");
  end
  if (Lanes != 8 || MaxSegs != 512) begin : g_shape_check
    $error("the window and mask chunks are built for eight lanes and 512 segments");
  end

`ifndef SYNTHESIS

  window_segs_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_step && !ctx_indexed |-> 4'(win_step_segs) == window_segs(win_field_q, ctx_ins_q.nf));

  // element port order
  logic      stall_q;
  logic      hold_q;
  elem_req_t stall_elem_q;
  logic      open_q;
  tag_t      open_tag_q;
  logic      open_seen_q;
  elem_idx_t open_high_q;
  logic      beat_sorted;
  logic      beat_any;
  elem_idx_t beat_low;
  elem_idx_t beat_high;
  logic      beat_wraps;

  always_comb begin
    beat_any = 1'b0;
    beat_sorted = 1'b1;
    beat_wraps = 1'b0;
    beat_low = '0;
    beat_high = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (elem_q.lane[l].active) begin
        if (!beat_any) begin
          beat_low = elem_q.lane[l].idx;
        end else if (elem_q.lane[l].idx <= beat_high) begin
          beat_sorted = 1'b0;
        end
        beat_any  = 1'b1;
        beat_high = elem_q.lane[l].idx;
        if ((&elem_q.lane[l].va[VaW-1:WrapLowW]) &&
            (({1'b0, elem_q.lane[l].va[WrapLowW-1:0]} + ((WrapLowW + 1)'(1) << elem_q.size)) >
             (WrapLowW + 1)'(8))) begin
          beat_wraps = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
      hold_q <= 1'b0;
      open_q <= 1'b0;
      open_tag_q <= '0;
      open_seen_q <= 1'b0;
      open_high_q <= '0;
    end else begin
      stall_q <= elem_valid_o && !elem_ready_i;
      hold_q  <= first_hold_i;
      if (elem_valid_o && elem_ready_i) begin
        open_q <= !elem_o.last;
        open_tag_q <= elem_o.tag;
        if (!open_q) begin
          open_seen_q <= beat_any;
        end else if (beat_any) begin
          open_seen_q <= 1'b1;
        end
        if (beat_any) begin
          open_high_q <= beat_high;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    stall_elem_q <= elem_o;
  end

  // the linter counts the reset of this check as a synchronous use of rst_ni
  // verilator lint_off SYNCASYNCNET
  elem_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stall_q |-> elem_valid_o && elem_o == stall_elem_q);
  // verilator lint_on SYNCASYNCNET

  elem_lane_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) elem_valid_o |-> beat_sorted);

  elem_beat_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    elem_valid_o && open_q && open_seen_q && beat_any |-> beat_low > open_high_q);

  elem_contiguous_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    elem_valid_o && open_q |-> elem_o.tag == open_tag_q);

  elem_no_wrap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) elem_valid_o |-> !beat_wraps);

  elem_store_commit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    elem_valid_o && elem_o.store |-> slot_i[elem_o.tag].committed);

  elem_fof_load_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    elem_valid_o && elem_o.fof |-> !elem_o.store);

  elem_slot_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    elem_valid_o |-> slot_i[elem_o.tag].valid && !agu_idle_o[elem_o.tag]);

  first_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_first_o |-> !hold_q);

  first_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_first_o |-> elem_valid_o && !open_q && elem_o.tag == beat_first_slot_o);

  fault_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    agu_fault_valid_o |-> elem_valid_o && elem_o.last && elem_o.tag == agu_fault_o.slot);

  // index registers come in group order, one pop each
  idx_pop_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idx_pop_o |-> idx_valid_i && idx_i.slot == ctx_slot && !ctx_state.killed);

  idx_pop_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_ours |-> idx_count_t'(idx_i.vreg) == pop_count_q);

  // a window never starts at or past the end of its instruction
  window_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_step |-> fields_t'(win_k_q) < ctx_q.fields);

`endif

endmodule
