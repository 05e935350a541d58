module cvt_lsu_agu_setup
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter type instr_t = cvt_lsu_pkg::lsu_instr_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     alloc_valid_i,
    input tag_t                     alloc_slot_i,
    input lsu_slot_t [LsuSlots-1:0] slot_i,
    input instr_t    [LsuSlots-1:0] slot_instr_i,
    input vreg_t     [LsuSlots-1:0] mask_i,
    input tag_mask_t                mask_valid_i,

    input  logic                     seq_free_i,
    output logic                     next_valid_o,
    output tag_t                     next_slot_o,
    output logic                     next_any_o,
    output elem_idx_t                next_first_seg_o,
    output logic      [  ElemIdxW:0] next_first_k_o,
    output logic                     next_lead_valid_o,
    output logic                     next_lead_at_split_o,
    output elem_idx_t                next_lead_seg_o,
    output logic      [  ElemIdxW:0] next_split_k_o,
    output logic      [ElemIdxW+3:0] next_fields_o,
    output va_t                      next_seg_addr_o,
    output va_t       [         3:0] next_stride_odd_o
);

  localparam int unsigned Lanes = NumLanes;
  localparam int unsigned LaneW = $clog2(NumLanes);
  localparam int unsigned MaxSegs = VlenBits;
  localparam int unsigned PosW = ElemIdxW + 1;
  localparam int unsigned FieldsW = PosW + 3;
  localparam int unsigned RunW = PgOffW + 1;
  localparam int unsigned Chunks = MaxSegs / (Lanes * Lanes);

  typedef logic [PosW-1:0] pos_t;
  typedef logic [FieldsW-1:0] fields_t;
  typedef logic [RunW-1:0] run_t;
  typedef logic [MaxSegs-1:0] seg_vec_t;

  // odd multiples 1, 3, 5 and 7 of the stride, lowest first
  typedef va_t [3:0] stride_odd_t;

  typedef struct packed {
    tag_t        slot;
    logic        any;
    elem_idx_t   first_seg;
    fields_t     split_k;
    elem_idx_t   split_seg;
    fields_t     fields;
    stride_odd_t stride_odd;
  } setup_t;

  typedef struct packed {
    tag_t        slot;
    logic        any;
    elem_idx_t   first_seg;
    pos_t        first_k;
    logic        lead_valid;
    logic        lead_at_split;
    elem_idx_t   lead_seg;
    pos_t        split_k;
    fields_t     fields;
    va_t         seg_addr;
    stride_odd_t stride_odd;
  } prep_t;

  // helpers

  function automatic fields_t times_fields(pos_t count, logic [2:0] nf);
    logic [3:0] fields;
    fields = 4'(nf) + 4'd1;
    times_fields = '0;
    for (int b = 0; b < 4; b++) begin
      if (fields[b]) begin
        times_fields = times_fields + (fields_t'(count) << b);
      end
    end
  endfunction

  // The run is at most 512 bytes, so it touches at most two pages and the
  // distance from the base to the end of the first page fits in 13 bits.
  function automatic fields_t page_split(logic start_high, run_t base_low, logic [1:0] eew);
    run_t page_end;
    page_end   = {~start_high, {PgOffW{1'b0}}};
    page_split = fields_t'(run_t'(page_end - base_low) >> eew);
  endfunction

  // one octal digit of the first segment times the stride
  function automatic va_t digit_times(stride_odd_t odd, logic [2:0] digit);
    if (digit == '0) begin
      digit_times = '0;
    end else if (digit[0]) begin
      digit_times = odd[digit[2:1]];
    end else if (digit[1]) begin
      digit_times = odd[digit[2]] << 1;
    end else begin
      digit_times = odd[0] << 2;
    end
  endfunction

  function automatic logic [LaneW-1:0] lowest8(logic [Lanes-1:0] bits);
    lowest8 = '0;
    for (int b = Lanes - 1; b >= 0; b--) begin
      if (bits[b]) begin
        lowest8 = LaneW'(b);
      end
    end
  endfunction

  // lowest set bit of a 512-bit vector as a three-level tree of 8-bit encoders
  function automatic elem_idx_t lowest512(seg_vec_t bits);
    logic [Chunks*Lanes-1:0] group_any;
    logic [       LaneW-1:0] group_low [Chunks*Lanes];
    logic [      Chunks-1:0] super_any;
    logic [       LaneW-1:0] super_low [      Chunks];
    logic [       LaneW-1:0] top;
    logic [       LaneW-1:0] mid;
    for (int g = 0; g < Chunks * Lanes; g++) begin
      group_any[g] = |bits[g*Lanes+:Lanes];
      group_low[g] = lowest8(bits[g*Lanes+:Lanes]);
    end
    for (int h = 0; h < Chunks; h++) begin
      super_any[h] = |group_any[h*Lanes+:Lanes];
      super_low[h] = lowest8(group_any[h*Lanes+:Lanes]);
    end
    top = lowest8(super_any);
    mid = super_low[top];
    lowest512 = {top, mid, group_low[{top, mid}]};
  endfunction

  // active segments in [low, high), all of them when unmasked
  function automatic seg_vec_t seg_range(vreg_t mask, logic masked, pos_t low, pos_t high);
    seg_vec_t from_low;
    seg_vec_t below_high;
    from_low   = '1 << low;
    below_high = ~('1 << high);
    seg_range  = from_low & below_high & (masked ? mask : '1);
  endfunction

  // stage one: first active segment, page split, stride multiples

  tag_t      setup_ptr_q;
  tag_mask_t setup_seen_q;
  logic      setup_alloc;
  logic      setup_valid_q;
  setup_t    setup_q;
  setup_t    setup_d;
  logic      setup_ready;
  logic      setup_fire;
  logic      setup_adv;
  logic      fast_ready;
  logic      fast_load;
  instr_t    u_ins;
  lsu_slot_t u_state;
  seg_vec_t  u_active;
  run_t      u_run_start;
  fields_t   u_split_k     [2];
  elem_idx_t u_split_seg   [2];
  va_t       u_stride;

  assign u_ins = slot_instr_i[setup_ptr_q];
  assign u_state = slot_i[setup_ptr_q];

  // a killed slot may never get its mask, so it does not wait for it
  assign setup_alloc = alloc_valid_i && alloc_slot_i == setup_ptr_q;
  assign setup_ready = u_state.valid && !(setup_seen_q[setup_ptr_q] && !setup_alloc) &&
      (!u_ins.masked || mask_valid_i[setup_ptr_q] || u_state.stop);
  assign setup_fire = setup_ready && (!setup_valid_q || setup_adv);

  always_comb begin
    u_active =
        seg_range(mask_i[setup_ptr_q], u_ins.masked, pos_t'(u_ins.vstart), pos_t'(u_ins.evl));
    u_run_start = u_ins.base[RunW-1:0] +
        (run_t'(times_fields(pos_t'(u_ins.vstart), u_ins.nf)) << u_ins.eew);
    u_stride = u_ins.stride;

    setup_d = '0;
    setup_d.slot = setup_ptr_q;
    setup_d.any = |u_active;
    setup_d.first_seg = lowest512(u_active);
    // Both page ends are tried while the run start is added up, which keeps the
    // division of the split field off the second stage.
    for (int high = 0; high < 2; high++) begin
      u_split_k[high]   = page_split(1'(high), u_ins.base[RunW-1:0], u_ins.eew);
      u_split_seg[high] = field_seg(elem_idx_t'(u_split_k[high]), u_ins.nf);
    end
    setup_d.split_k = u_split_k[u_run_start[RunW-1]];
    setup_d.split_seg = u_split_seg[u_run_start[RunW-1]];
    setup_d.fields = times_fields(pos_t'(u_ins.evl), u_ins.nf);
    setup_d.stride_odd[0] = u_stride;
    setup_d.stride_odd[1] = va_sum(u_stride, u_stride << 1, 1'b0);
    setup_d.stride_odd[2] = va_sum(u_stride, u_stride << 2, 1'b0);
    setup_d.stride_odd[3] = va_sum(u_stride << 3, ~u_stride, 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_ptr_q   <= '0;
      setup_valid_q <= 1'b0;
    end else begin
      if (setup_fire) begin
        setup_ptr_q <= setup_ptr_q + 1'b1;
      end
      if (setup_fire && !fast_load) begin
        setup_valid_q <= 1'b1;
      end else if (setup_adv) begin
        setup_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (setup_fire) begin
      setup_q <= setup_d;
    end
  end

  // stage two: first field, second page's leader, first segment address

  logic      prep_valid_q;
  prep_t     prep_q;
  prep_t     prep_d;
  prep_t     fast_d;
  prep_t     next;
  logic      next_load;
  logic      prep_load;
  instr_t    p_ins;
  logic      p_split_valid;
  elem_idx_t p_split_seg;
  seg_vec_t  p_lead_active;
  elem_idx_t p_lead_seg;
  va_t       p_digit       [3];
  va_t       p_save_sum;
  va_t       p_save_carry;
  va_t       p_pair_sum;
  va_t       p_pair_carry;

  assign p_ins = slot_instr_i[setup_q.slot];

  always_comb begin
    p_split_valid = setup_q.split_k < setup_q.fields;
    p_split_seg = setup_q.split_seg;
    p_lead_active =
        seg_range(mask_i[setup_q.slot], p_ins.masked, pos_t'(p_split_seg), pos_t'(p_ins.evl));
    p_lead_seg = lowest512(p_lead_active);

    prep_d = '0;
    prep_d.slot = setup_q.slot;
    prep_d.any = setup_q.any;
    prep_d.first_seg = setup_q.first_seg;
    prep_d.first_k = pos_t'(times_fields(pos_t'(setup_q.first_seg), p_ins.nf));
    // The split segment leads when it is active. Reading its mask bit instead of
    // comparing with the search result keeps the compare off the critical path.
    prep_d.lead_at_split = !p_ins.masked || mask_i[setup_q.slot][p_split_seg];
    prep_d.lead_seg = p_lead_seg;
    prep_d.split_k = pos_t'(setup_q.split_k);
    prep_d.lead_valid = p_split_valid && (|p_lead_active) &&
        (pos_t'(setup_q.split_k) > prep_d.first_k);
    prep_d.fields = setup_q.fields;

    // base and three digit products reduced to two words, then one sum
    p_digit[0] = digit_times(setup_q.stride_odd, setup_q.first_seg[2:0]);
    p_digit[1] = digit_times(setup_q.stride_odd, setup_q.first_seg[5:3]) << 3;
    p_digit[2] = digit_times(setup_q.stride_odd, setup_q.first_seg[8:6]) << 6;
    p_save_sum = p_ins.base ^ p_digit[0] ^ p_digit[1];
    p_save_carry = ((p_ins.base & p_digit[0]) | (p_ins.base & p_digit[1]) |
        (p_digit[0] & p_digit[1])) << 1;
    p_pair_sum = p_save_sum ^ p_save_carry ^ p_digit[2];
    p_pair_carry = ((p_save_sum & p_save_carry) | (p_save_sum & p_digit[2]) |
        (p_save_carry & p_digit[2])) << 1;
    prep_d.seg_addr = va_sum(p_pair_sum, p_pair_carry, 1'b0);

    prep_d.stride_odd = setup_q.stride_odd;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_valid_q <= 1'b0;
    end else if (prep_load) begin
      prep_valid_q <= 1'b1;
    end else if (next_load) begin
      prep_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prep_load) begin
      prep_q <= prep_d;
    end
  end

  // An unmasked instruction with vstart 0 starts at its base, and its split field
  // leads the second page, so an idle sequencer takes it in the allocation cycle.
  assign fast_ready = setup_ready && !setup_valid_q && !prep_valid_q && !u_ins.masked &&
      u_ins.vstart == '0;
  assign fast_load = fast_ready && seq_free_i;

  always_comb begin
    fast_d = '0;
    fast_d.slot = setup_ptr_q;
    fast_d.any = u_ins.evl != '0;
    fast_d.lead_at_split = 1'b1;
    fast_d.split_k = pos_t'(setup_d.split_k);
    fast_d.lead_valid = setup_d.split_k < setup_d.fields && setup_d.split_k != '0;
    fast_d.fields = setup_d.fields;
    fast_d.seg_addr = u_ins.base;
    fast_d.stride_odd = setup_d.stride_odd;
  end

  // next instruction for the sequencer

  // An idle sequencer takes the instruction straight from the second stage to save
  // a cycle. The prepared register only holds the one behind the sequencer.
  assign next_valid_o = prep_valid_q || setup_valid_q || fast_ready;
  assign next_load = seq_free_i && next_valid_o;
  assign prep_load = setup_valid_q && (prep_valid_q ? next_load : !seq_free_i);
  assign setup_adv = prep_load || (next_load && !prep_valid_q && setup_valid_q);

  always_comb begin
    if (prep_valid_q) begin
      next = prep_q;
    end else if (setup_valid_q) begin
      next = prep_d;
    end else begin
      next = fast_d;
    end
  end

  assign next_slot_o = next.slot;
  assign next_any_o = next.any;
  assign next_first_seg_o = next.first_seg;
  assign next_first_k_o = next.first_k;
  assign next_lead_valid_o = next.lead_valid;
  assign next_lead_at_split_o = next.lead_at_split;
  assign next_lead_seg_o = next.lead_seg;
  assign next_split_k_o = next.split_k;
  assign next_fields_o = next.fields;
  assign next_seg_addr_o = next.seg_addr;
  assign next_stride_odd_o = next.stride_odd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_seen_q <= '0;
    end else begin
      for (int s = 0; s < LsuSlots; s++) begin
        // setup can take a slot in its allocation cycle
        if (setup_fire && setup_ptr_q == tag_t'(s)) begin
          setup_seen_q[s] <= 1'b1;
        end else if (alloc_valid_i && alloc_slot_i == tag_t'(s)) begin
          setup_seen_q[s] <= 1'b0;
        end
      end
    end
  end

  // unused fields
  logic unused_bits;
  assign unused_bits = ^{u_ins.form, u_ins.store, u_ins.fof, u_ins.idx_eew, u_ins.emul,
      u_ins.idx_emul, u_state.committed, u_state.killed, u_state.fault, u_state.fault_k,
      p_ins.form, p_ins.store, p_ins.fof, p_ins.eew, p_ins.idx_eew, p_ins.emul, p_ins.idx_emul,
      p_ins.vstart, p_ins.stride};

  if (MaxSegs != 512 || Lanes != 8) begin : g_shape_check
    $error("the segment search is built for 512 segments in groups of eight");
  end

`ifndef SYNTHESIS

  instr_legal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    setup_adv |-> setup_q.fields <= fields_t'(MaxSegs));

  // the fast path only starts an instruction with nothing older in either stage
  fast_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fast_load |-> setup_fire && !setup_valid_q && !prep_valid_q);

  next_slot_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_load |-> slot_i[next.slot].valid);

  // slots reach the sequencer in ring order
  tag_t next_expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_expect_q <= '0;
    end else if (next_load) begin
      next_expect_q <= next.slot + 1'b1;
    end
  end

  next_ring_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_load |-> next.slot == next_expect_q);

`endif

endmodule
