module cvt_lsu_store
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter cvt_lsu_cfg_t Cfg = LsuDefaultCfg,
    parameter type instr_t = cvt_lsu_pkg::lsu_instr_t,
    parameter type mem_req_t = cvt_lsu_pkg::lsu_mem_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    input lsu_slot_t [LsuSlots-1:0] slot_i,
    input instr_t    [LsuSlots-1:0] slot_instr_i,
    input rows_t     [LsuSlots-1:0] sd_rows_i,

    input logic      rsp_err_valid_i,
    input tag_t      rsp_err_slot_i,
    input elem_idx_t rsp_err_k_i,
    input logic      deny_valid_i,
    input tag_t      deny_slot_i,
    input elem_idx_t deny_k_i,
    input logic      check_valid_i,
    input tag_t      check_slot_i,
    input elem_idx_t check_k_i,
    input logic      check_drop_i,
    input logic      check_trim_i,
    input logic      pmp_deny_i,

    input  logic     req_valid_i,
    input  lsu_req_t req_i,
    output logic     req_ready_o,
    output logic     req_direct_o,

    output logic  [NumBanks-1:0] buf_rd_en_o,
    output tag_t  [NumBanks-1:0] buf_rd_slot_o,
    input  vreg_t [NumBanks-1:0] buf_rd_data_i,

    output logic     mem_req_valid_o,
    output mem_req_t mem_req_o,
    input  logic     mem_req_ready_i,

    output tag_mask_t st_busy_o,
    output logic      lid_drop_valid_o,
    output lid_t      lid_drop_o
);

  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned WordBytes = 8;
  localparam int unsigned WordBits = WordBytes * 8;
  localparam int unsigned WordsPerRow = LineBytes / WordBytes;
  localparam int unsigned NumWords = NumBanks * WordsPerRow;
  localparam int unsigned WordIdxW = $clog2(NumWords);
  localparam int unsigned ByteIdxW = $clog2(WordBytes);
  localparam int unsigned PosW = 9;
  localparam int unsigned SizeW = 4;
  localparam int unsigned StepW = 4;
  localparam int unsigned GroupByteW = ElemIdxW + 3;
  localparam int unsigned RowOffW = GrpOffW - LineOffW;

  typedef logic signed [PosW-1:0] pos_t;
  typedef logic [SizeW-1:0] size_t;
  typedef logic [WordIdxW-1:0] word_idx_t;
  typedef logic [ByteIdxW-1:0] byte_idx_t;
  typedef logic [WordBits-1:0] word_t;
  typedef logic [NumWords-1:0][WordBits-1:0] words_t;

  // one field or field part to place
  typedef struct packed {
    logic                valid;
    logic [LineOffW-1:0] off;
    logic [2:0]          skip;
    elem_idx_t           seg;
    logic [2:0]          field;
  } place_t;

  // first and last field of a request, and the line offset where the last one starts
  typedef struct packed {
    elem_idx_t           first_k;
    elem_idx_t           last_k;
    logic [LineOffW-1:0] last_off;
  } span_t;

  // a fault found in this cycle
  typedef struct packed {
    logic      valid;
    tag_t      slot;
    elem_idx_t k;
  } fault_now_t;

  typedef struct packed {
    tag_t       slot;
    logic       store;
    line_t      line;
    line_be_t   be;
    line_data_t data;
    lid_t       lid;
    span_t      span;
  } out_entry_t;

  // segment step and field number of the field t places after field zero
  function automatic logic [2*StepW-1:0] seg_step(logic [StepW-1:0] t, logic [2:0] nf);
    logic [  StepW-1:0] fields;
    logic [  StepW-1:0] wraps;
    logic [2*StepW-1:0] product;
    fields = StepW'(nf) + StepW'(1);
    wraps  = '0;
    for (int m = 1; m < 2 ** StepW; m++) begin
      if ((2 * StepW)'(t) >= (2 * StepW)'(m) * (2 * StepW)'(fields)) begin
        wraps += StepW'(1);
      end
    end
    product = (2 * StepW)'(wraps) * (2 * StepW)'(fields);
    return {wraps, StepW'((2 * StepW)'(t) - product)};
  endfunction

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // request stage, one pass a cycle
  logic                       s1_valid_q;
  lsu_req_t                   s1_req_q;
  logic                       s1_first_q;
  elem_idx_t                  s1_seg_q;
  logic       [          2:0] s1_field_q;
  pos_t                       s1_pos_q;
  logic       [ LineOffW-1:0] s1_last_byte_q;

  lsu_instr_t                 req_instr;
  logic       [          1:0] s1_eew_q;
  logic       [          1:0] s1_emul_q;
  logic       [          2:0] s1_nf_q;
  logic                       s1_killed;
  span_t                      s1_span_q;
  logic                       s1_cut_q;
  logic                       s1_rows_ok;
  logic                       s1_credit;
  logic                       s1_issue;
  logic                       s1_last;
  pos_t                       s1_next_pos;
  logic       [  2*StepW-1:0] s1_next_step;
  logic                       req_take;

  // pack stage control, registered at the pass
  logic                       s2_valid_q;
  logic                       s2_cut_q;
  logic                       s2_first_q;
  logic                       s2_last_q;
  logic                       s2_line_q;
  tag_t                       s2_slot_q;
  logic                       s2_store_q;
  line_t                      s2_addr_q;
  line_be_t                   s2_be_q;
  lid_t                       s2_lid_q;
  span_t                      s2_span_q;
  word_idx_t  [ MaxParts-1:0] s2_word_q;
  byte_idx_t  [ MaxParts-1:0] s2_rot_q;
  line_be_t   [ MaxParts-1:0] s2_sel_q;
  rows_t                      s2_lo_q;
  rows_t                      s2_hi_q;
  logic       [ LineOffW-1:0] s2_shift_q;

  word_idx_t  [ MaxParts-1:0] pass_word;
  byte_idx_t  [ MaxParts-1:0] pass_rot;
  line_be_t   [ MaxParts-1:0] pass_sel;
  line_be_t   [ MaxParts-1:0] pass_cover;
  place_t     [ MaxParts-1:0] place;
  rows_t                      pass_rows;
  rows_t                      line_lo;
  rows_t                      line_hi;

  // output queue, entry 0 drives the memory port
  out_entry_t [ OutDepth-1:0] out_q;
  logic       [ OutDepth-1:0] out_valid_q;
  logic       [ OutDepth-1:0] out_open_q;
  logic       [ OutDepth-1:0] out_cut_q;
  logic                       out_offered_q;
  logic       [ OutDepth-1:0] out_deny_drop_q;
  logic       [ OutDepth-1:0] out_deny_trim_q;
  logic                       s1_deny_drop_q;
  logic                       s1_deny_trim_q;
  logic                       s2_deny_drop_q;
  logic                       s2_deny_trim_q;
  logic       [OutCountW-1:0] out_count;
  logic                       out_pop;
  logic                       out_drop;
  logic                       out_push;
  logic                       bypass;
  logic                       bypass_offer;
  logic                       bypass_take;
  logic                       head_denied;
  logic                       path_empty;
  logic                       direct;
  logic                       head_dead;
  line_data_t                 packed_data;

  // element width and counts are taken with the request, off the slot's input path
  assign req_instr = lsu_instr_t'(slot_instr_i[req_i.slot]);
  assign s1_killed = slot_i[s1_req_q.slot].killed;

  // faults against the requests held here
  //
  // A response error or a PMP deny found after a request left issue must keep it from being
  // offered with a byte at or above the fault. Each stage and queue entry compares the fault
  // with its own first and last field in the cycle the fault is found and registers the
  // result, so the memory request valid sees no compare. A fault at or below the first
  // field sets the cut bit, and the request is dropped. Only a deny of a field's second
  // part can lie above the first field, and then it reaches the last field alone, whose
  // bytes are cleared from their line offset up.
  fault_now_t                err_now;
  fault_now_t                deny_now;
  span_t                     take_span;
  logic                      take_cut;
  logic                      s1_cut;
  logic                      s1_trim;
  logic                      s2_cut;
  logic                      s2_trim;
  logic       [OutDepth-1:0] out_cut;
  logic       [OutDepth-1:0] out_trim;

  assign err_now  = '{valid: rsp_err_valid_i, slot: rsp_err_slot_i, k: rsp_err_k_i};
  assign deny_now = '{valid: deny_valid_i, slot: deny_slot_i, k: deny_k_i};

  // the fault lies at or below field k of a request of the slot
  function automatic logic reaches(fault_now_t fault, tag_t slot, elem_idx_t k);
    return fault.valid && fault.slot == slot && k >= fault.k;
  endfunction

  // bytes below a line offset
  function automatic line_be_t below(logic [LineOffW-1:0] off);
    line_be_t keep;
    for (int j = 0; j < LineBytes; j++) begin
      keep[j] = j < int'(off);
    end
    return keep;
  endfunction

  always_comb begin
    logic     [LineOffW-1:0] last;
    grp_off_t                at;
    logic     [         2:0] into;
    last = last_enabled(req_i.be);
    at = req_i.grp_off + grp_off_t'(last);
    into = 3'(at) & ((3'd1 << req_instr.eew) - 3'd1);
    take_span.first_k = req_i.first_k;
    take_span.last_k = elem_idx_t'(at >>> req_instr.eew);
    take_span.last_off = (last >= LineOffW'(into)) ? last - LineOffW'(into) : '0;
    if (req_i.kind == ReqElem) begin
      for (int p = 0; p < MaxParts; p++) begin
        if (req_i.part[p].valid) begin
          take_span.last_k   = req_i.part[p].k;
          take_span.last_off = req_i.part[p].off;
        end
      end
    end
  end

  // issue faults or cuts its own request at a deny, so a deny never reaches a take
  assign take_cut = reaches(err_now, req_i.slot, req_i.first_k);
  assign s1_cut = reaches(
      err_now, s1_req_q.slot, s1_span_q.first_k
  ) || reaches(
      deny_now, s1_req_q.slot, s1_span_q.first_k
  ) || (s1_deny_drop_q && pmp_deny_i);
  assign s1_trim = (reaches(deny_now, s1_req_q.slot, s1_span_q.last_k) ||
                    (s1_deny_trim_q && pmp_deny_i)) && !s1_cut;
  assign s2_cut = reaches(
      err_now, s2_slot_q, s2_span_q.first_k
  ) || reaches(
      deny_now, s2_slot_q, s2_span_q.first_k
  ) || (s2_deny_drop_q && pmp_deny_i);
  assign s2_trim = (reaches(deny_now, s2_slot_q, s2_span_q.last_k) ||
                    (s2_deny_trim_q && pmp_deny_i)) && !s2_cut;

  // an offered request stays as it is
  always_comb begin
    for (int e = 0; e < OutDepth; e++) begin
      out_cut[e] = reaches(err_now, out_q[e].slot, out_q[e].span.first_k) ||
          reaches(deny_now, out_q[e].slot, out_q[e].span.first_k) ||
          (out_deny_drop_q[e] && pmp_deny_i);
      out_trim[e] = (reaches(deny_now, out_q[e].slot, out_q[e].span.last_k) ||
                     (out_deny_trim_q[e] && pmp_deny_i)) && !out_cut[e] &&
          !(e == 0 && out_offered_q);
    end
  end

  // A deny answered in this cycle must already cut a request that is first offered in it.
  // Each stage and entry therefore compares its fields with the part under check a cycle
  // ahead, and only the registered result meets the answer.
  fault_now_t check_now;

  assign check_now = '{valid: check_valid_i, slot: check_slot_i, k: check_k_i};

  function automatic logic [1:0] check_hit(fault_now_t check, tag_t slot, elem_idx_t first_k,
                                           elem_idx_t last_k);
    logic drop;
    drop = reaches(check, slot, first_k);
    return {drop, reaches(check, slot, last_k) && !drop};
  endfunction

  // highest enabled byte, for the end of a segment line
  function automatic logic [LineOffW-1:0] last_enabled(line_be_t be);
    logic [LineOffW-1:0] last;
    last = '0;
    for (int j = 0; j < LineBytes; j++) begin
      if (be[j]) begin
        last = LineOffW'(j);
      end
    end
    return last;
  endfunction

  // fields of this pass
  always_comb begin
    for (int s = 0; s < MaxParts; s++) begin
      pos_t               pos;
      logic [2*StepW-1:0] step;
      pos = s1_pos_q + pos_t'(s << s1_eew_q);
      step = seg_step(StepW'(s1_field_q) + StepW'(s), s1_nf_q);
      place[s] = '0;
      if (s1_req_q.kind == ReqElem) begin
        place[s].valid = s1_req_q.part[s].valid;
        place[s].off   = s1_req_q.part[s].off;
        place[s].skip  = s1_req_q.part[s].skip;
        place[s].seg   = s1_req_q.part[s].seg;
        place[s].field = s1_req_q.part[s].field;
      end else if (s1_req_q.kind == ReqSeg) begin
        place[s].valid = pos < pos_t'(LineBytes);
        if (pos < 0) begin
          place[s].off  = '0;
          place[s].skip = 3'(-pos);
        end else begin
          place[s].off  = LineOffW'(pos);
          place[s].skip = '0;
        end
        place[s].seg   = s1_seg_q + elem_idx_t'(step[2*StepW-1:StepW]);
        place[s].field = 3'(step[StepW-1:0]);
      end
    end
  end

  // source word, byte rotation and line bytes of each field
  always_comb begin
    for (int s = 0; s < MaxParts; s++) begin
      logic  [GroupByteW-1:0] group_byte;
      logic  [   RegIdxW-1:0] row;
      size_t                  size;
      size_t                  room;
      logic  [ WordBytes-1:0] run;
      group_byte = GroupByteW'(place[s].seg) << s1_eew_q;
      row = (place[s].field << s1_emul_q) + RegIdxW'(group_byte[GroupByteW-1:LineOffW]);
      pass_word[s] = {row, group_byte[LineOffW-1:ByteIdxW]};
      pass_rot[s] = group_byte[ByteIdxW-1:0] + place[s].skip - place[s].off[ByteIdxW-1:0];
      size = (size_t'(1) << s1_eew_q) - size_t'(place[s].skip);
      room = size_t'(7'(LineBytes) - 7'(place[s].off));
      if ((7'(LineBytes) - 7'(place[s].off)) < 7'(size)) begin
        size = room;
      end
      run = WordBytes'((9'(1) << size) - 9'(1));
      pass_cover[s] = place[s].valid ? (line_be_t'(run) << place[s].off) : '0;
    end

    // a later part wins a shared byte
    for (int s = 0; s < MaxParts; s++) begin
      line_be_t later;
      later = '0;
      for (int t = s + 1; t < MaxParts; t++) begin
        later |= pass_cover[t];
      end
      pass_sel[s] = pass_cover[s] & ~later & s1_req_q.be;
      if (!s1_req_q.store || (s1_req_q.kind == ReqLine)) begin
        pass_sel[s] = '0;
      end
    end
  end

  // two rows of a plain line
  always_comb begin
    logic signed [RowOffW-1:0] row_lo;
    row_lo = RowOffW'(s1_req_q.grp_off >>> LineOffW);
    for (int r = 0; r < NumBanks; r++) begin
      line_lo[r] = row_lo == RowOffW'(r);
      line_hi[r] = row_lo == RowOffW'(r - 1);
    end
    if (!s1_req_q.store || (s1_req_q.kind != ReqLine)) begin
      line_lo = '0;
      line_hi = '0;
    end
  end

  // pass control
  assign s1_rows_ok = !s1_req_q.store || s1_killed ||
      ((s1_req_q.rows & ~sd_rows_i[s1_req_q.slot]) == '0);
  // A new entry is taken only if the queue has room without this cycle's pop, so the memory
  // port's ready never reaches the buffer read enables.
  assign s1_credit = !s1_first_q ||
      (out_count + OutCountW'(s2_valid_q && s2_first_q) < OutCountW'(OutDepth));
  assign s1_issue = s1_valid_q && s1_rows_ok && s1_credit;
  assign s1_next_pos = s1_pos_q + pos_t'(WordBytes << s1_eew_q);
  assign s1_next_step = seg_step(StepW'(s1_field_q) + StepW'(MaxParts), s1_nf_q);
  assign s1_last = (s1_req_q.kind != ReqSeg) || !s1_req_q.store ||
      (s1_next_pos > pos_t'({1'b0, s1_last_byte_q}));

  // A load that finds the path empty goes to the memory port from the second issue stage,
  // and is taken there. Everything else passes through the request stage in order.
  assign path_empty = !s1_valid_q && !s2_valid_q && (out_valid_q == '0) && (out_open_q == '0);
  assign req_direct_o = active_q && path_empty && !req_i.store;
  assign direct = req_valid_i && req_direct_o;
  assign req_ready_o = req_direct_o ? mem_req_ready_i :
      active_q && (!s1_valid_q || (s1_issue && s1_last));
  assign req_take = req_valid_i && req_ready_o && !req_direct_o;

  assign pass_rows = s1_req_q.store ? s1_req_q.rows : '0;
  assign buf_rd_en_o = s1_issue ? pass_rows : '0;
  assign buf_rd_slot_o = {NumBanks{s1_req_q.slot}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (req_take) begin
      s1_valid_q <= 1'b1;
    end else if (s1_issue && s1_last) begin
      s1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_cut_q <= 1'b0;
    end else if (req_take) begin
      s1_cut_q <= take_cut;
    end else if (s1_cut) begin
      s1_cut_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_deny_drop_q <= 1'b0;
      s1_deny_trim_q <= 1'b0;
      s2_deny_drop_q <= 1'b0;
      s2_deny_trim_q <= 1'b0;
    end else begin
      if (req_take) begin
        s1_deny_drop_q <= check_drop_i;
        s1_deny_trim_q <= check_trim_i;
      end else begin
        {s1_deny_drop_q, s1_deny_trim_q} <= check_hit(
            check_now, s1_req_q.slot, s1_span_q.first_k, s1_span_q.last_k
        );
      end
      {s2_deny_drop_q, s2_deny_trim_q} <= s1_issue ? check_hit(
          check_now, s1_req_q.slot, s1_span_q.first_k, s1_span_q.last_k
      ) : 2'b00;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_take) begin
      s1_req_q <= req_i;
      s1_span_q <= take_span;
      s1_eew_q <= req_instr.eew;
      s1_emul_q <= req_instr.emul;
      s1_nf_q <= req_instr.nf;
      s1_first_q <= 1'b1;
      s1_seg_q <= req_i.part[0].seg;
      s1_field_q <= req_i.part[0].field;
      s1_pos_q <= pos_t'(req_i.part[0].off) - pos_t'(req_i.part[0].skip);
      s1_last_byte_q <= last_enabled(req_i.be);
    end else begin
      if (s1_issue) begin
        s1_first_q <= 1'b0;
        s1_pos_q   <= s1_next_pos;
        s1_seg_q   <= s1_seg_q + elem_idx_t'(s1_next_step[2*StepW-1:StepW]);
        s1_field_q <= 3'(s1_next_step[StepW-1:0]);
      end
      if (s1_trim) begin
        s1_req_q.be <= s1_req_q.be & below(s1_span_q.last_off);
      end
    end
  end

  // pack stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_cut_q   <= 1'b0;
    end else begin
      s2_valid_q <= s1_issue;
      if (s1_issue) begin
        s2_cut_q <= s1_cut_q || s1_cut;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_issue) begin
      s2_first_q <= s1_first_q;
      s2_last_q <= s1_last;
      s2_line_q <= s1_req_q.kind == ReqLine;
      s2_slot_q <= s1_req_q.slot;
      s2_store_q <= s1_req_q.store;
      s2_addr_q <= s1_req_q.line;
      s2_be_q <= s1_trim ? s1_req_q.be & below(s1_span_q.last_off) : s1_req_q.be;
      s2_lid_q <= s1_req_q.lid;
      s2_span_q <= s1_span_q;
      s2_word_q <= pass_word;
      s2_rot_q <= pass_rot;
      s2_sel_q <= pass_sel;
      s2_lo_q <= line_lo;
      s2_hi_q <= line_hi;
      s2_shift_q <= s1_req_q.grp_off[LineOffW-1:0];
    end
  end

  // Field bytes are gathered one aligned word per part, rotated into place and merged by
  // one-hot byte selects, so the pack stage holds no adder or comparator.
  always_comb begin
    words_t     words;
    line_data_t merged;
    line_data_t lo_row;
    line_data_t hi_row;
    line_data_t line_data;
    words  = words_t'(buf_rd_data_i);
    merged = '0;
    for (int s = 0; s < MaxParts; s++) begin
      word_t word;
      word_t rotated;
      word = words[s2_word_q[s]];
      rotated = word_t'({word, word} >> (s2_rot_q[s] * 8));
      for (int j = 0; j < LineBytes; j++) begin
        if (s2_sel_q[s][j]) begin
          merged[j*8+:8] |= rotated[(j%WordBytes)*8+:8];
        end
      end
    end

    lo_row = '0;
    hi_row = '0;
    for (int r = 0; r < NumBanks; r++) begin
      if (s2_lo_q[r]) begin
        lo_row |= buf_rd_data_i[r];
      end
      if (s2_hi_q[r]) begin
        hi_row |= buf_rd_data_i[r];
      end
    end
    line_data = line_data_t'({hi_row, lo_row} >> (s2_shift_q * 8));
    for (int j = 0; j < LineBytes; j++) begin
      if (!s2_be_q[j]) begin
        line_data[j*8+:8] = '0;
      end
    end

    packed_data = s2_line_q ? line_data : merged;
  end

  // output queue
  always_comb begin
    out_count = '0;
    for (int e = 0; e < OutDepth; e++) begin
      out_count += OutCountW'(out_valid_q[e] || out_open_q[e]);
    end
  end

  // A one-pass line is offered straight from the pack stage while the queue is empty, and
  // is queued only if it is not taken. This saves a cycle of load and store latency.
  assign bypass = s2_valid_q && s2_first_q && s2_last_q && (out_count == '0) &&
      !slot_i[s2_slot_q].killed && !s2_cut_q;
  assign bypass_offer = bypass && !(s2_deny_drop_q && pmp_deny_i);
  assign bypass_take = bypass_offer && mem_req_ready_i;

  // A killed or cut request is dropped only at the head, one a cycle, because the drop port
  // reports one load identifier a cycle.
  assign head_dead = slot_i[out_q[0].slot].killed || out_cut_q[0];
  assign head_denied = out_deny_drop_q[0] && pmp_deny_i;
  assign mem_req_valid_o = direct || bypass_offer ||
      (out_valid_q[0] && (out_offered_q || !(head_dead || head_denied)));
  assign out_drop = out_valid_q[0] && !out_offered_q && head_dead;
  assign out_pop = (out_valid_q[0] && mem_req_valid_o && mem_req_ready_i) || out_drop;
  assign out_push = s2_valid_q && !bypass_take;

  always_comb begin
    lsu_mem_req_t request;
    if (req_direct_o) begin
      request.store = 1'b0;
      request.line  = req_i.line;
      request.be    = req_i.be;
      request.data  = '0;
      request.lid   = req_i.lid;
    end else if (out_valid_q[0]) begin
      request.store = out_q[0].store;
      request.line  = out_q[0].line;
      request.be    = out_q[0].be;
      if (out_deny_trim_q[0] && pmp_deny_i && !out_offered_q) begin
        request.be = out_q[0].be & below(out_q[0].span.last_off);
      end
      request.data  = out_q[0].data;
      request.lid   = out_q[0].lid;
    end else begin
      request.store = s2_store_q;
      request.line  = s2_addr_q;
      request.be    = s2_be_q;
      if (s2_deny_trim_q && pmp_deny_i) begin
        request.be = s2_be_q & below(s2_span_q.last_off);
      end
      request.data  = packed_data;
      request.lid   = s2_lid_q;
    end
    mem_req_o = mem_req_t'(request);
  end

  assign lid_drop_valid_o = out_drop && !out_q[0].store;
  assign lid_drop_o = out_q[0].lid;

  // an unfinished segment line stays open in the entry after the last complete one
  logic [OutCountW-1:0] out_target;

  assign out_target = out_count - OutCountW'(out_pop) - OutCountW'(!s2_first_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
      out_open_q <= '0;
      out_cut_q <= '0;
      out_offered_q <= 1'b0;
      out_deny_drop_q <= '0;
      out_deny_trim_q <= '0;
    end else begin
      for (int e = 0; e < OutDepth; e++) begin
        tag_t      slot;
        elem_idx_t first_k;
        elem_idx_t last_k;
        if (out_push && (out_target == OutCountW'(e)) && s2_first_q) begin
          slot    = s2_slot_q;
          first_k = s2_span_q.first_k;
          last_k  = s2_span_q.last_k;
        end else if (out_pop && (e + 1 < OutDepth)) begin
          slot    = out_q[(e+1)%OutDepth].slot;
          first_k = out_q[(e+1)%OutDepth].span.first_k;
          last_k  = out_q[(e+1)%OutDepth].span.last_k;
        end else begin
          slot    = out_q[e].slot;
          first_k = out_q[e].span.first_k;
          last_k  = out_q[e].span.last_k;
        end
        {out_deny_drop_q[e], out_deny_trim_q[e]} <= check_hit(check_now, slot, first_k, last_k);
      end
      for (int e = 0; e < OutDepth; e++) begin
        logic next_valid;
        logic next_open;
        logic next_cut;
        if (out_pop) begin
          next_valid = (e + 1 < OutDepth) && out_valid_q[(e+1)%OutDepth];
          next_open  = (e + 1 < OutDepth) && out_open_q[(e+1)%OutDepth];
          next_cut   = (e + 1 < OutDepth) && (out_cut_q[(e+1)%OutDepth] || out_cut[(e+1)%OutDepth]);
        end else begin
          next_valid = out_valid_q[e];
          next_open  = out_open_q[e];
          next_cut   = out_cut_q[e] || out_cut[e];
        end
        if (out_push && (out_target == OutCountW'(e))) begin
          next_valid = s2_last_q;
          next_open  = !s2_last_q;
          next_cut   = s2_cut_q || s2_cut || (!s2_first_q && next_cut);
        end
        out_valid_q[e] <= next_valid;
        out_open_q[e]  <= next_open;
        out_cut_q[e]   <= next_cut;
      end
      if (out_pop || bypass_take || direct) begin
        out_offered_q <= 1'b0;
      end else if (mem_req_valid_o) begin
        out_offered_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < OutDepth; e++) begin
      out_entry_t source;
      logic       source_trim;
      source = (out_pop && (e + 1 < OutDepth)) ? out_q[(e+1)%OutDepth] : out_q[e];
      source_trim = (out_pop && (e + 1 < OutDepth)) ? out_trim[(e+1)%OutDepth] : out_trim[e];
      if (source_trim) begin
        source.be = source.be & below(source.span.last_off);
      end
      if (out_push && (out_target == OutCountW'(e))) begin
        if (s2_first_q) begin
          out_q[e].slot <= s2_slot_q;
          out_q[e].store <= s2_store_q;
          out_q[e].line <= s2_addr_q;
          out_q[e].be <= s2_trim ? s2_be_q & below(s2_span_q.last_off) : s2_be_q;
          out_q[e].lid <= s2_lid_q;
          out_q[e].span <= s2_span_q;
          out_q[e].data <= packed_data;
        end else begin
          out_q[e] <= source;
          out_q[e].data <= source.data | packed_data;
        end
      end else if (out_pop && (e + 1 < OutDepth)) begin
        out_q[e] <= source;
      end else if (source_trim) begin
        out_q[e].be <= source.be;
      end
    end
  end

  // unused fields
  logic unused;

  always_comb begin
    unused = ^{s1_req_q.first_k, s1_req_q.first_part2, req_instr.form, req_instr.store, req_instr.fof,
               req_instr.idx_eew, req_instr.idx_emul, req_instr.masked, req_instr.evl,
               req_instr.vstart, req_instr.base, req_instr.stride};
    for (int s = 0; s < MaxParts; s++) begin
      unused ^= ^s1_req_q.part[s].k;
    end
  end

  // busy slots, from registered state only
  always_comb begin
    st_busy_o = '0;
    if (s1_valid_q) begin
      st_busy_o[s1_req_q.slot] = 1'b1;
    end
    if (s2_valid_q) begin
      st_busy_o[s2_slot_q] = 1'b1;
    end
    for (int e = 0; e < OutDepth; e++) begin
      if (out_valid_q[e] || out_open_q[e]) begin
        st_busy_o[out_q[e].slot] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // disable iff on the asynchronous reset is not a synchronous use of it
  // verilator lint_off SYNCASYNCNET

  // both handshakes held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_valid_o && !mem_req_ready_i |=> mem_req_valid_o && $stable(
      mem_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      direct && !mem_req_ready_i |=> direct && $stable(
      req_i
  ));

  // no request of a killed slot offered in a new cycle
  logic direct_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      direct_held_q <= 1'b0;
    end else begin
      direct_held_q <= direct && !mem_req_ready_i;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      direct && !direct_held_q |-> !slot_i[req_i.slot].killed);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_valid_o && !direct && !out_offered_q |->
      !slot_i[out_valid_q[0] ? out_q[0].slot : s2_slot_q].killed);

  // no cut request offered in a new cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_valid_o && !direct && !out_offered_q |->
      !(out_valid_q[0] ? out_cut_q[0] : s2_cut_q));

  // Requests leave issue in field order, so a response error found later lies at or below
  // the first field of every request held here, and a deny of a second part reaches only
  // the last field. The cut by line offset relies on this.
  function automatic logic fault_fits(fault_now_t err, fault_now_t deny, tag_t slot,
                                      elem_idx_t first_k, elem_idx_t last_k);
    return !(reaches(err, slot, last_k) && !reaches(err, slot, first_k)) &&
        !(reaches(deny, slot, last_k) && !reaches(deny, slot, first_k) && deny.k != last_k);
  endfunction

  logic                take_fits;
  logic                s1_fits;
  logic                s2_fits;
  logic [OutDepth-1:0] out_fits;

  assign take_fits = fault_fits(err_now, deny_now, req_i.slot, take_span.first_k, take_span.last_k);

  assign s1_fits = fault_fits(
      err_now, deny_now, s1_req_q.slot, s1_span_q.first_k, s1_span_q.last_k
  );
  assign s2_fits = fault_fits(err_now, deny_now, s2_slot_q, s2_span_q.first_k, s2_span_q.last_k);
  always_comb begin
    for (int e = 0; e < OutDepth; e++) begin
      out_fits[e] =
          fault_fits(err_now, deny_now, out_q[e].slot, out_q[e].span.first_k, out_q[e].span.last_k);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_take |-> !reaches(deny_now, req_i.slot, take_span.last_k));
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_take |-> take_fits);
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid_q |-> s1_fits);
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q |-> s2_fits);
  for (genvar e = 0; e < OutDepth; e++) begin : gen_cut_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid_q[e] || out_open_q[e] |-> out_fits[e]);
  end

  // output queue bounds and packing
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_push |-> out_target < OutCountW'(OutDepth));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && !s2_first_q |-> out_open_q[out_target + OutCountW'(out_pop)]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && s2_first_q |-> (out_open_q == '0));
  for (genvar e = 1; e < OutDepth; e++) begin : gen_out_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (out_valid_q[e] || out_open_q[e]) |-> out_valid_q[e-1]);
  end

  // store data read only from rows that operand fetch has written
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_issue && s1_req_q.store && !s1_killed |->
      (buf_rd_en_o & ~sd_rows_i[s1_req_q.slot]) == '0);

  // every placed byte comes from a row that the request names
  for (genvar s = 0; s < MaxParts; s++) begin : gen_part_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        s1_issue && (pass_sel[s] != '0) |->
        s1_req_q.rows[pass_word[s][WordIdxW-1:ByteIdxW]]);
  end

  // load identifiers fit the request field
  initial assert (Cfg.load_ids <= MaxLids);

  // a segment line has at least two fields a segment
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid_q && (s1_req_q.kind == ReqSeg) |-> s1_nf_q != '0);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
