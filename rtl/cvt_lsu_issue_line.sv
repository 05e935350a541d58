module cvt_lsu_issue_line
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter type instr_t = cvt_lsu_pkg::lsu_instr_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                     alloc_valid_i,
    input  tag_t                     alloc_slot_i,
    input  instr_t    [LsuSlots-1:0] slot_instr_i,
    input  vreg_t     [LsuSlots-1:0] mask_i,
    output tag_mask_t                setup_done_o,

    input  logic arm_valid_i,
    input  tag_t arm_slot_i,
    output logic start_ready_o,
    input  logic start_i,

    input logic                     lead_i,
    input logic      [NumLanes-1:0] lead_valid_i,
    input elem_idx_t [NumLanes-1:0] lead_k_i,
    input logic      [NumLanes-1:0] lead_squash_i,
    input line_t     [NumLanes-1:0] lead_line_i,
    input logic      [NumLanes-1:0] lead_straddle_i,
    input line_t     [NumLanes-1:0] lead_line2_i,

    input logic ended_i,
    input logic killed_i,
    input evl_t [LsuSlots-1:0] limit_i,
    input logic emit_ok_i,

    output logic                    active_o,
    output tag_t                    slot_o,
    output logic                    dropped_o,
    output logic                    emit_valid_o,
    output logic                    emit_o,
    output lsu_req_t                emit_req_o,
    output logic     [LineOffW-1:0] emit_first_o,
    output logic     [LineOffW-1:0] emit_last_o
);

  localparam int unsigned PosW = 13;
  localparam int unsigned LnW = 7;
  localparam int unsigned OffW = 11;
  localparam int unsigned SpanW = 17;
  localparam int unsigned SegBytesW = 7;
  localparam int unsigned SkewW = 8;
  localparam int unsigned WinW = 64;
  localparam int unsigned ExpW = 128;

  typedef logic [PosW-1:0] pos_t;
  typedef logic [LnW-1:0] ln_t;
  typedef logic signed [OffW-1:0] off_t;
  typedef logic [SpanW-1:0] span_t;
  typedef logic [SegBytesW-1:0] seg_bytes_t;
  typedef logic signed [SkewW-1:0] skew_t;

  typedef struct packed {
    ln_t        start_ln;
    ln_t        end_ln;
    logic       empty;
    off_t       x0;
    elem_idx_t  seg0;
    skew_t      skew0;
    elem_idx_t  seg1;
    skew_t      skew1;
    span_t      lo;
    span_t      hi;
    seg_bytes_t seg_bytes;
    seg_bytes_t step_segs;
    seg_bytes_t step_skew;
  } setup_t;

  // segment bytes and the segment step of one line, by nf and eew
  function automatic seg_bytes_t seg_bytes_of(logic [2:0] nf, logic [1:0] eew);
    seg_bytes_of = seg_bytes_t'((int'(nf) + 1) << eew);
  endfunction

  // whole segments in a line and the bytes left over, a constant table by {nf, eew}
  typedef seg_bytes_t step_table_t[32];

  function automatic step_table_t step_table(bit rest);
    step_table_t values;
    for (int c = 0; c < 32; c++) begin
      int unsigned bytes;
      bytes    = ((c >> 2) + 1) << (c & 3);
      values[c] = rest ? seg_bytes_t'(LineBytes % bytes) : seg_bytes_t'(LineBytes / bytes);
    end
    return values;
  endfunction

  localparam step_table_t StepSegs = step_table(1'b0);
  localparam step_table_t StepSkew = step_table(1'b1);

  // each byte of a segment takes the mask bit of its segment
  function automatic logic [ExpW-1:0] expand(logic [WinW-1:0] window, logic [2:0] nf,
                                             logic [1:0] eew);
    expand = '0;
    for (int n = 0; n < 8; n++) begin
      for (int e = 0; e < 4; e++) begin
        if (nf == 3'(n) && eew == 2'(e)) begin
          for (int t = 0; t < WinW; t++) begin
            for (int b = 0; b < ((n + 1) << e); b++) begin
              if (t * ((n + 1) << e) + b < ExpW) begin
                expand[t*((n+1)<<e)+b] = window[t];
              end
            end
          end
        end
      end
    end
  endfunction

  // setup pipeline at allocation
  logic                  setup1_valid_q;
  tag_t                  setup1_slot_q;
  span_t                 setup1_lo_q;
  span_t                 setup1_hi_q;
  logic                  setup2_valid_q;
  tag_t                  setup2_slot_q;
  setup_t                setup2_q;
  setup_t [LsuSlots-1:0] setup_q;
  logic   [LsuSlots-1:0] setup_done_q;

  // an instruction is read a few fields at a time, and only the line of a position
  // verilator lint_off UNUSEDSIGNAL
  instr_t                alloc_instr;
  instr_t                setup1_instr;
  pos_t                  setup1_first;
  pos_t                  setup1_end;
  // verilator lint_on UNUSEDSIGNAL
  off_t                  setup1_x0;
  off_t                  setup1_x1;
  setup_t                setup1_next;
  logic                  setup_mid_valid_q;
  tag_t                  setup_mid_slot_q;
  setup_t                setup_mid_q;
  off_t                  setup_mid_x1_q;
  setup_t                setup_mid_next;
  // verilator lint_off UNUSEDSIGNAL
  instr_t                setup_mid_instr;
  // verilator lint_on UNUSEDSIGNAL

  // segments of the first two lines
  assign setup_mid_instr = slot_instr_i[setup_mid_slot_q];

  always_comb begin
    setup_mid_next = setup_mid_q;
    setup_mid_next.seg0 = '0;
    if (!setup_mid_q.x0[OffW-1]) begin
      setup_mid_next.seg0 =
          field_seg(elem_idx_t'(setup_mid_q.x0 >>> setup_mid_instr.eew), setup_mid_instr.nf);
    end
    setup_mid_next.seg1 =
        field_seg(elem_idx_t'(setup_mid_x1_q >>> setup_mid_instr.eew), setup_mid_instr.nf);
  end

  setup_t setup2_done;

  // offset of the line start within its segment
  always_comb begin
    setup2_done = setup2_q;
    setup2_done.skew0 = setup2_q.x0[OffW-1] ? skew_t'(setup2_q.x0) :
        skew_t'(setup2_q.x0 - off_t'(setup2_q.seg0) * off_t'(setup2_q.seg_bytes));
    setup2_done.skew1 = skew_t'((setup2_q.x0 + off_t'(LineBytes))
        - off_t'(setup2_q.seg1) * off_t'(setup2_q.seg_bytes));
  end

  assign alloc_instr  = slot_instr_i[alloc_slot_i];
  assign setup1_instr = slot_instr_i[setup1_slot_q];

  always_comb begin
    setup1_first = pos_t'(setup1_instr.base[PgOffW-1:0]) + pos_t'(setup1_lo_q);
    setup1_end = pos_t'(setup1_instr.base[PgOffW-1:0]) + pos_t'(setup1_hi_q) - pos_t'(1);
    setup1_x0    = off_t'({setup1_first[PosW-1:LineOffW], {LineOffW{1'b0}}})
                 - off_t'(setup1_instr.base[PgOffW-1:0]);
    setup1_x1 = setup1_x0 + off_t'(LineBytes);

    setup1_next = '0;
    setup1_next.start_ln = setup1_first[PosW-1:LineOffW];
    setup1_next.end_ln = setup1_end[PosW-1:LineOffW];
    setup1_next.empty = setup1_lo_q >= setup1_hi_q;
    setup1_next.x0 = setup1_x0;
    setup1_next.lo = setup1_lo_q;
    setup1_next.hi = setup1_hi_q;
    setup1_next.seg_bytes = seg_bytes_of(setup1_instr.nf, setup1_instr.eew);
    setup1_next.step_segs = StepSegs[{setup1_instr.nf, setup1_instr.eew}];
    setup1_next.step_skew = StepSkew[{setup1_instr.nf, setup1_instr.eew}];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup1_valid_q    <= 1'b0;
      setup1_slot_q     <= '0;
      setup1_lo_q       <= '0;
      setup1_hi_q       <= '0;
      setup_mid_valid_q <= 1'b0;
      setup_mid_slot_q  <= '0;
      setup_mid_q       <= '0;
      setup_mid_x1_q    <= '0;
      setup2_valid_q    <= 1'b0;
      setup2_slot_q     <= '0;
      setup2_q          <= '0;
      setup_q           <= '0;
      setup_done_q      <= '0;
    end else begin
      setup1_valid_q <= alloc_valid_i;
      if (alloc_valid_i) begin
        setup1_slot_q <= alloc_slot_i;
        setup1_lo_q <= span_t'(alloc_instr.vstart) * span_t'(seg_bytes_of(
            alloc_instr.nf, alloc_instr.eew
        ));
        setup1_hi_q <= span_t'(alloc_instr.evl) * span_t'(seg_bytes_of(
            alloc_instr.nf, alloc_instr.eew
        ));
      end
      setup_mid_valid_q <= setup1_valid_q;
      if (setup1_valid_q) begin
        setup_mid_slot_q <= setup1_slot_q;
        setup_mid_q      <= setup1_next;
        setup_mid_x1_q   <= setup1_x1;
      end
      setup2_valid_q <= setup_mid_valid_q;
      if (setup_mid_valid_q) begin
        setup2_slot_q <= setup_mid_slot_q;
        setup2_q      <= setup_mid_next;
      end
      if (setup2_valid_q) begin
        setup_q[setup2_slot_q]      <= setup2_done;
        setup_done_q[setup2_slot_q] <= 1'b1;
      end
      if (alloc_valid_i) begin
        setup_done_q[alloc_slot_i] <= 1'b0;
      end
    end
  end

  assign setup_done_o = setup_done_q;

  // walk state
  logic                        active_q;
  tag_t                        slot_q;
  ln_t                         ln_q;
  ln_t                         end_ln_q;
  off_t                        x0_q;
  skew_t                       skew_q;
  elem_idx_t                   seg_after_q;
  skew_t                       skew_after_q;
  span_t                       hi_q;
  seg_bytes_t                  seg_bytes_q;
  seg_bytes_t                  step_segs_q;
  seg_bytes_t                  step_skew_q;
  logic        [          1:0] page_valid_q;
  logic        [     PpnW-1:0] page_ppn_q    [2];
  logic                        page1_seen_q;

  logic                        store_q;
  logic                        masked_q;
  logic        [          2:0] nf_q;
  logic        [          1:0] eew_q;
  logic                        misaligned_q;
  logic        [   PgOffW-1:0] base_off_q;
  logic        [     ExpW-1:0] expanded_q;

  // byte enables of the current line
  logic        [ExpW+WinW-1:0] padded;
  logic        [LineBytes-1:0] be_mask;
  logic        [    SkewW-1:0] shift;
  logic        [LineBytes-1:0] be_range;
  logic        [LineBytes-1:0] be;
  logic signed [      SpanW:0] lo_rel_q;
  logic signed [      SpanW:0] hi_rel_q;
  logic                        page_sel;
  logic                        straddle_wait;
  logic                        beyond;
  logic                        last_line;

  always_comb begin
    padded  = {expanded_q, {WinW{1'b0}}};
    shift   = SkewW'(skew_q + skew_t'(WinW));
    be_mask = LineBytes'(padded >> shift);
  end

  // the bounds of the line, relative to its first byte, are registered a cycle ahead. The
  // fault limit in them is a cycle old, and the second issue stage checks the current one.
  always_comb begin
    for (int j = 0; j < LineBytes; j++) begin
      be_range[j] = (lo_rel_q <= $signed((SpanW + 1)'(j))) && (hi_rel_q > $signed((SpanW + 1)'(j)));
    end
    be = be_mask & be_range;
  end

  assign page_sel = ln_q[LnW-1];
  assign beyond = !active_q || (ln_q > end_ln_q) || (hi_rel_q <= 0);
  assign last_line = (ln_q >= end_ln_q);

  // the instruction to start, and the leaders of the running one in any lane of a group
  setup_t                start_setup;
  // verilator lint_off UNUSEDSIGNAL
  instr_t                start_instr;
  // verilator lint_on UNUSEDSIGNAL
  logic   [NumLanes-1:0] lead_page;
  logic   [NumLanes-1:0] lead_page_last;
  logic   [NumLanes-1:0] lead_good;
  logic   [         1:0] lead_hit;
  ppn_t   [         1:0] lead_ppn;
  logic                  lead_seen1;
  ppn_t                  emit_ppn;

  assign start_setup = setup_q[arm_slot_i];
  assign start_instr = slot_instr_i[arm_slot_i];

  always_comb begin
    lead_hit   = '0;
    lead_ppn   = '0;
    lead_seen1 = 1'b0;
    for (int l = 0; l < NumLanes; l++) begin
      pos_t pos;
      pos_t pos_last;
      pos = pos_t'(base_off_q) + (pos_t'(lead_k_i[l]) << eew_q);
      pos_last = pos + (pos_t'(1) << eew_q) - pos_t'(1);
      lead_page[l] = pos[PosW-1];
      lead_page_last[l] = pos_last[PosW-1];
      lead_good[l] = lead_i && lead_valid_i[l] && !lead_squash_i[l];
      if (lead_good[l]) begin
        lead_hit[lead_page[l]] = 1'b1;
        lead_ppn[lead_page[l]] = lead_ppn[lead_page[l]] | lead_line_i[l][LineAddrW-1:LineOffW];
        if (lead_straddle_i[l]) begin
          lead_hit[1] = 1'b1;
          lead_ppn[1] = lead_ppn[1] | lead_line2_i[l][LineAddrW-1:LineOffW];
        end
        if (lead_page_last[l]) begin
          lead_seen1 = 1'b1;
        end
      end
    end
  end

  // the last line of the first page may hold the first part of a field that straddles into
  // the second page. It waits for that field's leader, or for the end of the instruction.
  assign straddle_wait = (ln_q == {1'b0, {(LnW - 1) {1'b1}}}) && be[LineBytes-1] && misaligned_q
                       && !page1_seen_q && !lead_seen1 && !ended_i;

  logic be_zero;
  logic page_known;
  logic can_emit;
  logic step;
  logic finish;
  logic done;

  assign be_zero      = (be == '0);
  assign page_known   = page_valid_q[page_sel] || lead_hit[page_sel];
  assign emit_ppn     = lead_hit[page_sel] ? lead_ppn[page_sel] : page_ppn_q[page_sel];
  assign can_emit     = !be_zero && page_known && !straddle_wait;
  assign done         = active_q && (killed_i || beyond);
  assign dropped_o    = active_q && !done && !be_zero && ended_i && !page_known;
  assign emit_valid_o = active_q && !done && can_emit;
  assign emit_o       = emit_valid_o && emit_ok_i;
  assign step         = active_q && !done && (be_zero || emit_o || dropped_o);
  assign finish       = done || (step && last_line);
  assign active_o     = active_q;
  assign slot_o       = slot_q;

  // first and last enabled byte
  cvt_lsu_issue_ends u_ends (
      .be_i   (be),
      .first_o(emit_first_o),
      .last_o (emit_last_o)
  );

  always_comb begin
    emit_req_o         = '0;
    emit_req_o.slot    = slot_q;
    emit_req_o.store   = store_q;
    emit_req_o.kind    = (nf_q == 3'd0) ? ReqLine : ReqSeg;
    emit_req_o.line    = {emit_ppn, ln_q[LnW-2:0]};
    emit_req_o.be      = be;
    emit_req_o.grp_off = grp_off_t'(x0_q);
  end

  // bounds of the line after this one
  span_t                 limit_now;
  span_t                 limit_start;
  span_t                 hi_start;
  logic signed [SpanW:0] hi_rel_now;
  logic signed [SpanW:0] hi_rel_start;
  logic signed [SpanW:0] lo_rel_start;
  logic signed [SpanW:0] lo_rel_next;
  logic signed [SpanW:0] hi_rel_next;

  always_comb begin
    limit_now = span_t'(limit_i[slot_q]) << eew_q;
    hi_rel_now = $signed({1'b0, (limit_now < hi_q) ? limit_now : hi_q}) - (SpanW + 1)'(x0_q);
    hi_start = start_setup.empty ? '0 : start_setup.hi;
    limit_start = span_t'(limit_i[arm_slot_i]) << start_instr.eew;
    hi_rel_start = $signed({1'b0, (limit_start < hi_start) ? limit_start : hi_start}) -
        (SpanW + 1)'(start_setup.x0);
    lo_rel_start = $signed({1'b0, start_setup.lo}) - (SpanW + 1)'(start_setup.x0);
    if (start_i) begin
      lo_rel_next = lo_rel_start;
      hi_rel_next = hi_rel_start;
    end else if (step) begin
      lo_rel_next = lo_rel_q - (SpanW + 1)'(LineBytes);
      hi_rel_next = hi_rel_now - (SpanW + 1)'(LineBytes);
    end else begin
      lo_rel_next = lo_rel_q;
      hi_rel_next = hi_rel_now;
    end
  end

  // mask bytes of the next line, ready before the line's byte enables are built
  elem_idx_t            seg_next;
  skew_t                skew_next;
  logic      [ExpW-1:0] expanded_next;
  logic      [WinW-1:0] window_step;
  logic      [WinW-1:0] window_start;
  logic      [ExpW-1:0] expanded_step;
  logic      [ExpW-1:0] expanded_start;
  logic      [ExpW-1:0] start_expanded_q;
  logic                 start_window_valid_q;
  tag_t                 start_window_slot_q;

  always_comb begin
    // the line after next, so that the next window comes from a register
    if (skew_after_q + skew_t'(step_skew_q) >= skew_t'(seg_bytes_q)) begin
      seg_next  = seg_after_q + elem_idx_t'(step_segs_q) + elem_idx_t'(1);
      skew_next = skew_after_q + skew_t'(step_skew_q) - skew_t'(seg_bytes_q);
    end else begin
      seg_next  = seg_after_q + elem_idx_t'(step_segs_q);
      skew_next = skew_after_q + skew_t'(step_skew_q);
    end

    // both windows are formed, so that the late start decision only selects one
    window_step = '1;
    if (masked_q) begin
      window_step = WinW'(mask_i[slot_q] >> seg_after_q);
    end
    window_start = '1;
    if (start_instr.masked) begin
      window_start = WinW'(mask_i[arm_slot_i] >> start_setup.seg0);
    end
    expanded_step  = expand(window_step, nf_q, eew_q);
    expanded_start = expand(window_start, start_instr.nf, start_instr.eew);

    // a start behind a finishing instruction takes the bytes prepared in the cycle before
    if (!start_i) begin
      expanded_next = expanded_step;
    end else if (active_q) begin
      expanded_next = start_expanded_q;
    end else begin
      expanded_next = expanded_start;
    end
  end

  assign start_ready_o = !active_q
                       || (finish && start_window_valid_q && start_window_slot_q == arm_slot_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q             <= 1'b0;
      store_q              <= 1'b0;
      nf_q                 <= '0;
      eew_q                <= '0;
      masked_q             <= 1'b0;
      misaligned_q         <= 1'b0;
      base_off_q           <= '0;
      expanded_q           <= '0;
      start_window_valid_q <= 1'b0;
      start_window_slot_q  <= '0;
      start_expanded_q     <= '0;
      slot_q               <= '0;
      ln_q                 <= '0;
      end_ln_q             <= '0;
      x0_q                 <= '0;
      skew_q               <= '0;
      seg_after_q          <= '0;
      skew_after_q         <= '0;
      hi_q                 <= '0;
      seg_bytes_q          <= '0;
      step_segs_q          <= '0;
      step_skew_q          <= '0;
      page_valid_q         <= '0;
      page_ppn_q           <= '{default: '0};
      page1_seen_q         <= 1'b0;
    end else begin
      if (finish) begin
        active_q <= 1'b0;
      end

      // next line
      if (step || start_i) begin
        expanded_q <= expanded_next;
      end
      lo_rel_q             <= lo_rel_next;
      hi_rel_q             <= hi_rel_next;
      start_window_valid_q <= arm_valid_i;
      start_window_slot_q  <= arm_slot_i;
      start_expanded_q     <= expanded_start;
      if (step) begin
        ln_q         <= ln_q + ln_t'(1);
        x0_q         <= x0_q + off_t'(LineBytes);
        skew_q       <= skew_after_q;
        seg_after_q  <= seg_next;
        skew_after_q <= skew_next;
      end

      if (start_i) begin
        active_q     <= 1'b1;
        slot_q       <= arm_slot_i;
        store_q      <= start_instr.store;
        nf_q         <= start_instr.nf;
        eew_q        <= start_instr.eew;
        masked_q     <= start_instr.masked;
        misaligned_q <= (start_instr.base[2:0] & ((3'd1 << start_instr.eew) - 3'd1)) != 3'd0;
        base_off_q   <= start_instr.base[PgOffW-1:0];
        ln_q         <= start_setup.start_ln;
        end_ln_q     <= start_setup.empty ? '0 : start_setup.end_ln;
        x0_q         <= start_setup.x0;
        skew_q       <= start_setup.skew0;
        seg_after_q  <= start_setup.seg1;
        skew_after_q <= start_setup.skew1;
        hi_q         <= start_setup.empty ? '0 : start_setup.hi;
        seg_bytes_q  <= start_setup.seg_bytes;
        step_segs_q  <= start_setup.step_segs;
        step_skew_q  <= start_setup.step_skew;
        page_valid_q <= '0;
        page1_seen_q <= 1'b0;
      end

      // A squashed leader leaves its pages unknown. The fault limit that it sets cuts the
      // line which would hold its first part, and so ends the wait for it.
      if (!start_i) begin
        for (int p = 0; p < 2; p++) begin
          if (lead_hit[p]) begin
            page_ppn_q[p]   <= lead_ppn[p];
            page_valid_q[p] <= 1'b1;
          end
        end
        if (lead_seen1) begin
          page1_seen_q <= 1'b1;
        end
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  // disable iff on the asynchronous reset is not a synchronous use of it
  // verilator lint_off SYNCASYNCNET
  a_setup_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> setup_done_q[arm_slot_i]);
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q || finish);
  a_emit_has_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_o |-> page_known);
  a_no_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dropped_o);
  a_lead_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lead_i |-> active_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
