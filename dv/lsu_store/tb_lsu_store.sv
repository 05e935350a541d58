module tb_lsu_store;
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;

  localparam int unsigned Rows = GroupRegs;
  localparam int unsigned Timeout = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  lsu_slot_t    [LsuSlots-1:0] slot;
  lsu_instr_t   [LsuSlots-1:0] instr;
  rows_t        [LsuSlots-1:0] sd_rows;
  logic                        err_valid;
  tag_t                        err_slot;
  elem_idx_t                   err_k;
  logic                        deny_valid;
  tag_t                        deny_slot;
  elem_idx_t                   deny_k;
  logic                        check_valid;
  tag_t                        check_slot;
  elem_idx_t                   check_k;
  logic                        pmp_deny;
  logic                        req_valid;
  lsu_req_t                    req;
  logic                        req_ready;
  logic                        req_direct;
  logic         [NumBanks-1:0] rd_en;
  tag_t         [NumBanks-1:0] rd_slot;
  vreg_t        [NumBanks-1:0] rd_data;
  logic                        mem_valid;
  lsu_mem_req_t                mem_req;
  logic                        mem_ready;
  tag_mask_t                   st_busy;
  logic                        drop_valid;
  lid_t                        drop_lid;

  cvt_lsu_store u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .slot_i          (slot),
      .slot_instr_i    (instr),
      .sd_rows_i       (sd_rows),
      .rsp_err_valid_i (err_valid),
      .rsp_err_slot_i  (err_slot),
      .rsp_err_k_i     (err_k),
      .deny_valid_i    (deny_valid),
      .deny_slot_i     (deny_slot),
      .deny_k_i        (deny_k),
      .check_valid_i   (check_valid),
      .check_slot_i    (check_slot),
      .check_k_i       (check_k),
      .check_drop_i    (1'b0),
      .check_trim_i    (1'b0),
      .pmp_deny_i      (pmp_deny),
      .req_valid_i     (req_valid),
      .req_i           (req),
      .req_ready_o     (req_ready),
      .req_direct_o    (req_direct),
      .buf_rd_en_o     (rd_en),
      .buf_rd_slot_o   (rd_slot),
      .buf_rd_data_i   (rd_data),
      .mem_req_valid_o (mem_valid),
      .mem_req_o       (mem_req),
      .mem_req_ready_i (mem_ready),
      .st_busy_o       (st_busy),
      .lid_drop_valid_o(drop_valid),
      .lid_drop_o      (drop_lid)
  );

  // data buffer: fixed contents, a row not yet written reads as noise
  logic [7:0] buffer[LsuSlots][Rows][LineBytes];

  always_ff @(posedge clk) begin
    for (int r = 0; r < NumBanks; r++) begin
      for (int j = 0; j < LineBytes; j++) begin
        if (rd_en[r] && sd_rows[rd_slot[r]][r]) begin
          rd_data[r][j*8+:8] <= buffer[rd_slot[r]][r][j];
        end else begin
          rd_data[r][j*8+:8] <= 8'($urandom);
        end
      end
    end
  end

  // expected memory requests, in order
  typedef struct {
    lsu_mem_req_t req;
    tag_t         slot;
    int           first_k;
    int           last_k;
    int           last_off;
    logic         offered;
    logic         trimmed;
  } expect_t;

  lsu_req_t drive_q              [       $];
  expect_t  expect_q             [       $];
  int       errors = 0;
  string    test_name = "reset";
  int       cycle = 0;
  int       sent = 0;
  int       dropped = 0;
  int       ready_percent = 100;
  int       gap_percent = 0;
  int       first_mem_cycle = -1;
  int       last_mem_cycle = -1;
  int       first_req_cycle = -1;
  int       cut = 0;
  int       trimmed = 0;
  line_be_t store_be_sent = '0;
  int       loads_sent           [LsuSlots];
  int       sent_k               [LsuSlots] [$];

  // lowest response error or PMP deny of each slot, seen from the cycle after it is found
  logic     fault_seen           [LsuSlots];
  int       fault_seen_k         [LsuSlots];

  function automatic logic above_fault(tag_t s, int first_k);
    return fault_seen[s] && first_k >= fault_seen_k[s];
  endfunction

  function automatic int eew_bytes(tag_t s);
    return 1 << instr[s].eew;
  endfunction

  // source byte of field f of segment i, byte b of the field
  function automatic logic [7:0] field_byte(tag_t s, int i, int f, int b);
    int row;
    int at;
    row = f * (1 << instr[s].emul) + (i * eew_bytes(s)) / LineBytes;
    at  = (i * eew_bytes(s)) % LineBytes + b;
    return buffer[s][row][at];
  endfunction

  function automatic int field_row(tag_t s, int i, int f);
    return f * (1 << instr[s].emul) + (i * eew_bytes(s)) / LineBytes;
  endfunction

  // expected data, from the line's bytes back to the group
  function automatic line_data_t expected_data(lsu_req_t r);
    line_data_t data;
    int         eew;
    int         nf;
    data = '0;
    eew  = eew_bytes(r.slot);
    nf   = int'(instr[r.slot].nf) + 1;
    if (!r.store) begin
      return '0;
    end
    case (r.kind)
      ReqLine: begin
        for (int j = 0; j < LineBytes; j++) begin
          int g;
          g = int'(r.grp_off) + j;
          if (r.be[j]) begin
            data[j*8+:8] = buffer[r.slot][g/LineBytes][g%LineBytes];
          end
        end
      end
      ReqSeg: begin
        for (int j = 0; j < LineBytes; j++) begin
          int g;
          int k;
          g = int'(r.grp_off) + j;
          if (r.be[j]) begin
            k = g / eew;
            data[j*8+:8] = field_byte(r.slot, k / nf, k % nf, g % eew);
          end
        end
      end
      default: begin
        for (int p = 0; p < MaxParts; p++) begin
          if (r.part[p].valid) begin
            for (int b = 0; b < eew - int'(r.part[p].skip); b++) begin
              int j;
              j = int'(r.part[p].off) + b;
              if (j < LineBytes && r.be[j]) begin
                data[j*8+:8] = field_byte(r.slot, int'(r.part[p].seg), int'(r.part[p].field),
                                          int'(r.part[p].skip) + b);
              end
            end
          end
        end
      end
    endcase
    return data;
  endfunction

  task automatic push(lsu_req_t r);
    expect_t e;
    r.line = line_t'($urandom) ^ line_t'(expect_q.size());
    r.first_k = '0;
    if (r.kind == ReqElem) begin
      r.first_k = r.part[0].seg * (elem_idx_t'(instr[r.slot].nf) + 1'b1) + r.part[0].field;
    end else begin
      for (int j = LineBytes - 1; j >= 0; j--) begin
        if (r.be[j]) begin
          r.first_k = elem_idx_t'((int'(r.grp_off) + j) / eew_bytes(r.slot));
        end
      end
    end
    e.req.store = r.store;
    e.req.line = r.line;
    e.req.be = r.be;
    e.req.data = expected_data(r);
    e.req.lid = r.lid;
    e.slot = r.slot;
    e.first_k = int'(r.first_k);
    e.last_k = e.first_k;
    e.last_off = 0;
    e.offered = 1'b0;
    e.trimmed = 1'b0;
    if (r.kind == ReqElem) begin
      for (int p = 0; p < MaxParts; p++) begin
        if (r.part[p].valid) begin
          e.last_k   = int'(r.part[p].seg) * (int'(instr[r.slot].nf) + 1) + int'(r.part[p].field);
          e.last_off = int'(r.part[p].off);
        end
      end
    end else begin
      for (int j = 0; j < LineBytes; j++) begin
        if (r.be[j]) begin
          e.last_k   = (int'(r.grp_off) + j) / eew_bytes(r.slot);
          e.last_off = e.last_k * eew_bytes(r.slot) - int'(r.grp_off);
        end
      end
      if (e.last_off < 0) begin
        e.last_off = 0;
      end
    end
    drive_q.push_back(r);
    expect_q.push_back(e);
  endtask

  // a plain unit-stride line at group offset grp_off
  task automatic push_line(tag_t s, logic store, int grp_off, int mask_percent);
    lsu_req_t r;
    int       total;
    r = '0;
    r.slot = s;
    r.store = store;
    r.kind = ReqLine;
    r.grp_off = grp_off_t'(grp_off);
    r.lid = lid_t'($urandom);
    total = int'(instr[s].nf + 1) * LineBytes * (1 << instr[s].emul);
    for (int j = 0; j < LineBytes; j++) begin
      int g;
      g = grp_off + j;
      if (g >= 0 && g < total && ($urandom_range(99) >= mask_percent)) begin
        r.be[j] = 1'b1;
      end
      if (g >= 0 && g < total) begin
        r.rows[g/LineBytes] = 1'b1;
      end
    end
    push(r);
  endtask

  // a segment line; masked fields are left out of the byte enables
  task automatic push_seg(tag_t s, logic store, int grp_off, int mask_percent);
    lsu_req_t r;
    int       eew;
    int       nf;
    int       total;
    int       first;
    int       k;
    r = '0;
    eew = eew_bytes(s);
    nf = int'(instr[s].nf) + 1;
    total = nf * (LineBytes << instr[s].emul);
    r.slot = s;
    r.store = store;
    r.kind = ReqSeg;
    r.grp_off = grp_off_t'(grp_off);
    r.lid = lid_t'($urandom);
    first = grp_off < 0 ? 0 : grp_off;
    k = first / eew;
    r.part[0].valid = 1'b1;
    r.part[0].off = LineOffW'(first - grp_off);
    r.part[0].skip = 3'(first % eew);
    r.part[0].seg = elem_idx_t'(k / nf);
    r.part[0].field = 3'(k % nf);
    r.part[0].k = elem_idx_t'(k);
    for (int f = k; f * eew < grp_off + LineBytes && f * eew < total; f++) begin
      logic on;
      on = $urandom_range(99) >= mask_percent;
      for (int b = 0; b < eew; b++) begin
        int j;
        j = f * eew + b - grp_off;
        if (j >= 0 && j < LineBytes) begin
          r.be[j] = on;
          r.rows[field_row(s, f/nf, f%nf)] = 1'b1;
        end
      end
    end
    push(r);
  endtask

  // element parts; each entry is segment, field, line offset and skip
  task automatic push_elem(tag_t s, logic store, int count, int seg[8], int field[8], int off[8],
                           int skip[8]);
    lsu_req_t r;
    int       eew;
    r = '0;
    eew = eew_bytes(s);
    r.slot = s;
    r.store = store;
    r.kind = ReqElem;
    r.lid = lid_t'($urandom);
    for (int p = 0; p < count; p++) begin
      r.part[p].valid = 1'b1;
      r.part[p].seg = elem_idx_t'(seg[p]);
      r.part[p].field = 3'(field[p]);
      r.part[p].k = elem_idx_t'(seg[p] * (int'(instr[s].nf) + 1) + field[p]);
      r.part[p].off = LineOffW'(off[p]);
      r.part[p].skip = 3'(skip[p]);
      r.rows[field_row(s, seg[p], field[p])] = 1'b1;
      for (int b = 0; b < eew - skip[p] && off[p] + b < LineBytes; b++) begin
        r.be[off[p]+b] = 1'b1;
      end
    end
    push(r);
  endtask

  task automatic push_random_elem(tag_t s, logic store, logic shared);
    int seg[8];
    int field[8];
    int off[8];
    int skip[8];
    int count;
    int eew;
    int segs;
    eew   = eew_bytes(s);
    segs  = (LineBytes << instr[s].emul) / eew;
    count = $urandom_range(8, 1);
    for (int p = 0; p < count; p++) begin
      seg[p]   = $urandom_range(segs - 1);
      field[p] = $urandom_range(int'(instr[s].nf));
      skip[p]  = 0;
      off[p]   = $urandom_range(LineBytes - 1);
      if ($urandom_range(5) == 0) begin
        skip[p] = $urandom_range(eew - 1);
        off[p]  = 0;
      end
      if (shared && p > 0 && $urandom_range(1) == 0) begin
        off[p] = off[p-1] + $urandom_range(eew - 1);
        off[p] = off[p] % LineBytes;
      end
    end
    push_elem(s, store, count, seg, field, off, skip);
  endtask

  // request driver
  logic req_fire;
  logic mem_fire;
  logic req_fire_q = 1'b0;

  always @(posedge clk) begin
    req_fire_q <= req_fire;
  end

  assign req_fire = req_valid && req_ready;
  assign mem_fire = mem_valid && mem_ready;

  // The driver stands for the second issue stage. A load offered at the memory port stays
  // there until taken. Any other request of a killed slot, or at or above a response error
  // of its slot, is withdrawn, and such requests are never offered, so their expectations
  // go.
  logic held_direct_q = 1'b0;

  always @(posedge clk) begin
    held_direct_q <= req_valid && !req_ready && req_direct;
  end

  function automatic logic gone(lsu_req_t r);
    return slot[r.slot].killed || above_fault(r.slot, int'(r.first_k));
  endfunction

  task automatic forget(int at);
    expect_q.delete(at);
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      logic free;
      free = !req_valid || req_fire_q;
      if (req_valid && req_fire_q) begin
        req_valid <= 1'b0;
      end
      if (req_valid && !req_fire_q && !held_direct_q && gone(req)) begin
        forget(expect_q.size() - drive_q.size() - 1);
        req_valid <= 1'b0;
        free = 1'b1;
      end
      while (free && drive_q.size() != 0 && gone(
          drive_q[0]
      )) begin
        forget(expect_q.size() - drive_q.size());
        void'(drive_q.pop_front());
      end
      if (free && drive_q.size() != 0 && ($urandom_range(99) >= gap_percent)) begin
        req <= drive_q.pop_front();
        req_valid <= 1'b1;
      end
      mem_ready <= $urandom_range(99) < ready_percent;
    end
  end


  // monitor and scoreboard
  logic         mem_held_q = 1'b0;
  logic         check_q = 1'b0;
  tag_t         check_slot_q;
  elem_idx_t    check_k_q;
  lsu_mem_req_t mem_last_q;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (req_fire && first_req_cycle < 0) begin
        first_req_cycle = cycle;
      end
      if (mem_held_q && (!mem_valid || mem_req != mem_last_q)) begin
        $error("memory request changed before it was taken");
        errors++;
      end
      if (mem_valid && !mem_held_q && slot[expect_head_slot()].killed) begin
        $error("new memory request of a killed slot");
        errors++;
      end
      if (mem_valid && !mem_held_q && expect_q.size() != 0 && above_fault(
              expect_q[0].slot, expect_q[0].first_k
          )) begin
        $error("%s: new memory request at field %0d of slot %0d after a fault at %0d", test_name,
               expect_q[0].first_k, expect_q[0].slot, fault_seen_k[expect_q[0].slot]);
        errors++;
      end
      // a deny answered now cuts the head that is first offered now
      if (mem_valid && !mem_held_q && pmp_deny && check_q && expect_q.size() != 0 &&
          expect_q[0].slot == check_slot_q) begin
        if (expect_q[0].first_k >= int'(check_k_q)) begin
          $error("%s: memory request at field %0d of slot %0d first offered with a deny at %0d",
                 test_name, expect_q[0].first_k, check_slot_q, check_k_q);
          errors++;
        end else if (expect_q[0].last_k >= int'(check_k_q)) begin
          for (int j = expect_q[0].last_off; j < LineBytes; j++) begin
            expect_q[0].req.be[j] = 1'b0;
            expect_q[0].req.data[j*8+:8] = '0;
          end
          expect_q[0].trimmed = 1'b1;
          trimmed++;
        end
      end
      check_q <= check_valid;
      check_slot_q <= check_slot;
      check_k_q <= check_k;
      if (mem_valid && expect_q.size() != 0) begin
        expect_q[0].offered = 1'b1;
      end
      if (mem_fire) begin
        if (expect_q.size() == 0) begin
          $error("unexpected memory request");
          errors++;
        end else begin
          expect_t e;
          lsu_mem_req_t got;
          e   = expect_q.pop_front();
          got = mem_req;
          // the data of a trimmed store is checked on its enabled bytes
          if (e.trimmed) begin
            for (int j = 0; j < LineBytes; j++) begin
              if (!e.req.be[j]) begin
                got.data[j*8+:8] = e.req.data[j*8+:8];
              end
            end
          end
          if (got !== e.req) begin
            $error("%s: memory request %0d mismatch: got store %0b line %h be %h lid %0d",
                   test_name, sent, mem_req.store, mem_req.line, mem_req.be, mem_req.lid);
            for (int j = 0; j < LineBytes; j++) begin
              if (mem_req.data[j*8+:8] !== e.req.data[j*8+:8] || mem_req.be[j] !== e.req.be[j])
              begin
                $display("  byte %0d: got %h be %0b, expected %h be %0b", j, mem_req.data[j*8+:8],
                         mem_req.be[j], e.req.data[j*8+:8], e.req.be[j]);
              end
            end
            errors++;
          end
          sent++;
          if (e.req.store) begin
            store_be_sent = mem_req.be;
          end
          if (!e.req.store) begin
            loads_sent[e.slot]++;
            sent_k[e.slot].push_back(e.first_k);
          end
          if (first_mem_cycle < 0) begin
            first_mem_cycle = cycle;
          end
          last_mem_cycle = cycle;
        end
      end
      if (drop_valid) begin
        expect_t e;
        e = expect_q.pop_front();
        if (e.req.store || !(slot[e.slot].killed || above_fault(
                e.slot, e.first_k
            )) || drop_lid !== e.req.lid) begin
          $error("wrong load dropped: lid %0d", drop_lid);
          errors++;
        end
        if (!slot[e.slot].killed) begin
          cut++;
        end
        dropped++;
      end
      if (drop_valid && mem_fire) begin
        $error("drop and request in one cycle");
        errors++;
      end
      mem_held_q <= mem_valid && !mem_ready;
      mem_last_q <= mem_req;
      if (err_valid) begin
        fault_found(err_slot, int'(err_k));
      end
      if (deny_valid) begin
        fault_found(deny_slot, int'(deny_k));
      end
    end
  end

  // A fault found in this cycle drops or trims the requests that the path holds and has not
  // offered: a dropped store leaves no trace, and a dropped load is reported.
  task automatic fault_found(tag_t s, int k);
    int held;
    held = expect_q.size() - drive_q.size() - ((req_valid && !req_fire) ? 1 : 0);
    for (int n = held - 1; n >= 0; n--) begin
      if (expect_q[n].slot == s && !expect_q[n].offered) begin
        if (expect_q[n].first_k >= k) begin
          if (expect_q[n].req.store) begin
            expect_q.delete(n);
            cut++;
          end
        end else if (expect_q[n].last_k >= k) begin
          for (int j = expect_q[n].last_off; j < LineBytes; j++) begin
            expect_q[n].req.be[j] = 1'b0;
            expect_q[n].req.data[j*8+:8] = '0;
          end
          expect_q[n].trimmed = 1'b1;
          trimmed++;
        end
      end
    end
    if (!fault_seen[s] || k < fault_seen_k[s]) begin
      fault_seen[s]   = 1'b1;
      fault_seen_k[s] = k;
    end
  endtask

  function automatic tag_t expect_head_slot();
    return expect_q.size() != 0 ? expect_q[0].slot : '0;
  endfunction

  task automatic drain(string name);
    int wait_cycles;
    wait_cycles = 0;
    test_name   = name;
    while ((expect_q.size() != 0 || drive_q.size() != 0 || req_valid) && wait_cycles < Timeout)
    begin
      @(posedge clk);
      wait_cycles++;
    end
    if (wait_cycles >= Timeout) begin
      $error("%s: timed out with %0d requests expected", name, expect_q.size());
      errors++;
      expect_q.delete();
      drive_q.delete();
    end
    repeat (4) @(posedge clk);
    if (st_busy != '0) begin
      $error("%s: store path busy after the last request", name);
      errors++;
    end
  endtask

  task automatic set_instr(tag_t s, logic store, int nf, int eew, int emul);
    instr[s] = '0;
    instr[s].form = FormUnit;
    instr[s].store = store;
    instr[s].nf = 3'(nf - 1);
    instr[s].eew = 2'(eew);
    instr[s].emul = 2'(emul);
    slot[s] = '0;
    slot[s].valid = 1'b1;
    slot[s].committed = 1'b1;
    sd_rows[s] = '1;
    fault_seen[s] = 1'b0;
    loads_sent[s] = 0;
    sent_k[s].delete();
  endtask

  task automatic measure_start();
    first_mem_cycle = -1;
    last_mem_cycle = -1;
    first_req_cycle = -1;
    sent = 0;
  endtask

  // segment lines of one slot over a whole run, no gaps and the memory always ready
  task automatic segment_rate(int nf, int eew);
    int  fields;
    int  lines;
    int  span;
    real rate;
    set_instr(2, 1'b1, nf, eew, 3 - $clog2(nf));
    fields = nf * ((LineBytes << instr[2].emul) >> eew);
    lines  = (fields << eew) / LineBytes;
    measure_start();
    for (int run = 0; run < 8192 / fields; run++) begin
      for (int l = 0; l < lines; l++) begin
        push_seg(2, 1'b1, l * LineBytes, 0);
      end
    end
    fields = fields * (8192 / fields);
    drain($sformatf("segment rate NF %0d EEW %0d", nf, 8 << eew));
    span = last_mem_cycle - first_req_cycle + 1;
    rate = real'(fields) / real'(span);
    $display("segment NF %0d EEW %0d: %0d fields in %0d cycles, %.2f a cycle", nf, 8 << eew,
             fields, span, rate);
    if (rate < 7.0) begin
      $error("segment pack below seven fields a cycle");
      errors++;
    end
  endtask

  // a run that hangs fails
  initial begin
    repeat (200000) @(posedge clk);
    $error("FAIL tb_lsu_store: no end after 200000 cycles");
    $finish;
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    req_valid = 1'b0;
    req = '0;
    err_valid = 1'b0;
    err_slot = '0;
    err_k = '0;
    deny_valid = 1'b0;
    deny_slot = '0;
    deny_k = '0;
    check_valid = 1'b0;
    check_slot = '0;
    check_k = '0;
    pmp_deny = 1'b0;
    for (int s = 0; s < LsuSlots; s++) begin
      fault_seen[s] = 1'b0;
      loads_sent[s] = 0;
    end
    mem_ready = 1'b0;
    slot = '0;
    instr = '0;
    sd_rows = '0;
    for (int s = 0; s < LsuSlots; s++) begin
      for (int r = 0; r < Rows; r++) begin
        for (int j = 0; j < LineBytes; j++) begin
          buffer[s][r][j] = 8'($urandom);
        end
      end
    end

    // outputs quiet in reset
    repeat (3) @(posedge clk);
    if (mem_valid || req_ready || drop_valid || rd_en != '0) begin
      $error("valid or ready output high in reset");
      errors++;
    end
    @(negedge clk);
    rst_n = 1'b1;

    // latency of one plain store line on an idle unit
    set_instr(0, 1'b1, 1, 0, 3);
    measure_start();
    push_line(0, 1'b1, 64, 0);
    drain("latency");
    $display("store line latency: %0d cycles from request to memory",
             last_mem_cycle - first_req_cycle);
    if (last_mem_cycle - first_req_cycle > 3) begin
      $error("store line latency above three cycles");
      errors++;
    end

    // misaligned line rotate, first line before the group and a partly enabled last line
    measure_start();
    for (int l = -1; l < 8; l++) begin
      push_line(0, 1'b1, l * LineBytes + 3, 0);
    end
    push_line(0, 1'b1, -3, 0);
    for (int n = 0; n < 40; n++) begin
      push_line(0, 1'b1, int'($urandom_range(511 + 63)) - 63, 30);
    end
    drain("line rotate");

    // plain line rate: one request a cycle
    measure_start();
    for (int l = 0; l < 64; l++) begin
      push_line(0, 1'b1, (l % 8) * LineBytes + 3, 0);
    end
    drain("line rate");
    $display("line rate: %0d requests in %0d cycles", sent, last_mem_cycle - first_mem_cycle + 1);
    if (last_mem_cycle - first_mem_cycle + 1 > sent + 1) begin
      $error("plain lines slower than one a cycle");
      errors++;
    end

    // segment pack at NF 3 and NF 8, every element width, aligned and misaligned runs
    for (int eew = 0; eew < 4; eew++) begin
      set_instr(1, 1'b1, 3, eew, 1);
      for (int l = 0; l < 6; l++) begin
        push_seg(1, 1'b1, l * LineBytes - ((eew == 0) ? 0 : 2), 0);
      end
      for (int n = 0; n < 20; n++) begin
        push_seg(1, 1'b1, int'($urandom_range(6 * LineBytes)) - 32, 25);
      end
      drain($sformatf("segment NF 3 EEW %0d", 8 << eew));
      set_instr(1, 1'b1, 8, eew, 0);
      for (int l = 0; l < 8; l++) begin
        push_seg(1, 1'b1, l * LineBytes, 0);
      end
      for (int n = 0; n < 20; n++) begin
        push_seg(1, 1'b1, int'($urandom_range(8 * LineBytes)) - 8, 25);
      end
      drain($sformatf("segment NF 8 EEW %0d", 8 << eew));
    end
    for (int nf = 2; nf <= 8; nf++) begin
      for (int eew = 0; eew < 4; eew++) begin
        for (int emul = 0; (nf << emul) <= 8; emul++) begin
          set_instr(3, 1'b1, nf, eew, emul);
          for (int n = 0; n < 6; n++) begin
            push_seg(3, 1'b1, int'($urandom_range(nf * (LineBytes << emul))) - 8, 20);
          end
          drain($sformatf("segment NF %0d EEW %0d EMUL %0d", nf, 8 << eew, 1 << emul));
        end
      end
    end

    // segment rate at the targets
    segment_rate(2, 0);
    segment_rate(3, 0);
    segment_rate(4, 0);
    segment_rate(8, 0);
    segment_rate(2, 2);
    segment_rate(3, 2);
    segment_rate(4, 2);
    segment_rate(8, 2);

    // coalesced element stores with shared bytes, then random element parts
    for (int eew = 0; eew < 4; eew++) begin
      int seg  [8];
      int field[8];
      int off  [8];
      int skip [8];
      set_instr(2, 1'b1, 2, eew, 1);
      for (int p = 0; p < 8; p++) begin
        seg[p]   = p * 3;
        field[p] = p % 2;
        off[p]   = 8;
        skip[p]  = 0;
      end
      push_elem(2, 1'b1, 8, seg, field, off, skip);
      for (int p = 0; p < 8; p++) begin
        off[p] = 60 - p;
      end
      push_elem(2, 1'b1, 8, seg, field, off, skip);
      for (int n = 0; n < 60; n++) begin
        push_random_elem(2, 1'b1, 1'b1);
      end
      drain($sformatf("element EEW %0d", 8 << eew));
    end

    // element rate: one request a cycle
    measure_start();
    for (int n = 0; n < 64; n++) begin
      push_random_elem(2, 1'b1, 1'b0);
    end
    drain("element rate");
    $display("element rate: %0d requests in %0d cycles", sent,
             last_mem_cycle - first_mem_cycle + 1);
    if (last_mem_cycle - first_mem_cycle + 1 > sent + 1) begin
      $error("element requests slower than one a cycle");
      errors++;
    end

    // back-pressure at the memory port and gaps at the request port, all kinds mixed
    ready_percent = 40;
    gap_percent   = 30;
    set_instr(0, 1'b1, 1, 1, 3);
    set_instr(1, 1'b1, 3, 2, 1);
    set_instr(2, 1'b1, 4, 0, 1);
    set_instr(3, 1'b0, 2, 3, 2);
    for (int n = 0; n < 300; n++) begin
      case ($urandom_range(
          4
      ))
        0: push_line(0, 1'b1, int'($urandom_range(511 + 63)) - 63, 10);
        1: push_seg(1, 1'b1, int'($urandom_range(3 * LineBytes * 2)) - 8, 10);
        2: push_random_elem(2, 1'b1, 1'b1);
        3: push_seg(3, 1'b0, int'($urandom_range(3 * LineBytes * 4)), 10);
        default: push_line(3, 1'b0, int'($urandom_range(511)), 10);
      endcase
    end
    drain("back-pressure");

    // store data rows that arrive late
    ready_percent = 80;
    gap_percent   = 0;
    set_instr(1, 1'b1, 3, 2, 1);
    sd_rows[1] = '0;
    measure_start();
    for (int l = 0; l < 6; l++) begin
      push_seg(1, 1'b1, l * LineBytes, 0);
    end
    sd_rows[1] = 6'b111011;
    repeat (40) @(negedge clk);
    if (sent != 0) begin
      $error("store sent before its rows were written");
      errors++;
    end
    sd_rows[1] = '1;
    drain("late rows");

    // killed loads queued behind stores and not yet offered are dropped and reported
    ready_percent = 20;
    set_instr(3, 1'b0, 1, 3, 3);
    set_instr(0, 1'b1, 1, 0, 3);
    for (int n = 0; n < 12; n++) begin
      if (n % 3 == 0) begin
        push_line(0, 1'b1, n * LineBytes, 0);
      end
      push_line(3, 1'b0, n * LineBytes, 0);
    end
    repeat (8) @(negedge clk);
    slot[3].killed = 1'b1;
    for (int n = 0; n < 4; n++) begin
      push_line(0, 1'b1, n * LineBytes, 0);
    end
    drain("kill");
    $display("kill: %0d loads dropped", dropped);
    if (dropped == 0) begin
      $error("no load of the killed slot was dropped");
      errors++;
    end

    // Killed loads behind a store that waits for its rows never reach the path, so a live
    // load that follows them leaves as soon as the store has left.
    ready_percent = 100;
    dropped = 0;
    set_instr(1, 1'b1, 1, 3, 3);
    set_instr(2, 1'b0, 1, 3, 3);
    set_instr(3, 1'b0, 1, 3, 3);
    sd_rows[1] = '0;
    measure_start();
    push_line(1, 1'b1, 0, 0);
    for (int n = 0; n < 6; n++) begin
      push_line(2, 1'b0, n * LineBytes, 0);
    end
    repeat (10) @(negedge clk);
    slot[2].killed = 1'b1;
    push_line(3, 1'b0, 0, 0);
    repeat (10) @(negedge clk);
    if (sent != 0) begin
      $error("store sent before its rows were written");
      errors++;
    end
    sd_rows[1] = '1;
    drain("killed loads behind a waiting store");
    $display("waiting store: store and live load sent %0d cycles apart, %0d loads dropped",
             last_mem_cycle - first_mem_cycle, dropped);
    if (sent != 2 || last_mem_cycle - first_mem_cycle > 1) begin
      $error("live load held up behind killed loads");
      errors++;
    end

    // A response error of a load cuts the later loads of its slot that the path holds and
    // has not offered yet. They are dropped and reported, a load already offered stays, and
    // the loads of the other slot go on.
    ready_percent = 25;
    dropped = 0;
    cut = 0;
    for (int round = 0; round < 12; round++) begin
      int wait_for;
      int wait_cycles;
      set_instr(0, 1'b1, 1, 0, 3);
      set_instr(3, 1'b0, 1, 3, 3);
      set_instr(2, 1'b0, 2, 1, 2);
      for (int n = 0; n < 8; n++) begin
        if (n % 3 == round % 3) begin
          push_line(0, 1'b1, n * LineBytes, 0);
        end
        push_line(3, 1'b0, n * LineBytes, 0);
        if (n % 2 == 0) begin
          push_seg(2, 1'b0, n * LineBytes, 0);
        end
      end
      wait_for = 1 + round % 4;
      wait_cycles = 0;
      while (loads_sent[3] < wait_for && wait_cycles < Timeout) begin
        @(negedge clk);
        wait_cycles++;
      end
      err_valid = 1'b1;
      err_slot = 3;
      err_k = elem_idx_t'((round % 2 == 0) ? sent_k[3][$] : sent_k[3][0]);
      @(negedge clk);
      err_valid = 1'b0;
      drain($sformatf("response error, round %0d", round));
      if (loads_sent[3] >= 8 || loads_sent[2] != 4) begin
        $error(
            "response error, round %0d: %0d loads of the faulting slot and %0d of the other sent",
            round, loads_sent[3], loads_sent[2]);
        errors++;
      end
    end
    // the same with the memory always ready, the error landing on each stage in turn
    ready_percent = 100;
    for (int delay = 0; delay < 8; delay++) begin
      set_instr(0, 1'b1, 1, 0, 3);
      set_instr(3, 1'b0, 1, 3, 3);
      push_line(3, 1'b0, 0, 0);
      drain("response error, first load");
      push_line(0, 1'b1, 0, 0);
      for (int n = 1; n < 4; n++) begin
        push_line(3, 1'b0, n * LineBytes, 0);
      end
      repeat (delay) @(negedge clk);
      err_valid = 1'b1;
      err_slot = 3;
      err_k = '0;
      @(negedge clk);
      err_valid = 1'b0;
      drain($sformatf("response error after %0d cycles", delay));
    end
    $display("response errors: %0d held loads cut and dropped", cut);

    // A PMP deny of a second part trims the first part from a request held behind a store,
    // and drops a held request that holds nothing else. The trimmed store still waits for
    // its rows in the request stage.
    begin
      int seg[8];
      int field[8];
      int off[8];
      int skip[8];
      int cut_before;
      cut_before = cut;
      trimmed = 0;
      ready_percent = 0;
      set_instr(0, 1'b1, 1, 0, 3);
      set_instr(1, 1'b1, 2, 3, 1);
      set_instr(2, 1'b0, 2, 3, 1);
      set_instr(3, 1'b0, 2, 3, 1);
      sd_rows[1] = '0;
      push_line(0, 1'b1, 0, 0);
      seg   = '{2, 2, 0, 0, 0, 0, 0, 0};
      field = '{0, 1, 0, 0, 0, 0, 0, 0};
      off   = '{52, 60, 0, 0, 0, 0, 0, 0};
      skip  = '{0, 0, 0, 0, 0, 0, 0, 0};
      push_elem(3, 1'b0, 2, seg, field, off, skip);
      seg   = '{3, 0, 0, 0, 0, 0, 0, 0};
      field = '{1, 0, 0, 0, 0, 0, 0, 0};
      off   = '{60, 0, 0, 0, 0, 0, 0, 0};
      push_elem(2, 1'b0, 1, seg, field, off, skip);
      seg   = '{1, 1, 0, 0, 0, 0, 0, 0};
      field = '{0, 1, 0, 0, 0, 0, 0, 0};
      off   = '{52, 60, 0, 0, 0, 0, 0, 0};
      push_elem(1, 1'b1, 2, seg, field, off, skip);
      while (drive_q.size() != 0 || req_valid) begin
        @(negedge clk);
      end
      repeat (4) @(negedge clk);
      deny_valid = 1'b1;
      deny_slot = 3;
      deny_k = 9'd5;
      @(negedge clk);
      deny_slot = 2;
      deny_k = 9'd7;
      @(negedge clk);
      deny_slot = 1;
      deny_k = 9'd3;
      @(negedge clk);
      deny_valid = 1'b0;
      repeat (4) @(negedge clk);
      sd_rows[1] = '1;
      ready_percent = 100;
      drain("deny of second parts");
      $display("denies: %0d held requests trimmed, %0d dropped", trimmed, cut - cut_before);
      if (trimmed != 2 || cut - cut_before != 1 || loads_sent[3] != 1 || loads_sent[2] != 0) begin
        $error("deny of second parts: %0d trimmed, %0d dropped", trimmed, cut - cut_before);
        errors++;
      end
    end

    // The deny of a second part arrives in the cycle in which the load that holds the first
    // part reaches the queue head behind a store. The load is trimmed or dropped in that
    // same cycle, as the part was checked a cycle before.
    for (int drop = 0; drop < 2; drop++) begin
      int seg[8];
      int field[8];
      int off[8];
      int skip[8];
      int cut_before;
      int trimmed_before;
      tag_t s;
      int k;
      test_name = $sformatf("deny in the cycle of the first offer, %s", drop ? "drop" : "trim");
      cut_before = cut;
      trimmed_before = trimmed;
      ready_percent = 0;
      set_instr(0, 1'b1, 1, 0, 3);
      set_instr(3, 1'b0, 2, 3, 1);
      set_instr(2, 1'b0, 2, 3, 1);
      push_line(0, 1'b1, 0, 0);
      skip = '{0, 0, 0, 0, 0, 0, 0, 0};
      if (drop == 0) begin
        s = 3;
        k = 5;
        seg   = '{2, 2, 0, 0, 0, 0, 0, 0};
        field = '{0, 1, 0, 0, 0, 0, 0, 0};
        off   = '{52, 60, 0, 0, 0, 0, 0, 0};
        push_elem(3, 1'b0, 2, seg, field, off, skip);
      end else begin
        s = 2;
        k = 7;
        seg   = '{3, 0, 0, 0, 0, 0, 0, 0};
        field = '{1, 0, 0, 0, 0, 0, 0, 0};
        off   = '{60, 0, 0, 0, 0, 0, 0, 0};
        push_elem(2, 1'b0, 1, seg, field, off, skip);
      end
      while (drive_q.size() != 0 || req_valid) begin
        @(negedge clk);
      end
      repeat (6) @(negedge clk);
      ready_percent = 100;
      // sampled after the driver, which moves at the same edge
      #1;
      while (!(mem_valid && mem_ready && mem_req.store)) begin
        @(negedge clk);
        #1;
      end
      ready_percent = 0;
      check_valid = 1'b1;
      check_slot = s;
      check_k = elem_idx_t'(k);
      @(negedge clk);
      #1;
      check_valid = 1'b0;
      pmp_deny = 1'b1;
      deny_valid = 1'b1;
      deny_slot = s;
      deny_k = elem_idx_t'(k);
      @(negedge clk);
      pmp_deny = 1'b0;
      deny_valid = 1'b0;
      ready_percent = 100;
      drain(test_name);
      if (trimmed - trimmed_before != 1 - drop || cut - cut_before != drop) begin
        $error("deny in the cycle of the first offer: %0d trimmed, %0d dropped",
               trimmed - trimmed_before, cut - cut_before);
        errors++;
      end
    end

    // A deny of the second part of the last field meets a store as it leaves a stage: the
    // request stage as its rows arrive, or the pack stage as it is first offered, with the
    // memory ready or busy. The field's first part is cleared and the field below it is
    // written alone, so the store enables bytes 52 to 59 only.
    for (int stage = 0; stage < 3; stage++) begin
      int       seg  [8];
      int       field[8];
      int       off  [8];
      int       skip [8];
      int       cut_before;
      int       trimmed_before;
      line_be_t keep;
      test_name = $sformatf("deny as the store leaves the %s", (stage == 0) ? "request stage" :
                            (stage == 1) ? "pack stage, memory ready" : "pack stage, memory busy");
      cut_before = cut;
      trimmed_before = trimmed;
      store_be_sent = '0;
      ready_percent = 100;
      set_instr(1, 1'b1, 2, 3, 1);
      sd_rows[1] = '0;
      seg   = '{1, 1, 0, 0, 0, 0, 0, 0};
      field = '{0, 1, 0, 0, 0, 0, 0, 0};
      off   = '{52, 60, 0, 0, 0, 0, 0, 0};
      skip  = '{0, 0, 0, 0, 0, 0, 0, 0};
      push_elem(1, 1'b1, 2, seg, field, off, skip);
      keep = '0;
      for (int j = 52; j < 60; j++) begin
        keep[j] = 1'b1;
      end
      while (drive_q.size() != 0 || req_valid) begin
        @(negedge clk);
      end
      repeat (4) @(negedge clk);

      // second part of field 3 under check
      check_valid = 1'b1;
      check_slot = 1;
      check_k = 9'd3;
      if (stage != 0) begin
        sd_rows[1] = '1;
      end
      if (stage == 2) begin
        ready_percent = 0;
      end
      #1;
      if ((rd_en != '0) != (stage != 0) || mem_valid) begin
        $error("%s: store read %0b and offered %0b in the check cycle", test_name, rd_en != '0,
               mem_valid);
        errors++;
      end

      // answered and found denied
      @(negedge clk);
      check_valid = 1'b0;
      pmp_deny = 1'b1;
      deny_valid = 1'b1;
      deny_slot = 1;
      deny_k = 9'd3;
      if (stage == 0) begin
        sd_rows[1] = '1;
      end
      #1;
      if ((rd_en != '0) != (stage == 0) || mem_valid != (stage != 0) ||
          (stage != 0 && mem_ready != (stage == 1))) begin
        $error("%s: store read %0b and offered %0b in the deny cycle", test_name, rd_en != '0,
               mem_valid);
        errors++;
      end
      @(negedge clk);
      pmp_deny = 1'b0;
      deny_valid = 1'b0;
      ready_percent = 100;
      drain(test_name);
      if (trimmed - trimmed_before != 1 || cut != cut_before || store_be_sent !== keep) begin
        $error("%s: %0d trimmed, %0d dropped, bytes %h sent", test_name, trimmed - trimmed_before,
               cut - cut_before, store_be_sent);
        errors++;
      end
    end

    if (cut == 0) begin
      $error("no held load was cut by a response error");
      errors++;
    end

    if (errors == 0) begin
      $display("PASS tb_lsu_store");
    end else begin
      $error("FAIL tb_lsu_store: %0d errors", errors);
    end
    $finish;
  end

endmodule
