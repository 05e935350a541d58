module tb_lsu_agu;
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;

  localparam int unsigned Slots = LsuSlots;
  localparam int unsigned FifoDepth = LsuDefaultCfg.index_regs;
  localparam int unsigned FetchLatency = 3;
  localparam int unsigned IdleLatency = 3;
  localparam int unsigned SetupLatency = 4;
  localparam int unsigned TimeoutCycles = 20000;

  logic                   clk_i;
  logic                   rst_ni;

  logic                   alloc_valid;
  tag_t                   alloc_slot;
  lsu_slot_t  [Slots-1:0] slot;
  lsu_instr_t [Slots-1:0] slot_instr;
  logic                   first_hold;
  vreg_t      [Slots-1:0] mask;
  tag_mask_t              mask_valid;
  logic                   idx_valid;
  lsu_index_t             idx;
  logic                   idx_pop;
  logic                   elem_valid;
  elem_req_t              elem;
  logic                   elem_ready;
  logic                   beat_first;
  tag_t                   beat_first_slot;
  tag_mask_t              agu_idle;
  logic                   agu_fault_valid;
  lsu_fault_t             agu_fault;

  cvt_lsu_agu dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid),
      .alloc_slot_i     (alloc_slot),
      .slot_i           (slot),
      .slot_instr_i     (slot_instr),
      .first_hold_i     (first_hold),
      .mask_i           (mask),
      .mask_valid_i     (mask_valid),
      .idx_valid_i      (idx_valid),
      .idx_i            (idx),
      .idx_pop_o        (idx_pop),
      .elem_valid_o     (elem_valid),
      .elem_o           (elem),
      .elem_ready_i     (elem_ready),
      .beat_first_o     (beat_first),
      .beat_first_slot_o(beat_first_slot),
      .agu_idle_o       (agu_idle),
      .agu_fault_valid_o(agu_fault_valid),
      .agu_fault_o      (agu_fault)
  );

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // one instruction, its reference stream and what the port carried

  class instr_c;
    int              seq;
    string           name;
    lsu_instr_t      ins;
    vreg_t           mask;
    vreg_t           regs         [GroupRegs];
    int              mask_delay;
    int              commit_delay;
    int              free_delay;

    int              exp_k        [        $];
    longint unsigned exp_va       [        $];
    bit              exp_fault;
    int              exp_fault_k;
    longint unsigned exp_fault_va;

    int              got_k        [        $];
    longint unsigned got_va       [        $];
    int              beats;
    bit              first_seen;
    bit              closed;
    bit              last_empty;
    bit              got_fault;
    int              got_fault_k;
    longint unsigned got_fault_va;
    lsu_cause_e      got_cause;
    bit              killed;
    bit              stopped;
    int              first_cycle;
    int              last_cycle;
    int              alloc_cycle;
  endclass

  function automatic longint unsigned index_value(instr_c instr, int seg);
    int per_reg;
    int width;
    vreg_t shifted;
    longint unsigned value;
    per_reg = 64 >> instr.ins.idx_eew;
    width   = 8 << instr.ins.idx_eew;
    shifted = instr.regs[seg/per_reg] >> ((seg % per_reg) * width);
    value   = shifted[63:0];
    if (width < 64) begin
      value = value & ((64'd1 << width) - 1);
    end
    return value;
  endfunction

  // Reference stream: every active field in field order, the unit-stride forms
  // keeping a field only when it touches a page that no earlier field touched.
  function automatic void build_expected(instr_c instr);
    int fields;
    longint unsigned size;
    longint unsigned va;
    longint unsigned page_first;
    longint unsigned page_last;
    bit led[longint unsigned];
    fields = instr.ins.nf + 1;
    size   = 64'd1 << instr.ins.eew;
    instr.exp_k.delete();
    instr.exp_va.delete();
    instr.exp_fault = 1'b0;
    for (int i = int'(instr.ins.vstart); i < int'(instr.ins.evl); i++) begin
      if (instr.ins.masked && !instr.mask[i]) begin
        continue;
      end
      for (int f = 0; f < fields; f++) begin
        int k;
        k = i * fields + f;
        case (instr.ins.form)
          FormUnit: va = instr.ins.base + longint'(k) * size;
          FormStrided: va = instr.ins.base + longint'(i) * instr.ins.stride + longint'(f) * size;
          default: va = instr.ins.base + index_value(instr, i) + longint'(f) * size;
        endcase
        if (instr.ins.form == FormUnit) begin
          page_first = va >> PgOffW;
          page_last  = (va + size - 1) >> PgOffW;
          if (led.exists(page_first) && led.exists(page_last)) begin
            continue;
          end
          led[page_first] = 1'b1;
          led[page_last]  = 1'b1;
        end
        if (va + size - 1 < va) begin
          instr.exp_fault = 1'b1;
          instr.exp_fault_k = k;
          instr.exp_fault_va = va;
          return;
        end
        instr.exp_k.push_back(k);
        instr.exp_va.push_back(va);
      end
    end
  endfunction

  // harness state

  instr_c pending       [    $];
  instr_c all_instr     [    $];
  instr_c slot_obj      [Slots];
  int     cycle;
  int     errors;
  int     next_seq;
  int     alloc_ptr;
  int     free_ptr;
  int     commit_ptr;
  int     last_seq;
  int     ready_pct;
  int     hold_pct;
  int     kill_pct;
  int     stop_pct;
  int     fetch_pct;
  int     fetch_latency;
  bit     trace;
  bit     kill_req;
  int     kill_req_slot;
  int     since_last    [Slots];
  int     since_alloc   [Slots];

  typedef struct {
    tag_t  slot;
    int    vreg;
    vreg_t data;
    int    ready_at;
  } fifo_entry_t;

  fifo_entry_t fifo[$];
  fifo_entry_t fetch_list[$];

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  function automatic bit slot_older_or_same(int a, int b);
    return slot_obj[a] != null && slot_obj[b] != null && slot_obj[a].seq <= slot_obj[b].seq;
  endfunction

  // per-instruction final check
  task automatic check_done(instr_c instr);
    bit prefix_ok;
    prefix_ok = instr.got_k.size() <= instr.exp_k.size();
    for (int n = 0; n < instr.got_k.size() && prefix_ok; n++) begin
      prefix_ok = instr.got_k[n] == instr.exp_k[n] && instr.got_va[n] == instr.exp_va[n];
    end
    if (instr.killed || instr.stopped) begin
      if (!prefix_ok) begin
        fail($sformatf("%s: stopped stream is not a prefix of the reference", instr.name));
      end
      if (instr.killed && instr.beats == 0 && instr.closed) begin
        fail($sformatf("%s: killed without beats but closed", instr.name));
      end
      if (instr.got_fault && (!instr.exp_fault || instr.got_fault_k != instr.exp_fault_k)) begin
        fail($sformatf("%s: wrong wrap fault after stop", instr.name));
      end
    end else begin
      if (!instr.closed) begin
        fail($sformatf("%s: no last beat", instr.name));
      end
      if (!prefix_ok || instr.got_k.size() != instr.exp_k.size()) begin
        fail($sformatf(
             "%s: got %0d fields, expected %0d (or a field differs)",
             instr.name,
             instr.got_k.size(),
             instr.exp_k.size()
             ));
        for (int n = 0; n < instr.exp_k.size() || n < instr.got_k.size(); n++) begin
          $display("  %0d: exp k %0d va %h | got k %0d va %h", n,
                   n < instr.exp_k.size() ? instr.exp_k[n] : -1,
                   n < instr.exp_va.size() ? instr.exp_va[n] : 0,
                   n < instr.got_k.size() ? instr.got_k[n] : -1,
                   n < instr.got_va.size() ? instr.got_va[n] : 0);
        end
      end
      if (instr.got_fault != instr.exp_fault) begin
        fail($sformatf(
             "%s: wrap fault %0d, expected %0d", instr.name, instr.got_fault, instr.exp_fault));
      end else if (instr.exp_fault) begin
        if (instr.got_fault_k != instr.exp_fault_k || instr.got_fault_va != instr.exp_fault_va) begin
          fail($sformatf(
               "%s: wrap fault at %0d/%h, expected %0d/%h",
               instr.name,
               instr.got_fault_k,
               instr.got_fault_va,
               instr.exp_fault_k,
               instr.exp_fault_va
               ));
        end
        if (instr.got_cause != (instr.ins.store ? LsuCauseStoreMisaligned : LsuCauseLoadMisaligned)) begin
          fail($sformatf("%s: wrap fault cause %0d", instr.name, instr.got_cause));
        end
        if (!instr.last_empty && instr.exp_k.size() == 0) begin
          fail($sformatf("%s: a wrap at the first field needs an empty last beat", instr.name));
        end
      end
      if (instr.exp_k.size() == 0 && !instr.exp_fault && (instr.beats != 1 || !instr.last_empty)) begin
        fail($sformatf("%s: no active field needs exactly one empty last beat", instr.name));
      end
    end
  endtask

  // the harness runs on the rising edge and drives with nonblocking assignments

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid <= 1'b0;
      alloc_slot <= '0;
      slot <= '0;
      slot_instr <= '0;
      mask <= '0;
      mask_valid <= '0;
      first_hold <= 1'b0;
      elem_ready <= 1'b0;
      idx_valid <= 1'b0;
      alloc_ptr  = 0;
      free_ptr   = 0;
      commit_ptr = 0;
      fifo.delete();
      fetch_list.delete();
      for (int s = 0; s < Slots; s++) begin
        slot_obj[s] = null;
      end
    end else begin
      lsu_slot_t [Slots-1:0] slot_next;
      logic hold_next;
      cycle++;
      slot_next = slot;

      // a first-beat pulse comes with its beat
      if (beat_first && !elem_valid) begin
        fail("beat_first without a beat");
      end

      // first beats
      if (beat_first) begin
        instr_c instr;
        instr = slot_obj[beat_first_slot];
        if (instr == null || instr.first_seen || elem.tag != beat_first_slot) begin
          fail("unexpected first beat pulse");
        end else begin
          instr.first_seen  = 1'b1;
          instr.first_cycle = cycle;
        end
      end

      if (trace && elem_valid && elem_ready) begin
        $display("%0d beat tag %0d last %0d lanes %b k0 %0d va0 %h", cycle, elem.tag, elem.last,
                 {elem.lane[7].active, elem.lane[6].active, elem.lane[5].active,
                  elem.lane[4].active, elem.lane[3].active, elem.lane[2].active,
                  elem.lane[1].active, elem.lane[0].active}, elem.lane[0].idx, elem.lane[0].va);
      end
      if (trace && agu_fault_valid) begin
        $display("%0d fault slot %0d k %0d", cycle, agu_fault.slot, agu_fault.k);
      end

      // beats
      if (elem_valid && elem_ready) begin
        instr_c instr;
        instr = slot_obj[elem.tag];
        if (instr == null) begin
          fail($sformatf("beat of free slot %0d", elem.tag));
        end else begin
          if (!instr.first_seen) begin
            fail($sformatf("%s: beat before its first beat pulse", instr.name));
          end
          if (instr.closed) begin
            fail($sformatf("%s: beat after the last beat", instr.name));
          end
          if (instr.seq < last_seq) begin
            fail($sformatf("%s: beat out of program order", instr.name));
          end
          last_seq = instr.seq;
          if (elem.store != instr.ins.store || elem.size != instr.ins.eew ||
              elem.fof != (instr.ins.fof && !instr.ins.store)) begin
            fail($sformatf("%s: beat flags", instr.name));
          end
          for (int l = 0; l < NumLanes; l++) begin
            if (elem.lane[l].active) begin
              instr.got_k.push_back(int'(elem.lane[l].idx));
              instr.got_va.push_back(elem.lane[l].va);
            end
          end
          instr.beats++;
          instr.last_cycle = cycle;
          if (elem.last) begin
            instr.closed = 1'b1;
            instr.last_empty = 1'b1;
            for (int l = 0; l < NumLanes; l++) begin
              if (elem.lane[l].active) begin
                instr.last_empty = 1'b0;
              end
            end
            since_last[elem.tag] = 0;
          end
        end
      end

      // wrap faults
      if (agu_fault_valid) begin
        instr_c instr;
        instr = slot_obj[agu_fault.slot];
        if (instr == null || instr.got_fault || !agu_fault.tval_valid || agu_fault.part2) begin
          fail("unexpected wrap fault report");
        end else begin
          instr.got_fault = 1'b1;
          instr.got_fault_k = int'(agu_fault.k);
          instr.got_fault_va = agu_fault.tval;
          instr.got_cause = agu_fault.cause;
        end
      end

      // index register pops
      if (idx_pop) begin
        if (!idx_valid || fifo.size() == 0) begin
          fail("pop of an empty index queue");
        end else begin
          void'(fifo.pop_front());
        end
      end

      // commits in program order
      for (int n = 0; n < Slots; n++) begin
        int s;
        s = (commit_ptr + n) % Slots;
        if (n == 0 && slot_obj[s] != null && slot_next[s].valid && !slot_next[s].killed &&
            !slot_next[s].committed && since_alloc[s] >= slot_obj[s].commit_delay) begin
          slot_next[s].committed = 1'b1;
          commit_ptr = (commit_ptr + 1) % Slots;
        end
      end

      // kills name the oldest uncommitted slot or a younger one, and kill every younger slot
      begin
        int target;
        target = -1;
        if (kill_req) begin
          target   = kill_req_slot;
          kill_req = 1'b0;
        end else if (kill_pct > 0 && $urandom_range(999) < kill_pct) begin
          int pick;
          pick = $urandom_range(Slots - 1);
          if (slot_obj[pick] != null && slot_next[pick].valid && !slot_next[pick].committed &&
              !slot_next[pick].killed) begin
            target = pick;
          end
        end
        if (target >= 0 && slot_obj[target] != null) begin
          for (int s = 0; s < Slots; s++) begin
            if (slot_obj[s] != null && slot_next[s].valid &&
                slot_obj[s].seq >= slot_obj[target].seq) begin
              if (slot_next[s].committed) begin
                fail("kill would name a committed instruction");
              end
              slot_next[s].killed = 1'b1;
              slot_next[s].stop   = 1'b1;
              slot_obj[s].killed  = 1'b1;
            end
          end
          // operand fetch drops the index registers of killed slots
          for (int e = fifo.size() - 1; e >= 0; e--) begin
            if (slot_next[fifo[e].slot].killed) begin
              fifo.delete(e);
            end
          end
          for (int e = fetch_list.size() - 1; e >= 0; e--) begin
            if (slot_next[fetch_list[e].slot].killed) begin
              fetch_list.delete(e);
            end
          end
        end
      end

      // a fault found elsewhere in the block stops an instruction that has sent a beat
      if (stop_pct > 0 && $urandom_range(999) < stop_pct) begin
        int pick;
        pick = $urandom_range(Slots - 1);
        if (slot_obj[pick] != null && slot_next[pick].valid && slot_obj[pick].first_seen &&
            !slot_next[pick].stop) begin
          slot_next[pick].stop   = 1'b1;
          slot_obj[pick].stopped = 1'b1;
        end
      end

      // frees in ring order, once the address generator is idle for the slot
      begin
        int s;
        s = free_ptr;
        if (slot_obj[s] != null && slot[s].valid && agu_idle[s] &&
            since_last[s] >= slot_obj[s].free_delay && !alloc_valid) begin
          instr_c instr;
          instr = slot_obj[s];
          if (!instr.killed && !instr.closed) begin
            fail($sformatf("%s: idle without a last beat", instr.name));
          end
          if (!instr.killed) begin
            foreach (fifo[e]) begin
              if (fifo[e].slot == tag_t'(s)) begin
                fail($sformatf("%s: index register left unpopped", instr.name));
              end
            end
            foreach (fetch_list[e]) begin
              if (fetch_list[e].slot == tag_t'(s)) begin
                fail($sformatf("%s: index register never fetched", instr.name));
              end
            end
          end
          check_done(instr);
          slot_next[s] = '0;
          mask_valid[s] <= 1'b0;
          slot_obj[s] = null;
          free_ptr = (free_ptr + 1) % Slots;
          if (commit_ptr == s) begin
            commit_ptr = (commit_ptr + 1) % Slots;
          end
        end
      end

      // allocation
      alloc_valid <= 1'b0;
      if (pending.size() > 0 && slot_obj[alloc_ptr] == null && !slot[alloc_ptr].valid) begin
        instr_c instr;
        instr = pending.pop_front();
        instr.alloc_cycle = cycle;
        slot_obj[alloc_ptr] = instr;
        slot_instr[alloc_ptr] <= instr.ins;
        mask[alloc_ptr] <= instr.ins.masked ? instr.mask : '1;
        slot_next[alloc_ptr] = '0;
        slot_next[alloc_ptr].valid = 1'b1;
        alloc_valid <= 1'b1;
        alloc_slot  <= tag_t'(alloc_ptr);
        since_alloc[alloc_ptr] = 0;
        since_last[alloc_ptr]  = 0;
        if (instr.ins.form == FormIdxUnord || instr.ins.form == FormIdxOrd) begin
          for (int r = 0; r < (1 << instr.ins.idx_emul); r++) begin
            fifo_entry_t entry;
            entry.slot = tag_t'(alloc_ptr);
            entry.vreg = r;
            entry.data = instr.regs[r];
            entry.ready_at = 0;
            fetch_list.push_back(entry);
          end
        end
        alloc_ptr = (alloc_ptr + 1) % Slots;
      end

      // masks arrive after their delay
      for (int s = 0; s < Slots; s++) begin
        since_alloc[s]++;
        since_last[s]++;
        if (slot_obj[s] != null && since_alloc[s] > slot_obj[s].mask_delay &&
            !slot_next[s].killed) begin
          mask_valid[s] <= 1'b1;
        end
      end

      // index prefetch on credits, a fixed latency behind
      if (fetch_list.size() > 0 && fifo.size() < FifoDepth && $urandom_range(99) < fetch_pct) begin
        fifo_entry_t entry;
        entry = fetch_list.pop_front();
        entry.ready_at = cycle + fetch_latency;
        fifo.push_back(entry);
      end
      if (fifo.size() > 0 && fifo[0].ready_at <= cycle + 1) begin
        idx_valid <= 1'b1;
        idx.slot  <= fifo[0].slot;
        idx.vreg  <= reg_idx_t'(fifo[0].vreg);
        idx.data  <= fifo[0].data;
      end else begin
        idx_valid <= 1'b0;
        idx <= '0;
      end

      // a killed slot that offered a beat holds new first beats until it is freed
      hold_next = 1'b0;
      for (int s = 0; s < Slots; s++) begin
        if (slot_obj[s] != null && slot_next[s].killed && slot_obj[s].first_seen) begin
          hold_next = 1'b1;
        end
      end
      if (hold_pct > 0 && $urandom_range(99) < hold_pct) begin
        hold_next = 1'b1;
      end
      first_hold <= hold_next;

      elem_ready <= $urandom_range(99) < ready_pct;
      slot <= slot_next;
    end
  end

  // instruction builders

  function automatic instr_c new_instr(string name, lsu_form_e form, bit store, int nf, int eew,
                                       int evl, longint unsigned base, longint unsigned stride);
    instr_c instr;
    instr = new();
    instr.seq = next_seq++;
    instr.name = $sformatf("%s#%0d", name, instr.seq);
    instr.ins = '0;
    instr.ins.form = form;
    instr.ins.store = store;
    instr.ins.nf = 3'(nf - 1);
    instr.ins.eew = 2'(eew);
    instr.ins.evl = evl_t'(evl);
    instr.ins.base = base;
    instr.ins.stride = stride;
    instr.ins.emul = 2'd3;
    instr.ins.idx_emul = 2'd0;
    instr.mask = '1;
    instr.mask_delay = 1;
    instr.commit_delay = 0;
    instr.free_delay = 2;
    return instr;
  endfunction

  function automatic void set_index(instr_c instr, int idx_eew, int idx_regs_log2,
                                    longint unsigned values[$]);
    int per_reg;
    int width;
    instr.ins.idx_eew = 2'(idx_eew);
    instr.ins.idx_emul = 2'(idx_regs_log2);
    per_reg = 64 >> idx_eew;
    width = 8 << idx_eew;
    for (int r = 0; r < GroupRegs; r++) begin
      instr.regs[r] = '0;
    end
    foreach (values[n]) begin
      vreg_t field;
      field = vreg_t'(values[n]);
      if (width < 64) begin
        field = field & ((vreg_t'(1) << width) - 1);
      end
      instr.regs[n/per_reg] = instr.regs[n/per_reg] | (field << ((n % per_reg) * width));
    end
  endfunction

  task automatic submit(instr_c instr);
    build_expected(instr);
    pending.push_back(instr);
    all_instr.push_back(instr);
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while (pending.size() > 0 || slot_obj[0] != null || slot_obj[1] != null ||
           slot_obj[2] != null || slot_obj[3] != null) begin
      @(posedge clk_i);
      waited++;
      if (waited > TimeoutCycles) begin
        fail("time-out while draining");
        for (int s = 0; s < Slots; s++) begin
          $display("  slot %0d: valid %0d killed %0d stop %0d committed %0d idle %0d mask %0d %s",
                   s, slot[s].valid, slot[s].killed, slot[s].stop, slot[s].committed, agu_idle[s],
                   mask_valid[s], slot_obj[s] == null ? "-" : slot_obj[s].name);
        end
        $display("  pending %0d fifo %0d fetch %0d", pending.size(), fifo.size(),
                 fetch_list.size());
        $display("  setup %0d ptr %0d prep %0d ctx %0d slot %0d done %0d phase %0d window %0d",
                 dut.u_setup.setup_valid_q, dut.u_setup.setup_ptr_q, dut.u_setup.prep_valid_q,
                 dut.ctx_valid_q, dut.ctx_q.slot, dut.gen_done_q, dut.lead_phase_q, dut.a_valid_q);
        $finish;
      end
    end
    repeat (4) @(posedge clk_i);
  endtask

  function automatic longint unsigned rand64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic instr_c random_instr();
    instr_c instr;
    lsu_form_e form;
    int nf;
    int eew;
    int emul_max;
    int emul;
    int vlmax;
    int evl;
    longint unsigned base;
    longint unsigned stride;
    int pick;
    form = lsu_form_e'($urandom_range(3));
    nf = $urandom_range(3) == 0 ? $urandom_range(2, 8) : 1;
    eew = $urandom_range(3);
    emul_max = nf > 4 ? 0 : nf > 2 ? 1 : nf > 1 ? 2 : 3;
    emul = $urandom_range(emul_max);
    vlmax = ((1 << emul) * 64) >> eew;
    evl = $urandom_range(3) == 0 ? $urandom_range(vlmax) : vlmax;
    pick = $urandom_range(9);
    if (pick < 3) begin
      base = {rand64() >> 12, 12'd0} + 64'd4096 - $urandom_range(80);
    end else if (pick < 5) begin
      base = 64'd0 - $urandom_range(700);
    end else begin
      base = rand64();
    end
    pick = $urandom_range(7);
    case (pick)
      0: stride = 0;
      1: stride = longint'(nf << eew);
      2: stride = -longint'(nf << eew);
      3: stride = longint'($urandom_range(200)) - 100;
      4: stride = 64'd4096 - $urandom_range(8);
      default: stride = rand64();
    endcase
    instr = new_instr("random", form, $urandom_range(3) == 0, nf, eew, evl, base, stride);
    instr.ins.emul = 2'(emul);
    instr.ins.fof = form == FormUnit && !instr.ins.store && $urandom_range(3) == 0;
    if ($urandom_range(4) == 0) begin
      instr.ins.vstart = elem_idx_t'($urandom_range(evl + 2 > 511 ? 511 : evl + 2));
    end
    if ($urandom_range(2) == 0) begin
      instr.ins.masked = 1'b1;
      pick = $urandom_range(4);
      for (int i = 0; i < VlenBits; i++) begin
        instr.mask[i] = $urandom_range(3) >= pick;
      end
      instr.mask_delay = $urandom_range(1, 8);
    end
    if (form == FormIdxUnord || form == FormIdxOrd) begin
      int idx_eew;
      int regs;
      int regs_log2;
      longint unsigned values[$];
      idx_eew = $urandom_range(3);
      regs = ((evl << idx_eew) + 63) / 64;
      while (regs > 8) begin
        evl  = evl / 2;
        regs = ((evl << idx_eew) + 63) / 64;
      end
      instr.ins.evl = evl_t'(evl);
      if (instr.ins.vstart > evl + 2) begin
        instr.ins.vstart = '0;
      end
      regs_log2 = regs <= 1 ? 0 : regs <= 2 ? 1 : regs <= 4 ? 2 : 3;
      if (regs_log2 < 3 && $urandom_range(3) == 0) begin
        regs_log2++;
      end
      for (int i = 0; i < ((64 << regs_log2) >> idx_eew); i++) begin
        values.push_back($urandom_range(5) == 0 ? 64'd0 - $urandom_range(64) : rand64());
      end
      set_index(instr, idx_eew, regs_log2, values);
    end
    instr.commit_delay = $urandom_range(3) == 0 ? $urandom_range(30) : $urandom_range(2);
    instr.free_delay   = $urandom_range(1, 6);
    return instr;
  endfunction

  // directed cases

  task automatic directed_leaders();
    instr_c instr;
    // EEW 64 run whose third field straddles into the second page
    instr = new_instr("leader_straddle", FormUnit, 1'b0, 1, 3, 16, 64'h0000_0000_1000_0fec, 0);
    submit(instr);
    // the straddling field masked off, so the next field leads the second page
    instr = new_instr("leader_masked", FormUnit, 1'b0, 1, 3, 16, 64'h0000_0000_1000_0fec, 0);
    instr.ins.masked = 1'b1;
    instr.mask = ~vreg_t'(4);
    instr.mask_delay = 5;
    submit(instr);
    // the first active field straddles and leads both pages
    instr =
        new_instr("leader_first_straddles", FormUnit, 1'b0, 1, 3, 16, 64'h0000_0000_1000_0fec, 0);
    instr.ins.masked = 1'b1;
    instr.mask = ~vreg_t'(3);
    submit(instr);
    // segments, NF 3 EEW 32: field 7 (segment 2, field 1) straddles
    instr = new_instr("leader_seg", FormUnit, 1'b0, 3, 2, 20, 64'h0000_0040_0000_1fe2, 0);
    instr.ins.emul = 2'd0;
    submit(instr);
    // segment 2 masked off, so segment 3 leads the second page
    instr = new_instr("leader_seg_masked", FormUnit, 1'b1, 3, 2, 20, 64'h0000_0040_0000_1fe2, 0);
    instr.ins.emul = 2'd0;
    instr.ins.masked = 1'b1;
    instr.mask = ~vreg_t'(4);
    instr.commit_delay = 12;
    submit(instr);
    // vstart past the page boundary: one page, one leader
    instr = new_instr("leader_vstart", FormUnit, 1'b0, 3, 2, 20, 64'h0000_0040_0000_1fe2, 0);
    instr.ins.emul = 2'd0;
    instr.ins.vstart = 9'd5;
    submit(instr);
    // NF 8 EEW 8: a whole 512-byte run crossing a page
    instr = new_instr("leader_nf8", FormUnit, 1'b0, 8, 3, 8, 64'h7fff_0000_0003_0f10, 0);
    instr.ins.emul = 2'd0;
    submit(instr);
    // whole-register byte load over eight registers, misaligned by 3
    instr = new_instr("leader_whole", FormUnit, 1'b0, 1, 0, 512, 64'h0000_0000_0002_0f03, 0);
    instr.ins.fof = 1'b1;
    submit(instr);
    // an aligned run in one page
    instr = new_instr("leader_one_page", FormUnit, 1'b1, 1, 2, 64, 64'h0000_0000_0002_0100, 0);
    submit(instr);
    drain();
    // first field straddles on an idle unit, unmasked and from vstart 0
    instr = new_instr("leader_idle_straddles", FormUnit, 1'b0, 1, 3, 4, 64'h0000_0000_1000_0ffc, 0);
    submit(instr);
    drain();
  endtask

  task automatic directed_strided();
    instr_c instr;
    // negative stride with vstart resume, NF 2 EEW 16
    instr = new_instr("stride_neg_vstart", FormStrided, 1'b0, 2, 1, 100, 64'h8000_0000_0000_1000,
                      -64'sd6);
    instr.ins.emul = 2'd2;
    instr.ins.vstart = 9'd37;
    submit(instr);
    // a large negative stride and a vstart with three non-zero radix-8 digits
    instr = new_instr("stride_neg_large", FormStrided, 1'b1, 1, 0, 500, 64'h0000_1234_5678_9abc,
                      -64'sd40_003);
    instr.ins.vstart = 9'd459;
    submit(instr);
    // zero stride, NF 4
    instr = new_instr("stride_zero_seg", FormStrided, 1'b0, 4, 1, 64, 64'h0000_0000_0000_3ff9, 0);
    instr.ins.emul = 2'd1;
    instr.ins.vstart = 9'd3;
    submit(instr);
    // NF 7 segments, masked, positive stride
    instr = new_instr("stride_nf7_masked", FormStrided, 1'b0, 7, 2, 16, 64'h0000_0000_0010_0000,
                      64'd100);
    instr.ins.emul = 2'd0;
    instr.ins.masked = 1'b1;
    instr.mask = 512'h5a3c;
    submit(instr);
    drain();
  endtask

  task automatic directed_indexed();
    instr_c instr;
    longint unsigned values[$];
    // 64-bit indices, eight registers, vstart inside the second register
    values.delete();
    for (int i = 0; i < 64; i++) begin
      values.push_back(64'h10_0000 + 64'(i) * 64'h1_0008);
    end
    instr = new_instr("index_64", FormIdxOrd, 1'b0, 1, 3, 64, 64'h0000_7000_0000_0000, 0);
    set_index(instr, 3, 3, values);
    instr.ins.vstart = 9'd11;
    submit(instr);
    // byte indices, NF 3, two index registers of which only the first is used
    values.delete();
    for (int i = 0; i < 128; i++) begin
      values.push_back(64'((i * 37) % 256));
    end
    instr = new_instr("index_8_seg", FormIdxUnord, 1'b1, 3, 1, 40, 64'h0000_0000_0005_0ff0, 0);
    instr.ins.emul = 2'd0;
    set_index(instr, 0, 1, values);
    instr.commit_delay = 5;
    submit(instr);
    // 16-bit indices with a mask
    values.delete();
    for (int i = 0; i < 64; i++) begin
      values.push_back(64'(16'hfff0 - 16'(i * 3)));
    end
    instr = new_instr("index_16_masked", FormIdxUnord, 1'b0, 2, 3, 64, 64'h0000_0000_0000_0000, 0);
    instr.ins.emul = 2'd2;
    instr.ins.masked = 1'b1;
    instr.mask = {8{64'hf0f0_1234_8000_0001}};
    set_index(instr, 1, 1, values);
    submit(instr);
    drain();
  endtask

  task automatic directed_wrap();
    instr_c instr;
    longint unsigned values[$];
    // strided EEW 64 walking into the top: field 4 wraps
    instr = new_instr("wrap_strided", FormStrided, 1'b0, 1, 3, 16, 64'hffff_ffff_ffff_ffdb, 64'd8);
    submit(instr);
    // the same as a store
    instr = new_instr("wrap_strided_store", FormStrided, 1'b1, 1, 3, 16, 64'hffff_ffff_ffff_ffdb,
                      64'd8);
    submit(instr);
    // unit-stride: the second leader wraps
    instr = new_instr("wrap_unit", FormUnit, 1'b0, 1, 2, 8, 64'hffff_ffff_ffff_fffa, 0);
    instr.ins.emul = 2'd0;
    submit(instr);
    // unit-stride: the first field wraps, so nothing is sent
    instr = new_instr("wrap_unit_first", FormUnit, 1'b1, 1, 2, 8, 64'hffff_ffff_ffff_fffe, 0);
    instr.ins.emul = 2'd0;
    submit(instr);
    // the wrapping field masked off: the run continues at address 0
    instr = new_instr("wrap_masked_off", FormUnit, 1'b0, 1, 2, 8, 64'hffff_ffff_ffff_fffa, 0);
    instr.ins.emul = 2'd0;
    instr.ins.masked = 1'b1;
    instr.mask = ~vreg_t'(2);
    submit(instr);
    // indexed: segment 5 wraps in its second field
    values.delete();
    for (int i = 0; i < 8; i++) begin
      values.push_back(i == 5 ? 64'hffff_ffff_ffff_fff4 : 64'(i) * 64'h100);
    end
    instr = new_instr("wrap_indexed", FormIdxOrd, 1'b0, 2, 3, 8, 64'd0, 0);
    instr.ins.emul = 2'd0;
    set_index(instr, 3, 0, values);
    submit(instr);
    drain();
  endtask

  task automatic directed_empty();
    instr_c instr;
    longint unsigned no_values[$];
    instr = new_instr("empty_evl0", FormStrided, 1'b0, 1, 0, 0, 64'h1000, 64'd1);
    submit(instr);
    instr = new_instr("empty_vstart", FormUnit, 1'b1, 2, 0, 10, 64'h1000, 0);
    instr.ins.vstart = 9'd10;
    instr.commit_delay = 20;
    submit(instr);
    instr = new_instr("empty_masked", FormIdxOrd, 1'b0, 1, 0, 64, 64'h1000, 0);
    instr.ins.masked = 1'b1;
    instr.mask = '0;
    set_index(instr, 0, 1, no_values);
    submit(instr);
    drain();
  endtask

  task automatic directed_kill();
    instr_c held;
    instr_c younger;
    instr_c store;
    int waited;
    ready_pct = 0;
    held = new_instr("kill_held", FormStrided, 1'b0, 1, 0, 64, 64'h0000_0000_0001_0000, 64'd3);
    held.commit_delay = 1000;
    submit(held);
    younger = new_instr("kill_younger", FormStrided, 1'b0, 1, 0, 64, 64'h2000, 64'd1);
    younger.commit_delay = 1000;
    submit(younger);
    store = new_instr("kill_store", FormStrided, 1'b1, 1, 0, 8, 64'h3000, 64'd1);
    store.commit_delay = 1000;
    submit(store);
    waited = 0;
    while (!(elem_valid && slot_obj[elem.tag] == held)) begin
      @(posedge clk_i);
      waited++;
      if (waited > 100) begin
        fail("kill test: no beat offered");
        break;
      end
    end
    repeat (3) @(posedge clk_i);
    for (int s = 0; s < Slots; s++) begin
      if (slot_obj[s] == held) begin
        kill_req_slot = s;
      end
    end
    kill_req = 1'b1;
    repeat (5) @(posedge clk_i);
    ready_pct = 100;
    drain();
    if (held.beats != 2 || held.got_k.size() != 8 || !held.last_empty) begin
      fail(
          $sformatf(
          "kill test: held instruction sent %0d beats and %0d fields", held.beats, held.got_k.size()
          ));
    end
    if (younger.beats != 0 || store.beats != 0) begin
      fail("kill test: a younger killed instruction sent a beat");
    end
  endtask

  // full-rate runs: one beat a cycle and a short gap between instructions
  task automatic directed_rate();
    instr_c instr[$];
    longint unsigned values[$];
    ready_pct = 100;
    fetch_pct = 100;
    for (int n = 0; n < 3; n++) begin
      instr.push_back(new_instr(
                      "rate_strided", FormStrided, 1'b0, 1, 0, 64, 64'h4000 * (n + 1), 64'd64));
      submit(instr[$]);
    end
    values.delete();
    for (int i = 0; i < 64; i++) begin
      values.push_back(64'(i) * 64'd8);
    end
    instr.push_back(new_instr("rate_indexed", FormIdxUnord, 1'b0, 1, 3, 64, 64'h9000, 0));
    set_index(instr[$], 3, 3, values);
    submit(instr[$]);
    drain();
    foreach (instr[n]) begin
      if (instr[n].last_cycle - instr[n].first_cycle + 1 > (n < 3 ? 8 : 11)) begin
        fail($sformatf(
             "%s: %0d cycles for 64 fields",
             instr[n].name,
             instr[n].last_cycle - instr[n].first_cycle + 1
             ));
      end
      if (n > 0 && n < 3 && instr[n].first_cycle - instr[n-1].last_cycle > 2) begin
        fail($sformatf(
             "%s: first beat %0d cycles after the previous last beat",
             instr[n].name,
             instr[n].first_cycle - instr[n-1].last_cycle
             ));
      end
    end
    // Latency of an idle unit from the allocation pulse to the first beat offered. The
    // indexed case has its first index register at the head of the queue by the pulse,
    // and the masked case counts from the cycle its mask arrives.
    begin
      instr_c unit;
      instr_c strided;
      instr_c indexed;
      instr_c vstart;
      instr_c masked;
      int unit_cycles;
      int strided_cycles;
      int indexed_cycles;
      int vstart_cycles;
      int masked_cycles;
      unit = new_instr("latency_unit", FormUnit, 1'b0, 1, 3, 8, 64'h5ff8, 0);
      submit(unit);
      drain();
      strided = new_instr("latency_strided", FormStrided, 1'b0, 1, 3, 8, 64'h5000, 64'd24);
      submit(strided);
      drain();
      values.delete();
      for (int i = 0; i < 8; i++) begin
        values.push_back(64'(i) * 64'd40);
      end
      indexed = new_instr("latency_indexed", FormIdxOrd, 1'b0, 1, 3, 8, 64'h6000, 0);
      set_index(indexed, 3, 0, values);
      fetch_latency = 1;
      submit(indexed);
      drain();
      fetch_latency = FetchLatency;
      vstart = new_instr("latency_vstart", FormStrided, 1'b0, 1, 3, 8, 64'h5000, 64'd24);
      vstart.ins.vstart = 3;
      // an unmasked instruction does not wait for the mask fetch
      vstart.mask_delay = 20;
      submit(vstart);
      drain();
      masked = new_instr("latency_masked", FormUnit, 1'b0, 1, 3, 8, 64'h5000, 0);
      masked.ins.masked = 1'b1;
      masked.mask = 512'hf6;
      submit(masked);
      drain();
      unit_cycles = unit.first_cycle - unit.alloc_cycle - 1;
      strided_cycles = strided.first_cycle - strided.alloc_cycle - 1;
      indexed_cycles = indexed.first_cycle - indexed.alloc_cycle - 1;
      vstart_cycles = vstart.first_cycle - vstart.alloc_cycle - 1;
      masked_cycles = masked.first_cycle - masked.alloc_cycle - 1 - masked.mask_delay;
      $display("latency: unit-stride %0d, strided %0d, indexed %0d, vstart %0d, masked %0d",
               unit_cycles, strided_cycles, indexed_cycles, vstart_cycles, masked_cycles);
      if (unit_cycles > IdleLatency || strided_cycles > IdleLatency ||
          indexed_cycles > IdleLatency) begin
        fail($sformatf("first beat later than %0d cycles after allocation", IdleLatency));
      end
      if (vstart_cycles > SetupLatency || masked_cycles > SetupLatency) begin
        fail($sformatf("first beat through setup later than %0d cycles", SetupLatency));
      end
    end
    $display("rate: strided %0d cycles, indexed %0d cycles for 64 fields, gap %0d",
             instr[0].last_cycle - instr[0].first_cycle + 1,
             instr[3].last_cycle - instr[3].first_cycle + 1,
             instr[1].first_cycle - instr[0].last_cycle);
  endtask

  task automatic random_run(int count);
    int waited;
    for (int n = 0; n < count; n++) begin
      submit(random_instr());
      waited = 0;
      while (pending.size() > 4) begin
        @(posedge clk_i);
        waited++;
        if (waited > TimeoutCycles) begin
          fail("time-out while submitting");
          $finish;
        end
      end
    end
    drain();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    trace = $test$plusargs("trace");
    cycle = 0;
    errors = 0;
    next_seq = 0;
    last_seq = 0;
    ready_pct = 70;
    hold_pct = 0;
    kill_pct = 0;
    stop_pct = 0;
    fetch_pct = 80;
    fetch_latency = FetchLatency;
    kill_req = 1'b0;
    rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    #1;
    if (elem_valid || idx_pop || beat_first || agu_fault_valid || agu_idle != '1) begin
      fail("outputs in reset");
    end
    rst_ni = 1'b1;

    directed_leaders();
    directed_strided();
    directed_indexed();
    directed_wrap();
    directed_empty();
    directed_kill();
    directed_rate();

    if (!$value$plusargs("ready=%d", ready_pct)) begin
      ready_pct = 60;
    end
    if (!$value$plusargs("fetch=%d", fetch_pct)) begin
      fetch_pct = 80;
    end
    hold_pct = 5;
    random_run(300);
    kill_pct = 20;
    stop_pct = 10;
    random_run(300);

    foreach (all_instr[n]) begin
      if (!all_instr[n].killed && !all_instr[n].closed) begin
        fail($sformatf("%s: never finished", all_instr[n].name));
      end
    end
    begin
      int killed;
      int stopped;
      int wrapped;
      int two_leaders;
      int empty;
      killed = 0;
      stopped = 0;
      wrapped = 0;
      two_leaders = 0;
      empty = 0;
      foreach (all_instr[n]) begin
        killed += all_instr[n].killed;
        stopped += all_instr[n].stopped && !all_instr[n].killed;
        wrapped += all_instr[n].got_fault;
        two_leaders += all_instr[n].ins.form == FormUnit && all_instr[n].got_k.size() == 2;
        empty += all_instr[n].exp_k.size() == 0 && !all_instr[n].exp_fault;
      end
      $display("killed %0d, stopped %0d, wrap faults %0d, two leaders %0d, no active field %0d",
               killed, stopped, wrapped, two_leaders, empty);
    end
    if (errors == 0) begin
      $display("PASS tb_lsu_agu seed %0d: %0d instructions", seed, all_instr.size());
    end else begin
      $display("FAIL tb_lsu_agu seed %0d: %0d errors", seed, errors);
    end
    $finish;
  end

endmodule
