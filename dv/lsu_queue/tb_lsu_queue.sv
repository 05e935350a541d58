module tb_lsu_queue;
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;

  localparam int unsigned RefetchLatency = 3;
  localparam int unsigned WaitLimit = 200;

  logic                      clk;
  logic                      rst_n;

  logic                      instr_valid;
  lsu_instr_t                instr;
  logic                      instr_ready;
  tag_t                      instr_tag;
  logic                      commit_valid;
  tag_t                      commit_tag;
  logic                      kill_valid;
  tag_t                      kill_tag;
  logic                      cpl_valid;
  lsu_cpl_t                  cpl;
  logic                      cpl_ready;
  tag_mask_t                 ord_pending;
  logic                      alloc_valid;
  tag_t                      alloc_slot;
  logic                      free_valid;
  tag_t                      free_slot;
  lsu_slot_t  [LsuSlots-1:0] slot;
  lsu_instr_t [LsuSlots-1:0] slot_instr;
  logic                      first_hold;
  logic                      beat_first;
  tag_t                      beat_first_slot;
  tag_mask_t                 agu_idle;
  logic                      agu_fault_valid;
  lsu_fault_t                agu_fault;
  logic                      rec_valid;
  fault_t                    rec;
  logic                      iss_fault_valid;
  lsu_fault_t                iss_fault;
  logic                      ld_fault_valid;
  lsu_fault_t                ld_fault;
  tag_mask_t                 ld_idle;
  tag_mask_t                 st_busy;
  tag_mask_t                 op_busy;
  logic                      tval_req_valid;
  tag_t                      tval_req_slot;
  reg_idx_t                  tval_req_vreg;
  logic                      tval_req_ready;
  logic                      tval_rsp_valid;
  vreg_t                     tval_rsp;

  cvt_lsu_queue u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .instr_valid_i    (instr_valid),
      .instr_i          (instr),
      .instr_ready_o    (instr_ready),
      .instr_tag_o      (instr_tag),
      .commit_valid_i   (commit_valid),
      .commit_tag_i     (commit_tag),
      .kill_valid_i     (kill_valid),
      .kill_tag_i       (kill_tag),
      .cpl_valid_o      (cpl_valid),
      .cpl_o            (cpl),
      .cpl_ready_i      (cpl_ready),
      .ord_pending_o    (ord_pending),
      .alloc_valid_o    (alloc_valid),
      .alloc_slot_o     (alloc_slot),
      .free_valid_o     (free_valid),
      .free_slot_o      (free_slot),
      .slot_o           (slot),
      .slot_instr_o     (slot_instr),
      .first_hold_o     (first_hold),
      .beat_first_i     (beat_first),
      .beat_first_slot_i(beat_first_slot),
      .agu_idle_i       (agu_idle),
      .agu_fault_valid_i(agu_fault_valid),
      .agu_fault_i      (agu_fault),
      .rec_valid_i      (rec_valid),
      .rec_i            (rec),
      .iss_fault_valid_i(iss_fault_valid),
      .iss_fault_i      (iss_fault),
      .ld_fault_valid_i (ld_fault_valid),
      .ld_fault_i       (ld_fault),
      .ld_idle_i        (ld_idle),
      .st_busy_i        (st_busy),
      .op_busy_i        (op_busy),
      .tval_req_valid_o (tval_req_valid),
      .tval_req_slot_o  (tval_req_slot),
      .tval_req_vreg_o  (tval_req_vreg),
      .tval_req_ready_i (tval_req_ready),
      .tval_rsp_valid_i (tval_rsp_valid),
      .tval_rsp_i       (tval_rsp)
  );

  // clock and cycle count
  int unsigned cycle;

  initial begin
    rst_n = 1'b0;
    clk   = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // records seen at the ports
  typedef struct {
    int unsigned cycle;
    lsu_cpl_t    cpl;
  } cpl_seen_t;

  cpl_seen_t   cpl_log    [       $];
  tag_t        free_log   [       $];
  int unsigned free_cycles[       $];
  tag_t        next_free;
  int          errors;
  int          checks;

  // index registers that the operand port returns on a refetch
  vreg_t       index_regs [LsuSlots] [GroupRegs];

  typedef struct {
    int unsigned due;
    tag_t        slot;
    reg_idx_t    vreg;
  } refetch_t;

  refetch_t refetch_q     [$];
  int       refetch_count;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // monitors sample in the middle of the cycle, after the inputs have settled
  always @(negedge clk) begin
    if (rst_n) begin
      if (cpl_valid && cpl_ready) begin
        cpl_log.push_back('{cycle: cycle, cpl: cpl});
      end
      if (free_valid) begin
        check(free_slot == next_free, $sformatf(
              "free of slot %0d, expected %0d", free_slot, next_free));
        next_free = free_slot + tag_t'(1);
        free_log.push_back(free_slot);
        free_cycles.push_back(cycle);
      end
      if (tval_req_valid && tval_req_ready) begin
        refetch_q.push_back('{due: cycle + RefetchLatency, slot: tval_req_slot,
                            vreg: tval_req_vreg});
        refetch_count++;
      end
    end else if (cycle > 0) begin
      check(
          !instr_ready && !cpl_valid && !tval_req_valid && !alloc_valid && !free_valid &&
            ord_pending == '0 && !first_hold,
          "valid or ready output high in reset");
    end
  end

  // operand port model for refetches, in request order
  always @(posedge clk) begin
    #1;
    tval_rsp_valid = 1'b0;
    if (!rst_n) begin
      refetch_q.delete();
    end else if (refetch_q.size() > 0 && refetch_q[0].due <= cycle) begin
      tval_rsp_valid = 1'b1;
      tval_rsp = index_regs[refetch_q[0].slot][refetch_q[0].vreg];
      void'(refetch_q.pop_front());
    end
  end

  // stimulus helpers

  task automatic clear_pulses();
    commit_valid = 1'b0;
    kill_valid = 1'b0;
    beat_first = 1'b0;
    agu_fault_valid = 1'b0;
    iss_fault_valid = 1'b0;
    ld_fault_valid = 1'b0;
    rec_valid = 1'b0;
  endtask

  task automatic step(input int unsigned count = 1);
    repeat (count) begin
      @(posedge clk);
      #1;
      clear_pulses();
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    instr_valid = 1'b0;
    instr = '0;
    clear_pulses();
    commit_tag = '0;
    kill_tag = '0;
    beat_first_slot = '0;
    agu_fault = '0;
    iss_fault = '0;
    ld_fault = '0;
    rec = '0;
    cpl_ready = 1'b1;
    agu_idle = '1;
    ld_idle = '1;
    st_busy = '0;
    op_busy = '0;
    tval_req_ready = 1'b1;
    step(3);
    rst_n = 1'b1;
    next_free = '0;
    cpl_log.delete();
    free_log.delete();
    free_cycles.delete();
  endtask

  function automatic lsu_instr_t make_instr(input lsu_form_e form, input logic store,
                                            input logic fof, input int nf, input int eew,
                                            input int emul, input int evl, input va_t base);
    lsu_instr_t value;
    value = '0;
    value.form = form;
    value.store = store;
    value.fof = fof;
    value.nf = 3'(nf);
    value.eew = 2'(eew);
    value.emul = 2'(emul);
    value.evl = evl_t'(evl);
    value.base = base;
    return value;
  endfunction

  task automatic accept(input lsu_instr_t value, output tag_t tag);
    int unsigned waited;
    waited = 0;
    while (!instr_ready) begin
      step();
      waited++;
      if (waited > WaitLimit) begin
        check(1'b0, "instruction port never ready");
        return;
      end
    end
    instr_valid = 1'b1;
    instr = value;
    tag = instr_tag;
    step();
    instr_valid = 1'b0;
    check(
        alloc_valid && alloc_slot == tag && slot[tag].valid && !slot[tag].killed &&
          !slot[tag].fault,
        $sformatf("allocation pulse of slot %0d", tag));
    check(slot_instr[tag] == value, "slot instruction");
  endtask

  task automatic pass_record(input tag_t tag, input outcome_e outcome, input cause_e cause,
                             input va_t tval, input elem_idx_t idx);
    rec_valid = 1'b1;
    rec.tag = tag;
    rec.outcome = outcome;
    rec.cause = cause;
    rec.tval = tval;
    rec.idx = idx;
  endtask

  function automatic lsu_fault_t own_fault(input tag_t tag, input int k, input lsu_cause_e cause,
                                           input logic part2, input logic tval_valid,
                                           input va_t tval);
    lsu_fault_t value;
    value.slot = tag;
    value.k = elem_idx_t'(k);
    value.cause = cause;
    value.part2 = part2;
    value.tval_valid = tval_valid;
    value.tval = tval;
    return value;
  endfunction

  // completion record of one tag, checked against independently computed values
  task automatic expect_cpl(input tag_t tag, input outcome_e outcome, input lsu_cause_e cause,
                            input va_t tval, input int idx, input string name);
    int unsigned waited;
    int found;
    waited = 0;
    found  = -1;
    while (found < 0 && waited < WaitLimit) begin
      foreach (cpl_log[i]) begin
        if (found < 0 && cpl_log[i].cpl.tag == tag) begin
          found = i;
        end
      end
      if (found < 0) begin
        step();
        waited++;
      end
    end
    if (found < 0) begin
      check(1'b0, $sformatf("%s: no completion record for tag %0d", name, tag));
      return;
    end
    check(cpl_log[found].cpl.outcome == outcome, $sformatf(
          "%s: outcome %s, expected %s", name, cpl_log[found].cpl.outcome.name(), outcome.name()));
    check(cpl_log[found].cpl.cause == cause, $sformatf(
          "%s: cause %0d, expected %0d", name, cpl_log[found].cpl.cause, cause));
    check(cpl_log[found].cpl.tval == tval, $sformatf(
          "%s: tval %h, expected %h", name, cpl_log[found].cpl.tval, tval));
    check(cpl_log[found].cpl.idx == elem_idx_t'(idx), $sformatf(
          "%s: idx %0d, expected %0d", name, cpl_log[found].cpl.idx, idx));
    cpl_log.delete(found);
  endtask

  task automatic wait_free(input tag_t tag, input string name);
    int unsigned waited;
    waited = 0;
    while (slot[tag].valid && waited < WaitLimit) begin
      step();
      waited++;
    end
    check(!slot[tag].valid, $sformatf("%s: slot %0d never freed", name, tag));
  endtask

  // reference address arithmetic
  function automatic va_t line_after(input va_t address);
    return (address | va_t'(LineBytes - 1)) + va_t'(1);
  endfunction

  function automatic va_t index_of(input tag_t tag, input int seg, input int idx_eew);
    int  size;
    int  byte_pos;
    va_t value;
    size = 1 << idx_eew;
    byte_pos = seg * size;
    value = '0;
    for (int b = 0; b < size; b++) begin
      value[8*b+:8] = index_regs[tag][(byte_pos+b)/VlenBytes][8*((byte_pos+b)%VlenBytes)+:8];
    end
    return value;
  endfunction

  function automatic va_t field_address(input lsu_instr_t value, input tag_t tag, input int k);
    int nf;
    int size;
    int seg;
    int field;
    nf = int'(value.nf) + 1;
    size = 1 << value.eew;
    seg = k / nf;
    field = k % nf;
    unique case (value.form)
      FormUnit: return value.base + va_t'(k * size);
      FormStrided: return value.base + va_t'(seg) * value.stride + va_t'(field * size);
      default: return value.base + index_of(tag, seg, int'(value.idx_eew)) + va_t'(field * size);
    endcase
  endfunction

  // tests

  task automatic test_kill_unsent();
    tag_t tags[4];
    tag_t extra;
    lsu_instr_t value;
    do_reset();
    agu_idle = '0;

    value = make_instr(FormUnit, 1'b1, 1'b0, 0, 3, 3, 64, 64'h1000);
    accept(value, tags[0]);
    op_busy[tags[0]] = 1'b1;
    for (int i = 1; i < 4; i++) begin
      accept(make_instr(FormStrided, 1'b0, 1'b0, 0, 2, 0, 16, 64'h2000 * i), tags[i]);
    end
    check(!instr_ready, "kill unsent: ring full");
    check(ord_pending == 4'b0001, "kill unsent: ordering output of the store");

    kill_valid = 1'b1;
    kill_tag   = tags[0];
    step();
    for (int i = 0; i < 4; i++) begin
      check(slot[tags[i]].killed && slot[tags[i]].stop, $sformatf(
            "kill unsent: slot %0d killed and stopped", tags[i]));
    end
    check(!first_hold, "kill unsent: no first-beat hold without beats");
    agu_idle = '1;

    // store data still in flight holds slot 0 and so every slot behind it
    step(5);
    check(free_log.size() == 0, "kill unsent: free while store data is outstanding");
    op_busy[tags[0]] = 1'b0;
    wait_free(tags[3], "kill unsent");
    check(free_log.size() == 4, "kill unsent: four frees");
    check(cpl_log.size() == 0, "kill unsent: no completion record for killed slots");
    check(instr_ready && instr_tag == '0, "kill unsent: tag 0 offered again");

    // an instruction accepted in the cycle of a kill survives it
    for (int i = 0; i < 3; i++) begin
      accept(make_instr(FormUnit, 1'b0, 1'b0, 0, 0, 0, 8, 64'h4000), tags[i]);
    end
    instr_valid = 1'b1;
    instr = make_instr(FormUnit, 1'b0, 1'b0, 0, 0, 0, 8, 64'h5000);
    extra = instr_tag;
    kill_valid = 1'b1;
    kill_tag = tags[1];
    step();
    instr_valid = 1'b0;
    check(slot[extra].valid && !slot[extra].killed, "kill cycle: accepted instruction not killed");
    check(!slot[tags[0]].killed && slot[tags[1]].killed && slot[tags[2]].killed,
          "kill cycle: older slot kept, named and younger killed");

    pass_record(tags[0], OutcomeComplete, CauseNone, '0, '0);
    step();
    pass_record(extra, OutcomeComplete, CauseNone, '0, '0);
    step();
    expect_cpl(tags[0], OutcomeComplete, LsuCauseNone, '0, 0, "kill cycle, older");
    expect_cpl(extra, OutcomeComplete, LsuCauseNone, '0, 0, "kill cycle, accepted");
    wait_free(extra, "kill cycle");
    check(free_log.size() == 8, "kill cycle: every slot freed");
    check(cpl_log.size() == 0, "kill cycle: no record of killed slots");
  endtask

  task automatic test_kill_beat_late_record();
    tag_t tags[2];
    int unsigned hold_cycles;
    do_reset();
    accept(make_instr(FormStrided, 1'b0, 1'b0, 0, 3, 0, 8, 64'h8000), tags[0]);
    accept(make_instr(FormStrided, 1'b0, 1'b0, 0, 3, 0, 8, 64'h9000), tags[1]);
    agu_idle = '0;

    // the first beat is offered in the kill cycle and then held by translation
    check(!first_hold, "late record: no hold before the kill");
    beat_first = 1'b1;
    beat_first_slot = tags[0];
    kill_valid = 1'b1;
    kill_tag = tags[0];
    step();
    check(first_hold, "late record: hold from the cycle after the kill");
    check(slot[tags[1]].killed, "late record: younger slot killed");
    step(3);
    agu_idle = '1;
    ld_idle[tags[0]] = 1'b0;
    step(2);
    ld_idle[tags[0]] = 1'b1;

    hold_cycles = 0;
    repeat (12) begin
      step();
      if (first_hold) begin
        hold_cycles++;
      end
    end
    check(hold_cycles == 12, "late record: hold kept until the record");
    check(free_log.size() == 0, "late record: free before the record");

    // a record taken does not lift the hold in its own cycle
    pass_record(tags[0], OutcomeTrap, CauseLoadPage, 64'hdead, 9'd3);
    #2;
    check(first_hold, "late record: hold in the record cycle");
    step();
    check(!first_hold, "late record: hold lifted in the cycle after the record");
    wait_free(tags[1], "late record");
    check(free_log.size() == 2 && free_log[0] == tags[0] && free_log[1] == tags[1],
          "late record: killed slots freed in ring order");
    check(cpl_log.size() == 0, "late record: no completion record");
  endtask

  task automatic test_merge();
    tag_t tags[4];
    lsu_instr_t values[4];
    va_t agu_tval;
    va_t rec_tval;
    do_reset();
    values[0] = make_instr(FormUnit, 1'b0, 1'b0, 0, 3, 3, 64, 64'h0000_7fff_0000_0010);
    values[1] = make_instr(FormUnit, 1'b0, 1'b0, 0, 2, 0, 16, 64'h2000);
    values[2] = make_instr(FormUnit, 1'b0, 1'b0, 0, 3, 3, 64, 64'h3000);
    values[3] = make_instr(FormUnit, 1'b1, 1'b0, 0, 0, 0, 64, 64'hffff_ffff_ffff_ffc0);
    for (int i = 0; i < 4; i++) begin
      accept(values[i], tags[i]);
    end
    for (int i = 0; i < 4; i++) begin
      commit_valid = 1'b1;
      commit_tag   = tags[i];
      step();
    end

    // slot 1 gets an early fault
    iss_fault_valid = 1'b1;
    iss_fault = own_fault(tags[1], 5, LsuCauseLoadAccess, 1'b0, 1'b0, '0);
    step();
    check(slot[tags[1]].fault && slot[tags[1]].fault_k == 9'd5 && slot[tags[1]].stop,
          "merge: fault visible the cycle after the report");

    // four sources in one cycle; the lowest for slot 0 is the load error at the first part of 12
    agu_tval = values[0].base + 64'd160;
    agu_fault_valid = 1'b1;
    agu_fault = own_fault(tags[0], 20, LsuCauseLoadMisaligned, 1'b0, 1'b1, agu_tval);
    iss_fault_valid = 1'b1;
    iss_fault = own_fault(tags[0], 12, LsuCauseLoadAccess, 1'b1, 1'b0, '0);
    ld_fault_valid = 1'b1;
    ld_fault = own_fault(tags[0], 12, LsuCauseLoadAccess, 1'b0, 1'b0, '0);
    pass_record(tags[1], OutcomeTrap, CauseLoadPage, 64'h2024, 9'd9);
    step();
    check(slot[tags[0]].fault_k == 9'd12 && slot[tags[0]].stop, "merge: lowest of three sources");
    check(slot[tags[1]].fault_k == 9'd5, "merge: a higher record keeps the stored fault");

    // a record below an own fault of the same cycle wins, and is not an own fault
    rec_tval = 64'h3000_0000_0000_0018;
    iss_fault_valid = 1'b1;
    iss_fault = own_fault(tags[2], 4, LsuCauseLoadAccess, 1'b0, 1'b0, '0);
    pass_record(tags[2], OutcomeTrap, CauseLoadPage, rec_tval, 9'd3);
    step();
    check(slot[tags[2]].fault_k == 9'd3, "merge: record below an own fault");

    // the same field and part from two sources: the address generator wins
    agu_fault_valid = 1'b1;
    agu_fault =
        own_fault(tags[3], 63, LsuCauseStoreMisaligned, 1'b0, 1'b1, 64'hffff_ffff_ffff_ffff);
    iss_fault_valid = 1'b1;
    iss_fault = own_fault(tags[3], 63, LsuCauseStoreAccess, 1'b0, 1'b0, '0);
    step();

    // translation records and the retirement of every slot
    pass_record(tags[0], OutcomeTrap, CauseLoadPage, 64'h1, 9'd30);
    step();
    pass_record(tags[3], OutcomeComplete, CauseNone, '0, '0);
    st_busy[tags[3]] = 1'b1;
    step();
    expect_cpl(tags[0], OutcomeTrap, LsuCauseLoadAccess, field_address(values[0], tags[0], 12), 12,
               "merge, slot 0");
    expect_cpl(tags[1], OutcomeTrap, LsuCauseLoadAccess, field_address(values[1], tags[1], 5), 5,
               "merge, slot 1");
    expect_cpl(tags[2], OutcomeTrap, LsuCauseLoadPage, rec_tval, 3, "merge, slot 2");
    step(4);
    check(cpl_log.size() == 0 && ord_pending[tags[3]], "merge: store waits for its writes");
    st_busy[tags[3]] = 1'b0;
    expect_cpl(tags[3], OutcomeTrap, LsuCauseStoreMisaligned, 64'hffff_ffff_ffff_ffff, 63,
               "merge, slot 3");
    wait_free(tags[3], "merge");
  endtask

  task automatic test_fof();
    tag_t tag;
    lsu_instr_t value;
    va_t rec_tval;
    do_reset();

    // a translation trim inside segment 0 becomes a trap at segment 0
    value = make_instr(FormUnit, 1'b0, 1'b1, 2, 2, 0, 10, 64'h0000_0040_0000_0ffa);
    rec_tval = 64'h0000_0040_0000_1000;
    accept(value, tag);
    pass_record(tag, OutcomeTrim, CauseLoadPage, rec_tval, 9'd2);
    step();
    expect_cpl(tag, OutcomeTrap, LsuCauseLoadPage, rec_tval, 0, "fof, trim in segment 0");

    // an own fault above segment 0 trims to its segment
    accept(value, tag);
    ld_fault_valid = 1'b1;
    ld_fault = own_fault(tag, 7, LsuCauseLoadAccess, 1'b0, 1'b0, '0);
    step();
    pass_record(tag, OutcomeComplete, CauseNone, '0, '0);
    step();
    expect_cpl(tag, OutcomeTrim, LsuCauseLoadAccess, field_address(value, tag, 7), 2,
               "fof, own fault in segment 2");

    // the second part of a field of segment 0 traps
    accept(value, tag);
    iss_fault_valid = 1'b1;
    iss_fault = own_fault(tag, 1, LsuCauseLoadAccess, 1'b1, 1'b0, '0);
    step();
    pass_record(tag, OutcomeComplete, CauseNone, '0, '0);
    step();
    expect_cpl(tag, OutcomeTrap, LsuCauseLoadAccess, 64'h0000_0040_0000_1000, 0,
               "fof, second part in segment 0");

    // a flush record overrides an own fault
    accept(value, tag);
    ld_fault_valid = 1'b1;
    ld_fault = own_fault(tag, 4, LsuCauseLoadAccess, 1'b0, 1'b0, '0);
    step();
    pass_record(tag, OutcomeFlush, CauseNone, '0, '0);
    step();
    expect_cpl(tag, OutcomeFlush, LsuCauseNone, '0, 0, "fof, flush record");
    wait_free(tag, "fof");
  endtask

  task automatic test_tval();
    tag_t tag;
    lsu_instr_t value;
    int k;
    do_reset();
    for (int s = 0; s < LsuSlots; s++) begin
      for (int r = 0; r < GroupRegs; r++) begin
        for (int w = 0; w < VlenBits / 32; w++) begin
          index_regs[s][r][32*w+:32] = $urandom();
        end
      end
    end

    // strided, negative stride, second part
    value = make_instr(FormStrided, 1'b0, 1'b0, 1, 3, 0, 8, 64'h0000_1000_0000_0100);
    value.stride = -64'sd200;
    accept(value, tag);
    iss_fault_valid = 1'b1;
    iss_fault = own_fault(tag, 7, LsuCauseLoadAccess, 1'b1, 1'b0, '0);
    step();
    pass_record(tag, OutcomeComplete, CauseNone, '0, '0);
    step();
    expect_cpl(tag, OutcomeTrap, LsuCauseLoadAccess, line_after(field_address(value, tag, 7)), 3,
               "strided, second part");

    // strided store, large stride that wraps the product
    value = make_instr(FormStrided, 1'b1, 1'b0, 0, 0, 3, 300, 64'h0000_0000_0012_3400);
    value.stride = 64'h1234_5678_9abc_def1;
    accept(value, tag);
    commit_valid = 1'b1;
    commit_tag   = tag;
    step();
    iss_fault_valid = 1'b1;
    iss_fault = own_fault(tag, 299, LsuCauseStoreAccess, 1'b0, 1'b0, '0);
    step();
    pass_record(tag, OutcomeComplete, CauseNone, '0, '0);
    step();
    expect_cpl(tag, OutcomeTrap, LsuCauseStoreAccess, field_address(value, tag, 299), 299,
               "strided store, segment 299");

    // indexed segments, 32-bit indices in the second index register, second part
    value = make_instr(FormIdxUnord, 1'b0, 1'b0, 2, 1, 1, 32, 64'h0000_2000_0000_0000);
    value.idx_eew = 2'd2;
    value.idx_emul = 2'd1;
    accept(value, tag);
    refetch_count = 0;
    tval_req_ready = 1'b0;
    k = 20 * 3 + 2;
    ld_fault_valid = 1'b1;
    ld_fault = own_fault(tag, k, LsuCauseLoadAccess, 1'b1, 1'b0, '0);
    step();
    pass_record(tag, OutcomeComplete, CauseNone, '0, '0);
    step(8);
    check(cpl_log.size() == 0, "indexed: record before the refetched tval");
    check(tval_req_valid && tval_req_slot == tag && tval_req_vreg == 3'd1,
          "indexed: refetch of index register 1");
    tval_req_ready = 1'b1;
    expect_cpl(tag, OutcomeTrap, LsuCauseLoadAccess, line_after(field_address(value, tag, k)), 20,
               "indexed, second part");
    check(refetch_count == 1, "indexed: one refetch");

    // ordered, 64-bit indices in the last register
    value = make_instr(FormIdxOrd, 1'b0, 1'b0, 0, 0, 0, 64, 64'h0000_0000_0100_0000);
    value.idx_eew = 2'd3;
    value.idx_emul = 2'd3;
    accept(value, tag);
    iss_fault_valid = 1'b1;
    iss_fault = own_fault(tag, 63, LsuCauseLoadAccess, 1'b0, 1'b0, '0);
    step();
    pass_record(tag, OutcomeComplete, CauseNone, '0, '0);
    step();
    expect_cpl(tag, OutcomeTrap, LsuCauseLoadAccess, field_address(value, tag, 63), 63,
               "indexed, 64-bit index");

    // 8-bit indices, last byte of the register
    value = make_instr(FormIdxUnord, 1'b0, 1'b0, 0, 3, 3, 64, 64'h0000_0000_0000_7ff8);
    value.idx_eew = 2'd0;
    value.idx_emul = 2'd0;
    accept(value, tag);
    ld_fault_valid = 1'b1;
    ld_fault = own_fault(tag, 63, LsuCauseLoadAccess, 1'b0, 1'b0, '0);
    step();
    pass_record(tag, OutcomeComplete, CauseNone, '0, '0);
    step();
    expect_cpl(tag, OutcomeTrap, LsuCauseLoadAccess, field_address(value, tag, 63), 63,
               "indexed, last byte of the register");

    // a lower fault during the refetch replaces the one being formed
    accept(value, tag);
    ld_fault_valid = 1'b1;
    ld_fault = own_fault(tag, 50, LsuCauseLoadAccess, 1'b0, 1'b0, '0);
    step(6);
    check(tval_req_valid || refetch_q.size() > 0, "indexed: refetch in flight");
    iss_fault_valid = 1'b1;
    iss_fault = own_fault(tag, 40, LsuCauseLoadAccess, 1'b1, 1'b0, '0);
    step();
    pass_record(tag, OutcomeComplete, CauseNone, '0, '0);
    step();
    expect_cpl(tag, OutcomeTrap, LsuCauseLoadAccess, line_after(field_address(value, tag, 40)), 40,
               "indexed, replaced during refetch");
    wait_free(tag, "tval");
  endtask

  task automatic test_free_order();
    tag_t tags[2];
    do_reset();
    accept(make_instr(FormUnit, 1'b1, 1'b0, 0, 3, 3, 64, 64'h6000), tags[0]);
    accept(make_instr(FormUnit, 1'b0, 1'b0, 0, 3, 3, 64, 64'h7000), tags[1]);

    // the store faults early while its data is still arriving
    op_busy[tags[0]] = 1'b1;
    commit_valid = 1'b1;
    commit_tag = tags[0];
    step();
    check(ord_pending[tags[0]] && !ord_pending[tags[1]], "free order: ordering outputs");
    iss_fault_valid = 1'b1;
    iss_fault = own_fault(tags[0], 0, LsuCauseStoreAccess, 1'b0, 1'b0, '0);
    step();
    pass_record(tags[0], OutcomeComplete, CauseNone, '0, '0);
    step();
    pass_record(tags[1], OutcomeComplete, CauseNone, '0, '0);
    check(!ord_pending[tags[0]], "free order: ordering output low once the record is in");
    step();
    expect_cpl(tags[1], OutcomeComplete, LsuCauseNone, '0, 0, "free order, load");
    expect_cpl(tags[0], OutcomeTrap, LsuCauseStoreAccess, 64'h6000, 0, "free order, store");

    step(8);
    check(free_log.size() == 0, "free order: free with operand data outstanding");
    op_busy[tags[1]] = 1'b1;
    op_busy[tags[0]] = 1'b0;
    step(6);
    check(free_log.size() == 1 && free_log[0] == tags[0], "free order: only the older slot");
    op_busy[tags[1]] = 1'b0;
    wait_free(tags[1], "free order");
    check(free_log.size() == 2, "free order: both freed");

    // a kill while the record is offered lets the record complete
    accept(make_instr(FormUnit, 1'b1, 1'b0, 0, 3, 3, 64, 64'h7000), tags[0]);
    accept(make_instr(FormUnit, 1'b0, 1'b0, 0, 3, 3, 64, 64'h7000), tags[1]);
    commit_valid = 1'b1;
    commit_tag = tags[0];
    st_busy[tags[0]] = 1'b1;
    cpl_ready = 1'b0;
    step();
    pass_record(tags[0], OutcomeComplete, CauseNone, '0, '0);
    step();
    pass_record(tags[1], OutcomeComplete, CauseNone, '0, '0);
    step(3);
    check(cpl_valid && cpl.tag == tags[1], "kill at record: record offered");
    kill_valid = 1'b1;
    kill_tag   = tags[1];
    step(3);
    check(cpl_valid && cpl.tag == tags[1], "kill at record: record kept");
    check(free_log.size() == 2, "kill at record: killed slot freed with its record offered");
    cpl_ready = 1'b1;
    expect_cpl(tags[1], OutcomeComplete, LsuCauseNone, '0, 0, "kill at record");
    check(ord_pending[tags[0]], "kill at record: store writes still held");
    st_busy[tags[0]] = 1'b0;
    expect_cpl(tags[0], OutcomeComplete, LsuCauseNone, '0, 0, "kill at record, older");
    wait_free(tags[1], "kill at record");
  endtask

  // A commit or a kill in the cycle a record is taken acts on the retiring instruction
  // only, a kill naming it still kills the younger one, and the slot's next instruction
  // starts clean.
  task automatic test_take_cycle();
    tag_t tags  [2];
    tag_t other;
    do_reset();
    for (int variant = 0; variant < 2; variant++) begin
      string name;
      name = variant == 0 ? "commit at take" : "kill at take";
      accept(make_instr(FormUnit, 1'b0, 1'b0, 0, 3, 3, 64, 64'h8000), tags[0]);
      accept(make_instr(FormUnit, 1'b0, 1'b0, 0, 3, 3, 64, 64'h8200), tags[1]);
      ld_idle[tags[0]] = 1'b0;
      ld_idle[tags[1]] = 1'b0;
      pass_record(tags[0], OutcomeComplete, CauseNone, '0, '0);
      step();
      pass_record(tags[1], OutcomeComplete, CauseNone, '0, '0);
      cpl_ready = 1'b0;
      ld_idle[tags[0]] = 1'b1;
      step(2);
      check(cpl_valid && cpl.tag == tags[0], $sformatf("%s: record held", name));
      cpl_ready = 1'b1;
      if (variant == 0) begin
        commit_valid = 1'b1;
        commit_tag   = tags[0];
      end else begin
        kill_valid = 1'b1;
        kill_tag   = tags[0];
      end
      @(negedge clk);
      check(free_valid && free_slot == tags[0] && cpl_valid && cpl.tag == tags[0], $sformatf(
            "%s: record taken and slot freed in one cycle", name));
      step();
      check(
          !slot[tags[0]].valid && !slot[tags[0]].committed && !slot[tags[0]].killed &&
              !slot[tags[0]].stop && !slot[tags[0]].fault,
          $sformatf("%s: freed slot keeps nothing of the commit or kill", name));
      check(slot[tags[1]].killed == (variant == 1) && !slot[tags[1]].committed, $sformatf(
            "%s: younger slot killed by the kill only", name));
      expect_cpl(tags[0], OutcomeComplete, LsuCauseNone, '0, 0, name);
      ld_idle[tags[1]] = 1'b1;
      if (variant == 0) begin
        expect_cpl(tags[1], OutcomeComplete, LsuCauseNone, '0, 0, name);
      end
      wait_free(tags[1], name);
      check(cpl_log.size() == 0, $sformatf("%s: no other record", name));

      // the ring comes round to the freed slot again
      other = tags[1];
      while (instr_tag != tags[0]) begin
        accept(make_instr(FormUnit, 1'b0, 1'b0, 0, 0, 0, 8, 64'h8400), other);
        pass_record(other, OutcomeComplete, CauseNone, '0, '0);
        step();
        expect_cpl(other, OutcomeComplete, LsuCauseNone, '0, 0, name);
        wait_free(other, name);
      end
      accept(make_instr(FormUnit, 1'b0, 1'b0, 0, 3, 3, 64, 64'h8600), other);
      check(
          other == tags[0] && !slot[other].committed && !slot[other].killed &&
              !slot[other].stop && !slot[other].fault,
          $sformatf("%s: slot reused clean", name));
      pass_record(other, OutcomeComplete, CauseNone, '0, '0);
      step();
      expect_cpl(other, OutcomeComplete, LsuCauseNone, '0, 0, $sformatf("%s, reused", name));
      wait_free(other, name);
    end
  endtask

  // A kill in the cycle the last register write is offered and not taken: the write is
  // taken in the next cycle, and no record is offered for the killed slot. Then a held
  // record keeps the port while an older slot becomes ready.
  task automatic test_kill_last_write();
    tag_t tags[2];
    do_reset();
    accept(make_instr(FormUnit, 1'b0, 1'b0, 0, 3, 3, 64, 64'h9000), tags[0]);
    ld_idle[tags[0]] = 1'b0;
    pass_record(tags[0], OutcomeComplete, CauseNone, '0, '0);
    step(2);
    kill_valid = 1'b1;
    kill_tag   = tags[0];
    @(negedge clk);
    check(!cpl_valid, "kill at last write: no record while the write is held");
    step();
    ld_idle[tags[0]] = 1'b1;
    @(negedge clk);
    check(!cpl_valid, "kill at last write: no record when the write is taken");
    wait_free(tags[0], "kill at last write");
    check(cpl_log.size() == 0, "kill at last write: no record of the killed slot");

    accept(make_instr(FormUnit, 1'b0, 1'b0, 0, 3, 3, 64, 64'h9200), tags[0]);
    accept(make_instr(FormUnit, 1'b0, 1'b0, 0, 3, 3, 64, 64'h9400), tags[1]);
    ld_idle[tags[0]] = 1'b0;
    ld_idle[tags[1]] = 1'b1;
    cpl_ready = 1'b0;
    pass_record(tags[1], OutcomeComplete, CauseNone, '0, '0);
    step();
    pass_record(tags[0], OutcomeComplete, CauseNone, '0, '0);
    step(2);
    check(cpl_valid && cpl.tag == tags[1], "held record: younger record offered");
    ld_idle[tags[0]] = 1'b1;
    step(3);
    check(cpl_valid && cpl.tag == tags[1], "held record: kept while the older slot is ready");
    cpl_ready = 1'b1;
    expect_cpl(tags[1], OutcomeComplete, LsuCauseNone, '0, 0, "held record, younger");
    expect_cpl(tags[0], OutcomeComplete, LsuCauseNone, '0, 0, "held record, older");
    wait_free(tags[1], "held record");
  endtask

  task automatic test_reset();
    tag_t tag;
    do_reset();
    for (int i = 0; i < 3; i++) begin
      accept(make_instr(FormIdxUnord, 1'b1, 1'b0, 0, 3, 0, 8, 64'ha000), tag);
    end
    commit_valid = 1'b1;
    commit_tag = '0;
    iss_fault_valid = 1'b1;
    iss_fault = own_fault('0, 3, LsuCauseStoreAccess, 1'b0, 1'b0, '0);
    step();
    cpl_ready = 1'b0;
    pass_record('0, OutcomeComplete, CauseNone, '0, '0);
    iss_fault_valid = 1'b1;
    iss_fault = own_fault(2'd1, 5, LsuCauseStoreAccess, 1'b0, 1'b0, '0);
    step(5);

    // reset in mid-traffic, then an instruction in the first cycle after it
    rst_n = 1'b0;
    step(2);
    rst_n = 1'b1;
    next_free = '0;
    cpl_log.delete();
    free_log.delete();
    cpl_ready = 1'b1;
    #1;
    check(instr_ready && instr_tag == '0, "reset: ready with tag 0 in the first cycle");
    accept(make_instr(FormUnit, 1'b0, 1'b0, 0, 0, 0, 8, 64'hb000), tag);
    check(tag == '0 && slot[1].valid == 1'b0 && slot[2].valid == 1'b0, "reset: ring cleared");
    pass_record(tag, OutcomeComplete, CauseNone, '0, '0);
    step();
    expect_cpl(tag, OutcomeComplete, LsuCauseNone, '0, 0, "reset, first instruction");
    wait_free(tag, "reset");
  endtask

  task automatic test_kill_wrap();
    tag_t tags[4];
    do_reset();

    // move the ring head to slot 2
    for (int i = 0; i < 2; i++) begin
      accept(make_instr(FormUnit, 1'b0, 1'b0, 0, 0, 0, 8, 64'hc000), tags[0]);
      pass_record(tags[0], OutcomeComplete, CauseNone, '0, '0);
      step();
      expect_cpl(tags[0], OutcomeComplete, LsuCauseNone, '0, 0, "kill wrap, warm-up");
      wait_free(tags[0], "kill wrap, warm-up");
    end

    // a kill of the second oldest reaches the slots behind the wrap
    for (int i = 0; i < 4; i++) begin
      accept(make_instr(FormUnit, 1'b0, 1'b0, 0, 0, 0, 8, 64'hd000), tags[i]);
    end
    check(tags[0] == 2'd2 && tags[3] == 2'd1, "kill wrap: ring order");
    kill_valid = 1'b1;
    kill_tag   = tags[1];
    step();
    check(
        !slot[tags[0]].killed && slot[tags[1]].killed && slot[tags[2]].killed &&
          slot[tags[3]].killed,
        "kill wrap: named slot and every younger one killed");
    pass_record(tags[0], OutcomeComplete, CauseNone, '0, '0);
    step();
    expect_cpl(tags[0], OutcomeComplete, LsuCauseNone, '0, 0, "kill wrap, oldest");
    wait_free(tags[3], "kill wrap");
    check(free_log.size() == 6 && cpl_log.size() == 0, "kill wrap: frees and records");
  endtask

  // random traffic against a reference of each slot

  localparam int SourceAgu = 0;
  localparam int SourceIss = 1;
  localparam int SourceLd = 2;

  bit          random_on;
  int unsigned random_kills;
  int unsigned random_faults;
  int unsigned random_outcomes[4];

  typedef struct {
    bit          live;
    bit          killed;
    bit          committed;
    bit          retired;
    bit          beat;
    bit          agu_done;
    bit          rec_sent;
    bit          cpl_allowed;
    bit          cpl_seen;
    bit          flush;
    bit          has_fault;
    int unsigned fault_key;
    lsu_cause_e  cause;
    va_t         tval;
    int unsigned order;
    int unsigned agu_until;
    int unsigned ld_until;
    int unsigned st_until;
    int unsigned op_until;
    lsu_instr_t  instr;
  } ref_slot_t;

  ref_slot_t ref_slots[LsuSlots];

  function automatic lsu_instr_t random_instr();
    lsu_instr_t value;
    int nf;
    int limit;
    value = '0;
    value.form = lsu_form_e'($urandom_range(3));
    value.store = $urandom_range(1);
    value.emul = 2'($urandom_range(3));
    nf = $urandom_range((8 >> value.emul) - 1);
    value.nf = 3'(nf);
    value.eew = 2'($urandom_range(3));
    value.idx_eew = 2'($urandom_range(3));
    value.idx_emul = 2'($urandom_range(3));
    value.fof = value.form == FormUnit && !value.store && $urandom_range(1);
    limit = (64 << value.emul) >> value.eew;
    if (limit > 512 / (nf + 1)) limit = 512 / (nf + 1);
    if (value.form inside {FormIdxUnord, FormIdxOrd} &&
        limit > ((64 << value.idx_emul) >> value.idx_eew)) begin
      limit = (64 << value.idx_emul) >> value.idx_eew;
    end
    value.evl = evl_t'($urandom_range(limit));
    value.base = {$urandom(), $urandom()};
    value.stride = {$urandom(), $urandom()};
    return value;
  endfunction

  function automatic bit older_than(input tag_t a, input tag_t b);
    return ref_slots[a].order < ref_slots[b].order;
  endfunction

  // fault of an own source, merged as the queue must merge it
  function automatic void ref_merge(input tag_t tag, input int unsigned key,
                                    input lsu_cause_e cause, input va_t tval);
    if (!ref_slots[tag].has_fault || key < ref_slots[tag].fault_key) begin
      ref_slots[tag].has_fault = 1'b1;
      ref_slots[tag].fault_key = key;
      ref_slots[tag].cause = cause;
      ref_slots[tag].tval = tval;
    end
  endfunction

  task automatic random_fault(input int source, input tag_t tag);
    lsu_instr_t value;
    int fields;
    int k;
    bit part2;
    lsu_fault_t report;
    va_t tval;
    value = ref_slots[tag].instr;
    fields = int'(value.evl) * (int'(value.nf) + 1);
    k = $urandom_range(fields - 1);
    part2 = source != SourceAgu && $urandom_range(1);
    tval = field_address(value, tag, k);
    if (part2) tval = line_after(tval);
    if (source == SourceAgu) begin
      report = own_fault(tag, k, value.store ? LsuCauseStoreMisaligned : LsuCauseLoadMisaligned,
                         1'b0, 1'b1, tval);
      agu_fault_valid = 1'b1;
      agu_fault = report;
    end else if (source == SourceIss) begin
      report = own_fault(tag, k, value.store ? LsuCauseStoreAccess : LsuCauseLoadAccess, part2,
                         1'b0, '0);
      iss_fault_valid = 1'b1;
      iss_fault = report;
    end else begin
      report = own_fault(tag, k, LsuCauseLoadAccess, part2, 1'b0, '0);
      ld_fault_valid = 1'b1;
      ld_fault = report;
    end
    ref_merge(tag, 2 * k + int'(part2), report.cause, tval);
    random_faults++;
  endtask


  task automatic test_random(input int unsigned count);
    int unsigned accepted;
    int unsigned order;
    int unsigned idle;
    tag_t tag;
    do_reset();
    for (int s = 0; s < LsuSlots; s++) begin
      ref_slots[s] = '{default: '0, instr: '0, cause: LsuCauseNone};
    end
    accepted = 0;
    order = 0;
    idle = 0;
    while ((accepted < count || valid_any()) && idle < 2000) begin
      int unsigned now;
      now = cycle;
      idle++;

      // commit, oldest uncommitted slot in flight
      if ($urandom_range(3) == 0) begin
        int pick;
        pick = -1;
        for (int s = 0; s < LsuSlots; s++) begin
          if (ref_slots[s].live && !ref_slots[s].killed && !ref_slots[s].retired &&
              !ref_slots[s].committed && (pick < 0 || older_than(
                  tag_t'(s), tag_t'(pick)
              ))) begin
            pick = s;
          end
        end
        if (pick >= 0 && !(cpl_valid && cpl.tag == tag_t'(pick) && cpl_ready)) begin
          commit_valid = 1'b1;
          commit_tag = tag_t'(pick);
          ref_slots[pick].committed = 1'b1;
        end
      end

      // kill of an uncommitted slot and every younger one in flight
      if ($urandom_range(29) == 0) begin
        int pick;
        pick = $urandom_range(LsuSlots - 1);
        if (ref_slots[pick].live && !ref_slots[pick].killed && !ref_slots[pick].retired &&
            !ref_slots[pick].committed && !(commit_valid && commit_tag == tag_t'(pick)) &&
            !(cpl_valid && cpl.tag == tag_t'(pick) && cpl_ready)) begin
          kill_valid = 1'b1;
          kill_tag   = tag_t'(pick);
          random_kills++;
          for (int s = 0; s < LsuSlots; s++) begin
            if (ref_slots[s].live && !ref_slots[s].retired &&
                !(cpl_valid && cpl.tag == tag_t'(s) && cpl_ready) &&
                !older_than(
                    tag_t'(s), tag_t'(pick)
                )) begin
              ref_slots[s].killed = 1'b1;
              ref_slots[s].cpl_allowed = cpl_valid && cpl.tag == tag_t'(s);
              if (!ref_slots[s].beat) ref_slots[s].agu_until = now;
            end
          end
        end
      end

      // first beat of the oldest slot that has none
      begin
        int pick;
        pick = -1;
        for (int s = 0; s < LsuSlots; s++) begin
          if (ref_slots[s].live && !ref_slots[s].beat && !ref_slots[s].killed &&
              (pick < 0 || older_than(
                  tag_t'(s), tag_t'(pick)
              ))) begin
            pick = s;
          end
        end
        if (pick >= 0 && !first_hold && !kill_valid && $urandom_range(
                1
            ) && (!ref_slots[pick].instr.store || ref_slots[pick].committed)) begin
          beat_first = 1'b1;
          beat_first_slot = tag_t'(pick);
          ref_slots[pick].beat = 1'b1;
          ref_slots[pick].agu_until = now + $urandom_range(1, 6);
        end
      end

      // own faults of slots with a beat and no record yet
      for (int source = SourceAgu; source <= SourceLd; source++) begin
        int pick;
        pick = $urandom_range(LsuSlots - 1);
        if ($urandom_range(
                19
            ) == 0 && ref_slots[pick].live && ref_slots[pick].beat && !ref_slots[pick].rec_sent &&
                ref_slots[pick].instr.evl != '0) begin
          random_fault(source, tag_t'(pick));
        end
      end

      // translation records in the order of first beats
      begin
        int pick;
        pick = -1;
        for (int s = 0; s < LsuSlots; s++) begin
          if (ref_slots[s].live && ref_slots[s].beat && !ref_slots[s].rec_sent &&
              (pick < 0 || older_than(
                  tag_t'(s), tag_t'(pick)
              ))) begin
            pick = s;
          end
        end
        if (pick >= 0 && now >= ref_slots[pick].agu_until && $urandom_range(2) == 0) begin
          lsu_instr_t value;
          int fields;
          int choice;
          value = ref_slots[pick].instr;
          fields = int'(value.evl) * (int'(value.nf) + 1);
          choice = $urandom_range(9);
          ref_slots[pick].rec_sent = 1'b1;
          ref_slots[pick].ld_until = now + $urandom_range(8);
          ref_slots[pick].st_until = now + $urandom_range(8);
          if (choice == 0 && !ref_slots[pick].committed) begin
            pass_record(tag_t'(pick), OutcomeFlush, CauseNone, '0, '0);
            ref_slots[pick].flush = 1'b1;
          end else if (choice < 4 && fields > 0) begin
            int  k;
            va_t tval;
            k = $urandom_range(fields - 1);
            tval = {$urandom(), $urandom()};
            pass_record(tag_t'(pick), (value.fof && k > 0) ? OutcomeTrim : OutcomeTrap,
                        value.store ? CauseStorePage : CauseLoadPage, tval, elem_idx_t'(k));
            ref_merge(tag_t'(pick), 2 * k, value.store ? LsuCauseStorePage : LsuCauseLoadPage,
                      tval);
          end else begin
            pass_record(tag_t'(pick), OutcomeComplete, CauseNone, '0, '0);
          end
        end
      end

      // new instruction
      if (accepted < count && instr_ready && $urandom_range(2) == 0) begin
        lsu_instr_t value;
        value = random_instr();
        tag = instr_tag;
        instr_valid = 1'b1;
        instr = value;
        for (int r = 0; r < GroupRegs; r++) begin
          for (int w = 0; w < VlenBits / 32; w++) begin
            index_regs[tag][r][32*w+:32] = $urandom();
          end
        end
        ref_slots[tag] = '{default: '0, instr: value, cause: LsuCauseNone};
        ref_slots[tag].live = 1'b1;
        ref_slots[tag].order = order;
        ref_slots[tag].agu_until = '1;
        ref_slots[tag].ld_until = '1;
        ref_slots[tag].st_until = '1;
        ref_slots[tag].op_until = now + $urandom_range(20);
        order++;
        accepted++;
      end

      cpl_ready = $urandom_range(3) != 0;
      tval_req_ready = $urandom_range(3) != 0;
      random_status(now + 1);
      step();
      instr_valid = 1'b0;
      random_status(now + 1);
      if (cpl_valid || free_valid || instr_ready) idle = 0;
    end
    check(idle < 2000, "random: traffic stalled");
    for (int s = 0; s < LsuSlots; s++) begin
      check(!slot[s].valid, $sformatf("random: slot %0d left valid", s));
    end
    $display(
        "random: %0d instructions, %0d kills, %0d own faults, records %0d complete, %0d trap, %0d trim, %0d flush",
        accepted, random_kills, random_faults, random_outcomes[0], random_outcomes[1],
        random_outcomes[2], random_outcomes[3]);
  endtask

  function automatic bit valid_any();
    for (int s = 0; s < LsuSlots; s++) begin
      if (ref_slots[s].live) return 1'b1;
    end
    return 1'b0;
  endfunction

  // status levels that the other units would show in the cycle
  function automatic void random_status(input int unsigned now);
    for (int s = 0; s < LsuSlots; s++) begin
      bit refetch;
      refetch = tval_req_valid && tval_req_slot == tag_t'(s);
      foreach (refetch_q[i]) begin
        if (refetch_q[i].slot == tag_t'(s)) refetch = 1'b1;
      end
      agu_idle[s] = !ref_slots[s].live || now >= ref_slots[s].agu_until;
      ld_idle[s] = !ref_slots[s].live || ref_slots[s].instr.store || !ref_slots[s].beat ||
          (ref_slots[s].rec_sent && now >= ref_slots[s].ld_until);
      st_busy[s] = ref_slots[s].live && ref_slots[s].instr.store && ref_slots[s].beat &&
          !(ref_slots[s].rec_sent && now >= ref_slots[s].st_until);
      op_busy[s] = (ref_slots[s].live && now < ref_slots[s].op_until) || refetch;
    end
  endfunction

  // reference checks of records and frees in the random test
  always @(negedge clk) begin
    if (rst_n && random_on) begin
      if (cpl_valid && cpl_ready) begin
        check_random_cpl(cpl);
      end
      if (free_valid) begin
        ref_slot_t entry;
        entry = ref_slots[free_slot];
        check(entry.live, "random: free of an empty slot");
        check(entry.killed || entry.cpl_seen, "random: free before the record was taken");
        ref_slots[free_slot].live = 1'b0;
      end
    end
  end


  function automatic void check_random_cpl(input lsu_cpl_t seen);
    ref_slot_t entry;
    int nf;
    int k;
    int seg;
    outcome_e outcome;
    entry = ref_slots[seen.tag];
    check(entry.live && !entry.cpl_seen, "random: record of an empty or retired slot");
    check(!entry.killed || entry.cpl_allowed, "random: record of a killed slot");
    check(entry.rec_sent, "random: record before the translation record");
    ref_slots[seen.tag].cpl_seen = 1'b1;
    ref_slots[seen.tag].retired = 1'b1;
    nf = int'(entry.instr.nf) + 1;
    k = entry.fault_key / 2;
    seg = k / nf;
    if (entry.flush) begin
      outcome = OutcomeFlush;
    end else if (!entry.has_fault) begin
      outcome = OutcomeComplete;
    end else if (entry.instr.fof && seg > 0) begin
      outcome = OutcomeTrim;
    end else begin
      outcome = OutcomeTrap;
    end
    random_outcomes[outcome]++;
    check(seen.outcome == outcome, $sformatf(
          "random: tag %0d outcome %s, expected %s", seen.tag, seen.outcome.name(), outcome.name()
          ));
    if (outcome inside {OutcomeTrap, OutcomeTrim}) begin
      check(seen.cause == entry.cause && seen.tval == entry.tval && seen.idx == elem_idx_t'(seg),
            $sformatf(
            "random: tag %0d fault %0d %h %0d, expected %0d %h %0d",
            seen.tag,
            seen.cause,
            seen.tval,
            seen.idx,
            entry.cause,
            entry.tval,
            seg
            ));
    end
  endfunction

  initial begin
    string test;
    cycle = 0;
    errors = 0;
    checks = 0;
    refetch_count = 0;
    tval_rsp_valid = 1'b0;
    tval_rsp = '0;
    if (!$value$plusargs("test=%s", test)) begin
      test = "all";
    end
    if (test == "all" || test == "kill_unsent") test_kill_unsent();
    if (test == "all" || test == "kill_wrap") test_kill_wrap();
    if (test == "all" || test == "late_record") test_kill_beat_late_record();
    if (test == "all" || test == "merge") test_merge();
    if (test == "all" || test == "fof") test_fof();
    if (test == "all" || test == "tval") test_tval();
    if (test == "all" || test == "free_order") test_free_order();
    if (test == "all" || test == "reset") test_reset();
    if (test == "all" || test == "take_cycle") test_take_cycle();
    if (test == "all" || test == "kill_last_write") test_kill_last_write();
    if (test == "all" || test == "random") begin
      random_on = 1'b1;
      test_random(400);
      random_on = 1'b0;
    end
    step(5);
    if (errors == 0 && checks > 0) begin
      $display("PASS: %0d checks", checks);
    end else begin
      $display("FAIL: %0d of %0d checks", errors, checks);
      $fatal(1, "lsu queue testbench failed");
    end
    $finish;
  end

endmodule
