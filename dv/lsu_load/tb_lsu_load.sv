module tb_lsu_load;
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;

  localparam cvt_lsu_cfg_t Cfg = LsuDefaultCfg;
  localparam int RspLines = Cfg.rsp_lines;
  localparam int Lids = Cfg.load_ids;
  localparam int Timeout = 20000;

  // a request as issue would send it, with the model's view of its bytes
  typedef struct {
    lsu_req_t req;
    bit       err;
  } tb_req_t;

  typedef struct {
    lsu_instr_t  instr;
    vreg_t       mask;
    logic [63:0] index[512];
  } tb_instr_t;

  logic                        clk;
  logic                        rst_n;

  logic                        alloc_valid;
  tag_t                        alloc_slot;
  tag_t                        head_slot;
  tag_mask_t                   iss_limit_valid;
  evl_t         [LsuSlots-1:0] iss_limit_k;
  lsu_slot_t    [LsuSlots-1:0] slot;
  lsu_instr_t   [LsuSlots-1:0] slot_instr;
  vreg_t        [LsuSlots-1:0] mask;
  tag_mask_t                   mask_valid;
  logic                        mem_rsp_valid;
  lsu_mem_rsp_t                mem_rsp;
  logic                        mem_rsp_ready;
  logic                        lid_wr_valid;
  lsu_req_t                    lid_wr;
  logic         [ MaxLids-1:0] lid_free;
  logic         [         1:0] seg_credit_ret;
  rows_t        [LsuSlots-1:0] rows_closed;
  logic                        lid_drop_valid;
  lid_t                        lid_drop;
  logic         [NumBanks-1:0] buf_wr_en;
  tag_t         [NumBanks-1:0] buf_wr_slot;
  vreg_t        [NumBanks-1:0] buf_wr_data;
  vreg_be_t     [NumBanks-1:0] buf_wr_be;
  logic                        buf_rd_en;
  tag_t                        buf_rd_slot;
  reg_idx_t                    buf_rd_row;
  vreg_t                       buf_rd_data;
  logic                        rfwr_valid;
  lsu_rfwr_t                   rfwr;
  logic                        rfwr_ready;
  logic                        ld_fault_valid;
  lsu_fault_t                  ld_fault;
  tag_mask_t                   ld_idle;

  cvt_lsu_load #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .alloc_valid_i   (alloc_valid),
      .alloc_slot_i    (alloc_slot),
      .head_i          (head_slot),
      .slot_i          (slot),
      .slot_instr_i    (slot_instr),
      .mask_i          (mask),
      .mask_valid_i    (mask_valid),
      .mem_rsp_valid_i (mem_rsp_valid),
      .mem_rsp_i       (mem_rsp),
      .mem_rsp_ready_o (mem_rsp_ready),
      .lid_wr_valid_i  (lid_wr_valid),
      .lid_wr_i        (lid_wr),
      .lid_free_o      (lid_free),
      .seg_credit_ret_o(seg_credit_ret),
      .rows_closed_i   (rows_closed),
      .lid_drop_valid_i(lid_drop_valid),
      .lid_drop_i      (lid_drop),
      .limit_valid_i   (iss_limit_valid),
      .limit_k_i       (iss_limit_k),
      .buf_wr_en_o     (buf_wr_en),
      .buf_wr_slot_o   (buf_wr_slot),
      .buf_wr_data_o   (buf_wr_data),
      .buf_wr_be_o     (buf_wr_be),
      .buf_rd_en_o     (buf_rd_en),
      .buf_rd_slot_o   (buf_rd_slot),
      .buf_rd_row_o    (buf_rd_row),
      .buf_rd_data_i   (buf_rd_data),
      .rfwr_valid_o    (rfwr_valid),
      .rfwr_o          (rfwr),
      .rfwr_ready_i    (rfwr_ready),
      .ld_fault_valid_o(ld_fault_valid),
      .ld_fault_o      (ld_fault),
      .ld_idle_o       (ld_idle)
  );

  cvt_lsu_databuf #(
      .Cfg(Cfg)
  ) u_databuf (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .sd_wr_valid_i(1'b0),
      .sd_wr_slot_i ('0),
      .sd_wr_row_i  ('0),
      .sd_wr_data_i ('0),
      .ld_wr_en_i   (buf_wr_en),
      .ld_wr_slot_i (buf_wr_slot),
      .ld_wr_data_i (buf_wr_data),
      .ld_wr_be_i   (buf_wr_be),
      .st_rd_en_i   ('0),
      .st_rd_slot_i ('0),
      .st_rd_data_o (),
      .rf_rd_en_i   (buf_rd_en),
      .rf_rd_slot_i (buf_rd_slot),
      .rf_rd_row_i  (buf_rd_row),
      .rf_rd_data_o (buf_rd_data)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // memory image: every byte is a hash of its address
  function automatic byte mem_byte(logic [63:0] addr);
    logic [63:0] h;
    h = addr * 64'h9E37_79B9_7F4A_7C15;
    return byte'(h[63:56] ^ h[23:16] ^ addr[7:0]);
  endfunction

  // reference: the register group an instruction leaves, and the bytes that must be written

  logic      [7:0] exp_data  [LsuSlots] [GroupRegs] [VlenBytes];
  bit              exp_be    [LsuSlots] [GroupRegs] [VlenBytes];
  int              exp_k     [LsuSlots] [GroupRegs] [VlenBytes];
  bit              row_done  [LsuSlots] [GroupRegs];
  int              rf_writes;
  int              errors;
  tb_instr_t       cur       [LsuSlots];

  function automatic int nf_of(lsu_instr_t ins);
    return int'(ins.nf) + 1;
  endfunction

  function automatic int bytes_of(lsu_instr_t ins);
    return 1 << ins.eew;
  endfunction

  function automatic bit seg_active(tb_instr_t t, int i);
    return i >= int'(t.instr.vstart) && i < int'(t.instr.evl) && (!t.instr.masked || t.mask[i]);
  endfunction

  function automatic logic [63:0] field_addr(tb_instr_t t, int i, int f);
    lsu_instr_t ins;
    ins = t.instr;
    case (ins.form)
      FormUnit: return ins.base + 64'((i * nf_of(ins) + f) * bytes_of(ins));
      FormStrided: return ins.base + 64'(i) * ins.stride + 64'(f * bytes_of(ins));
      default: return ins.base + t.index[i] + 64'(f * bytes_of(ins));
    endcase
  endfunction

  function automatic void build_expected(int s);
    tb_instr_t t;
    t = cur[s];
    for (int r = 0; r < GroupRegs; r++) begin
      row_done[s][r] = 0;
      for (int b = 0; b < VlenBytes; b++) begin
        exp_be[s][r][b] = 0;
        exp_k[s][r][b] = -1;
        exp_data[s][r][b] = 'x;
      end
    end
    for (int i = 0; i < int'(t.instr.evl); i++) begin
      if (seg_active(t, i)) begin
        for (int f = 0; f < nf_of(t.instr); f++) begin
          for (int b = 0; b < bytes_of(t.instr); b++) begin
            int row;
            int pos;
            row = f * (1 << t.instr.emul) + (i * bytes_of(t.instr)) / 64;
            pos = (i * bytes_of(t.instr)) % 64 + b;
            exp_be[s][row][pos] = 1;
            exp_k[s][row][pos] = i * nf_of(t.instr) + f;
            exp_data[s][row][pos] = mem_byte(field_addr(t, i, f) + 64'(b));
          end
        end
      end
    end
  endfunction

  // issue model: the requests of an instruction

  tb_req_t issue_q[$];

  typedef struct {
    logic [57:0] line;
    int          off;
    int          skip;
    int          len;
    int          seg;
    int          field;
    int          k;
  } tb_part_t;

  function automatic rows_t part_rows(tb_instr_t t, tb_part_t p);
    rows_t rows;
    rows = '0;
    rows[p.field*(1<<t.instr.emul)+(p.seg*bytes_of(t.instr))/64] = 1'b1;
    return rows;
  endfunction

  // element path: parts in field order, grouped into requests
  function automatic void build_element_requests(int s, bit coalesce);
    tb_instr_t t;
    tb_part_t  parts[$];
    tb_part_t  group[$];
    t = cur[s];
    for (int i = 0; i < int'(t.instr.evl); i++) begin
      if (seg_active(t, i)) begin
        for (int f = 0; f < nf_of(t.instr); f++) begin
          logic [63:0] a;
          int first;
          tb_part_t p;
          a = field_addr(t, i, f);
          first = int'(a[5:0]);
          p.line = a[63:6];
          p.off = first;
          p.skip = 0;
          p.seg = i;
          p.field = f;
          p.k = i * nf_of(t.instr) + f;
          if (first + bytes_of(t.instr) > 64) begin
            p.len = 64 - first;
            parts.push_back(p);
            p.line = a[63:6] + 1;
            p.off  = 0;
            p.skip = 64 - first;
            p.len  = bytes_of(t.instr) - p.skip;
            parts.push_back(p);
          end else begin
            p.len = bytes_of(t.instr);
            parts.push_back(p);
          end
        end
      end
    end
    while (parts.size() > 0) begin
      tb_part_t p;
      p = parts.pop_front();
      if (group.size() > 0 && (group[0].line != p.line || group.size() == 8 || p.skip != 0 ||
                               (!coalesce && group[0].seg != p.seg))) begin
        emit_element_request(s, group);
        group.delete();
      end
      group.push_back(p);
    end
    if (group.size() > 0) begin
      emit_element_request(s, group);
    end
  endfunction

  function automatic void emit_element_request(int s, tb_part_t group[$]);
    tb_req_t r;
    r.req = '0;
    r.err = 0;
    r.req.slot = tag_t'(s);
    r.req.kind = ReqElem;
    r.req.line = line_t'(group[0].line);
    r.req.first_k = elem_idx_t'(group[0].k);
    r.req.first_part2 = group[0].skip != 0;
    foreach (group[n]) begin
      r.req.part[n].valid = 1'b1;
      r.req.part[n].off = 6'(group[n].off);
      r.req.part[n].skip = 3'(group[n].skip);
      r.req.part[n].seg = elem_idx_t'(group[n].seg);
      r.req.part[n].field = 3'(group[n].field);
      r.req.part[n].k = elem_idx_t'(group[n].k);
      for (int b = 0; b < group[n].len; b++) begin
        r.req.be[group[n].off+b] = 1'b1;
      end
      r.req.rows |= part_rows(cur[s], group[n]);
    end
    issue_q.push_back(r);
  endfunction

  // line path: every line of the run with an active byte
  function automatic void build_line_requests(int s);
    tb_instr_t t;
    int fields;
    int run;
    logic [63:0] lo;
    logic [63:0] hi;
    t = cur[s];
    fields = nf_of(t.instr);
    run = int'(t.instr.evl) * fields * bytes_of(t.instr);
    if (run == 0) begin
      return;
    end
    lo = t.instr.base >> 6;
    hi = (t.instr.base + 64'(run - 1)) >> 6;
    for (logic [63:0] l = lo; l <= hi; l++) begin
      tb_req_t r;
      int grp;
      int first_field;
      bit found;
      r.req = '0;
      r.err = 0;
      grp = int'((l << 6) - t.instr.base);
      r.req.slot = tag_t'(s);
      r.req.kind = fields == 1 ? ReqLine : ReqSeg;
      r.req.line = line_t'(l);
      r.req.grp_off = grp_off_t'(grp);
      found = 0;
      for (int j = 0; j < 64; j++) begin
        int p;
        int k;
        p = grp + j;
        if (p >= 0 && p < run) begin
          k = p / bytes_of(t.instr);
          if (seg_active(t, k / fields)) begin
            r.req.be[j] = 1'b1;
            r.req.rows[(k%fields)*(1<<t.instr.emul)+((k/fields)*bytes_of(t.instr))/64] = 1'b1;
            if (!found) begin
              found = 1;
              r.req.first_k = elem_idx_t'(k);
              r.req.first_part2 = (p % bytes_of(t.instr)) != 0;
            end
          end
        end
      end
      first_field = (grp > 0 ? grp : 0) / bytes_of(t.instr);
      r.req.part[0].valid = 1'b1;
      r.req.part[0].seg = elem_idx_t'(first_field / fields);
      r.req.part[0].field = 3'(first_field % fields);
      r.req.part[0].k = elem_idx_t'(first_field);
      if (first_field * bytes_of(t.instr) >= grp) begin
        r.req.part[0].off  = 6'(first_field * bytes_of(t.instr) - grp);
        r.req.part[0].skip = '0;
      end else begin
        r.req.part[0].off  = '0;
        r.req.part[0].skip = 3'(grp - first_field * bytes_of(t.instr));
      end
      if (found) begin
        issue_q.push_back(r);
      end
    end
  endfunction

  // harness processes

  int        credits;
  bit        lid_busy       [    Lids];
  tb_req_t   flight         [    Lids];
  int        flight_age     [    Lids];
  bit        kill_drop      [    Lids];
  int        err_k          [LsuSlots];
  bit        err_seen       [LsuSlots];
  int        rfwr_ready_pct;
  int        rsp_pct;
  bit        rsp_hold       [    Lids];
  int        issue_pct;
  bit        shuffle;
  int        cycle;
  bit        offered_last;
  lsu_rfwr_t offered_data;

  // rows still to be requested per slot, for the progressive close
  function automatic rows_t rows_pending(int s);
    rows_t rows;
    rows = '0;
    foreach (issue_q[n]) begin
      if (int'(issue_q[n].req.slot) == s) begin
        rows |= issue_q[n].req.rows;
      end
    end
    return rows;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
    end
  end

  // issue: one request a cycle, within identifiers and credits
  task automatic issue_step();
    lid_wr_valid <= 1'b0;
    if (issue_q.size() > 0 && ($urandom % 100) < issue_pct) begin
      tb_req_t r;
      int lid;
      r   = issue_q[0];
      lid = -1;
      for (int l = 0; l < Lids; l++) begin
        if (!lid_busy[l] && lid < 0) begin
          lid = l;
        end
      end
      if (lid >= 0 && (r.req.kind != ReqSeg || credits > 0)) begin
        void'(issue_q.pop_front());
        r.req.lid = lid_t'(lid);
        lid_busy[lid] = 1;
        flight[lid] = r;
        flight_age[lid] = 0;
        if (r.req.kind == ReqSeg) begin
          credits--;
        end
        lid_wr_valid <= 1'b1;
        lid_wr <= r.req;
      end
    end
  endtask

  // memory: answers any outstanding load, oldest or a random one
  bit rsp_held;
  int rsp_lid;

  task automatic memory_step();
    lid_drop_valid <= 1'b0;
    if (mem_rsp_valid && mem_rsp_ready) begin
      rsp_held = 0;
    end
    for (int l = 0; l < Lids; l++) begin
      if (lid_busy[l]) begin
        flight_age[l]++;
      end
    end
    if (!rsp_held && ($urandom % 100) < rsp_pct) begin
      int pick;
      int seen;
      pick = -1;
      seen = 0;
      for (int l = 0; l < Lids; l++) begin
        if (lid_busy[l] && flight_age[l] > 2 && !(rsp_lid == l && mem_rsp_valid) &&
            !rsp_hold[l]) begin
          seen++;
          if (pick < 0 || (shuffle && ($urandom % seen) == 0) ||
              (!shuffle && flight_age[l] > flight_age[pick])) begin
            pick = l;
          end
        end
      end
      if (pick >= 0 && kill_drop[pick]) begin
        lid_drop_valid <= 1'b1;
        lid_drop <= lid_t'(pick);
        flight_age[pick] = -1000000;
      end else if (pick >= 0) begin
        logic [63:0] base;
        rsp_held = 1;
        rsp_lid = pick;
        base = 64'(flight[pick].req.line) << 6;
        mem_rsp.lid <= lid_t'(pick);
        mem_rsp.err <= flight[pick].err;
        for (int b = 0; b < 64; b++) begin
          mem_rsp.data[b*8+:8] <= mem_byte(base + 64'(b));
        end
        flight_age[pick] = -1000000;
      end
    end
    mem_rsp_valid <= rsp_held;
  endtask

  // identifiers and credits come back
  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < MaxLids; l++) begin
        if (lid_free[l]) begin
          if (l >= Lids || !lid_busy[l] || flight_age[l] >= 0) begin
            $error("identifier %0d freed while not answered", l);
            errors++;
          end
          lid_busy[l]  = 0;
          kill_drop[l] = 0;
        end
      end
      credits += int'(seg_credit_ret);
      if (credits > RspLines) begin
        $error("credits %0d above %0d", credits, RspLines);
        errors++;
      end
    end
  end

  function automatic void show_instr(int s);
    lsu_instr_t ins;
    ins = cur[s].instr;
    $display("  form %0d nf %0d eew %0d emul %0d evl %0d vstart %0d masked %0d base %h stride %0d",
             ins.form, nf_of(ins), ins.eew, ins.emul, ins.evl, ins.vstart, ins.masked, ins.base,
             $signed(ins.stride));
  endfunction

  // lowest fault the load path is told of, or the response error the model planted
  function automatic int cut_k(int s);
    int k;
    k = 1 << 20;
    if (err_k[s] >= 0 && err_k[s] < k) begin
      k = err_k[s];
    end
    if (slot[s].fault && int'(slot[s].fault_k) < k) begin
      k = int'(slot[s].fault_k);
    end
    if (iss_limit_valid[s] && int'(iss_limit_k[s]) < k) begin
      k = int'(iss_limit_k[s]);
    end
    return k;
  endfunction

  // rows of an unmasked, unfaulted slot still to be written
  function automatic int rows_left(int s);
    int left;
    left = 0;
    for (int r = 0; r < GroupRegs; r++) begin
      bit any;
      any = 0;
      for (int b = 0; b < VlenBytes; b++) begin
        any |= exp_be[s][r][b];
      end
      left += int'(any && !row_done[s][r]);
    end
    return left;
  endfunction

  // Bytes of fields at or above the cut keep their value, except in a row read before
  // the response error was known, which may carry the value at the field's own address.
  int offer_cycle;
  int err_pop_cycle[LsuSlots];

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.rsp_pop && dut.head.err && err_pop_cycle[dut.head_entry.slot] < 0) begin
        err_pop_cycle[dut.head_entry.slot] = cycle;
      end
    end
  end

  // register writes checked against the reference as they are taken
  always @(posedge clk) begin
    if (rst_n) begin
      if (rfwr_valid && !offered_last) begin
        offer_cycle = cycle;
      end
      if (rfwr_valid && !offered_last && slot[rfwr.tag].killed) begin
        $error("register write of killed slot %0d offered", rfwr.tag);
        errors++;
      end
      if (offered_last && (!rfwr_valid || rfwr != offered_data)) begin
        $error("held register write changed");
        errors++;
      end
      if (rfwr_valid && rfwr_ready) begin
        int s;
        int r;
        s = int'(rfwr.tag);
        r = int'(rfwr.vreg);
        rf_writes++;
        if (row_done[s][r]) begin
          $error("slot %0d row %0d written twice", s, r);
          errors++;
        end
        row_done[s][r] = 1;
        for (int b = 0; b < VlenBytes; b++) begin
          bit above;
          bit early;
          above = exp_be[s][r][b] && exp_k[s][r][b] >= cut_k(s);
          early = err_pop_cycle[s] < 0 || offer_cycle < err_pop_cycle[s] + 2;
          if (rfwr.be[b] != exp_be[s][r][b] && !(above && !rfwr.be[b])) begin
            show_instr(s);
            $error("slot %0d row %0d byte %0d enable %0b, expected %0b", s, r, b, rfwr.be[b],
                   exp_be[s][r][b]);
            errors++;
            break;
          end
          if (above && rfwr.be[b] && !(early && err_k[s] >= 0 && err_k[s] == cut_k(s))) begin
            show_instr(s);
            $error("slot %0d row %0d byte %0d of field %0d enabled at or above the cut %0d", s, r,
                   b, exp_k[s][r][b], cut_k(s));
            errors++;
            break;
          end
          if (rfwr.be[b] && rfwr.data[b*8+:8] !== exp_data[s][r][b]) begin
            show_instr(s);
            $error("slot %0d row %0d byte %0d data %02h, expected %02h", s, r, b,
                   rfwr.data[b*8+:8], exp_data[s][r][b]);
            errors++;
            break;
          end
        end
        if (!slot[s].killed && !cur[s].instr.masked && cut_k(
                s
            ) >= (1 << 20) && rows_left(
                s
            ) == 0 && !ld_idle[s]) begin
          $error("slot %0d: last register write taken while the slot is not idle", s);
          errors++;
        end
      end
      offered_last <= rfwr_valid && !rfwr_ready;
      offered_data <= rfwr;
      rfwr_ready   <= ($urandom % 100) < rfwr_ready_pct;
    end
  end

  // response errors
  always @(posedge clk) begin
    if (rst_n && ld_fault_valid) begin
      int s;
      s = int'(ld_fault.slot);
      if (err_k[s] < 0 || int'(ld_fault.k) != err_k[s] || ld_fault.cause != LsuCauseLoadAccess ||
          ld_fault.tval_valid || err_seen[s]) begin
        $error("unexpected fault slot %0d k %0d cause %0d", s, ld_fault.k, ld_fault.cause);
        errors++;
      end
      err_seen[s] = 1;
    end
  end

  // what the run reached
  int cov_spill;
  int cov_coalesced;
  int cov_split;
  int cov_drop;
  int cov_kill;
  int cov_err;
  int cov_held;
  int cov_turns;
  int cov_stall;

  always @(posedge clk) begin
    if (rst_n) begin
      cov_spill += int'(dut.seg_grant && dut.step_spill && dut.next_contig);
      cov_turns += int'(dut.seg_ready && dut.head_direct);
      cov_drop += int'(lid_drop_valid);
      cov_err += int'(ld_fault_valid);
      cov_held += int'(rfwr_valid && !rfwr_ready);
      cov_stall += int'(mem_rsp_valid && !mem_rsp_ready);
      if (lid_wr_valid && lid_wr.kind == ReqElem) begin
        cov_coalesced += int'(lid_wr.part[1].valid && lid_wr.part[1].seg != lid_wr.part[0].seg);
        cov_split += int'(lid_wr.first_part2);
      end
    end
  end

  // instruction set-up and completion

  tag_t next_slot;

  task automatic start_instr(tb_instr_t t, output int s);
    s = int'(next_slot);
    next_slot = next_slot + 1'b1;
    cur[s] = t;
    @(negedge clk);
    slot[s] = '0;
    slot[s].valid = 1'b1;
    slot_instr[s] = t.instr;
    mask[s] = t.instr.masked ? t.mask : '1;
    mask_valid[s] = 1'b1;
    rows_closed[s] = '0;
    alloc_valid = 1'b1;
    alloc_slot = tag_t'(s);
    err_k[s] = -1;
    err_seen[s] = 0;
    err_pop_cycle[s] = -1;
    build_expected(s);
    if (t.instr.form == FormUnit) begin
      build_line_requests(s);
    end else begin
      build_element_requests(s, t.instr.form == FormIdxUnord && t.instr.nf == 0);
    end
    @(negedge clk);
    alloc_valid = 1'b0;
  endtask

  // every slot in use done and idle, then freed
  task automatic finish_all();
    int waited;
    waited = 0;
    forever begin
      bit done;
      @(negedge clk);
      done = issue_q.size() == 0;
      for (int l = 0; l < Lids; l++) begin
        done &= !lid_busy[l];
      end
      for (int s = 0; s < LsuSlots; s++) begin
        if (slot[s].valid) begin
          done &= ld_idle[s];
        end
      end
      if (done) begin
        break;
      end
      if (++waited > Timeout) begin
        $error("time-out: %0d requests unsent, idle %b", issue_q.size(), ld_idle);
        errors++;
        $finish;
      end
    end
    repeat (3) @(negedge clk);
    if (credits != RspLines) begin
      $error("%0d of %0d response buffer credits returned", credits, RspLines);
      errors++;
    end
    for (int s = 0; s < LsuSlots; s++) begin
      if (slot[s].valid && !slot[s].killed) begin
        for (int r = 0; r < GroupRegs; r++) begin
          bit below;
          bit above;
          below = 0;
          above = 0;
          for (int b = 0; b < VlenBytes; b++) begin
            below |= exp_be[s][r][b] && exp_k[s][r][b] < cut_k(s);
            above |= exp_be[s][r][b];
          end
          // a row with body bytes at or above the cut only may be written or not
          if (below != row_done[s][r] && !(above && !below)) begin
            $error("slot %0d row %0d written %0b, expected %0b", s, r, row_done[s][r], below);
            errors++;
          end
        end
        if (err_k[s] >= 0 && !err_seen[s]) begin
          $error("slot %0d: response error not reported", s);
          errors++;
        end
      end
      if (slot[s].valid && !ld_idle[s]) begin
        $error("slot %0d not idle at the end", s);
        errors++;
      end
      slot[s] = '0;
      mask_valid[s] = 1'b0;
      iss_limit_valid[s] = 1'b0;
    end
    head_slot = next_slot;
  endtask

  // close rows as the issue model passes them
  always @(negedge clk) begin
    for (int s = 0; s < LsuSlots; s++) begin
      if (slot[s].valid && !alloc_valid) begin
        rows_closed[s] = ~rows_pending(s);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      issue_step();
      memory_step();
    end
  end

  // instructions

  function automatic tb_instr_t new_instr(lsu_form_e form, int nf, int eew, int emul, int evl,
                                          logic [63:0] base);
    tb_instr_t t;
    t.instr = '0;
    t.instr.form = form;
    t.instr.nf = 3'(nf - 1);
    t.instr.eew = 2'(eew);
    t.instr.emul = 2'(emul);
    t.instr.evl = evl_t'(evl);
    t.instr.base = base;
    t.mask = '1;
    for (int i = 0; i < 512; i++) begin
      t.index[i] = '0;
    end
    return t;
  endfunction

  // segment load, responses in random order
  task automatic test_segment(logic [63:0] base, int nf, int eew, int emul, int evl, bit masked,
                              int vstart);
    tb_instr_t t;
    int s;
    t = new_instr(FormUnit, nf, eew, emul, evl, base);
    t.instr.vstart = elem_idx_t'(vstart);
    t.instr.masked = masked;
    for (int i = 0; i < 512; i++) begin
      t.mask[i] = masked ? 1'($urandom % 4 != 0) : 1'b1;
    end
    start_instr(t, s);
    finish_all();
  endtask

  // gather: eight elements of one line at permuted, repeated and masked offsets
  task automatic test_gather(int eew, logic [63:0] base, int offsets[$], bit masked);
    tb_instr_t t;
    int s;
    int evl;
    evl = offsets.size();
    t = new_instr(FormIdxUnord, 1, eew, 3, evl, base);
    t.instr.masked = masked;
    foreach (offsets[i]) begin
      t.index[i] = 64'(offsets[i]);
      t.mask[i]  = masked ? 1'($urandom % 3 != 0) : 1'b1;
    end
    start_instr(t, s);
    finish_all();
  endtask

  task automatic test_line(logic [63:0] base, int eew, int emul, int evl, int vstart);
    tb_instr_t t;
    int s;
    t = new_instr(FormUnit, 1, eew, emul, evl, base);
    t.instr.vstart = elem_idx_t'(vstart);
    start_instr(t, s);
    finish_all();
  endtask

  // cycles from the response handshake to the register write offer, unit idle
  localparam int LoadLatency = 3;

  task automatic test_latency();
    tb_instr_t t;
    int s;
    int taken;
    int offered;
    t = new_instr(FormUnit, 1, 0, 0, 64, 64'h7800);
    start_instr(t, s);
    taken   = -1;
    offered = -1;
    while (offered < 0) begin
      @(posedge clk);
      if (mem_rsp_valid && mem_rsp_ready) begin
        taken = cycle;
      end
      if (rfwr_valid && taken >= 0) begin
        offered = cycle;
      end
    end
    $display("load latency: register write offered %0d cycles after the response", offered - taken);
    if (offered - taken > LoadLatency) begin
      $error("load latency %0d above %0d", offered - taken, LoadLatency);
      errors++;
    end
    finish_all();
  endtask

  // a random value below a bound, widened through a variable of its own
  function automatic logic [63:0] random_below(int unsigned bound);
    int unsigned value;
    value = $urandom % bound;
    return 64'(value);
  endfunction

  // random instruction of any form, several at once
  function automatic tb_instr_t random_instr();
    tb_instr_t t;
    int nf;
    int emul;
    int eew;
    int evl_max;
    lsu_form_e form;
    form = lsu_form_e'($urandom % 4);
    eew  = $urandom % 4;
    nf   = 1 + ($urandom % 8);
    emul = $urandom % 4;
    while (nf * (1 << emul) > 8) begin
      emul--;
      if (emul < 0) begin
        emul = 0;
        nf   = 8;
      end
    end
    evl_max = ((1 << emul) * 64) >> eew;
    if (evl_max * nf > 512) begin
      evl_max = 512 / nf;
    end
    t = new_instr(form, nf, eew, emul, 1 + ($urandom % evl_max),
                  64'h8000_0000 + random_below(4096));
    t.instr.stride = random_below(512) - 64'd256;
    t.instr.masked = $urandom % 2;
    t.instr.vstart = elem_idx_t'(($urandom % 4 == 0) ? $urandom % int'(t.instr.evl) : 0);
    for (int i = 0; i < 512; i++) begin
      t.mask[i]  = 1'($urandom % 4 != 0);
      t.index[i] = random_below(2048);
      if ($urandom % 2) begin
        t.index[i] = (i > 0 ? t.index[i-1] : 0) + random_below(24);
      end
    end
    return t;
  endfunction

  task automatic test_random(int count, bit with_kill);
    repeat (count) begin
      int n;
      int started[$];
      n = 1 + ($urandom % 3);
      for (int m = 0; m < n; m++) begin
        int s;
        start_instr(random_instr(), s);
        started.push_back(s);
        // a response error on one request
        if ($urandom % 5 == 0) begin
          foreach (issue_q[q]) begin
            if (int'(issue_q[q].req.slot) == s && $urandom % 4 == 0) begin
              issue_q[q].err = 1;
              if (err_k[s] < 0 || int'(issue_q[q].req.first_k) < err_k[s]) begin
                err_k[s] = int'(issue_q[q].req.first_k);
              end
              break;
            end
          end
        end
      end
      if (with_kill && $urandom % 2 == 0) begin
        int victim;
        victim = started[$urandom%started.size()];
        repeat ($urandom % 40) @(negedge clk);
        kill_slot(victim);
      end
      finish_all();
    end
  endtask

  // a killed slot sends nothing more; some of its requests are dropped before memory
  task automatic kill_slot(int s);
    tb_req_t keep[$];
    @(negedge clk);
    slot[s].killed = 1'b1;
    cov_kill++;
    slot[s].stop = 1'b1;
    foreach (issue_q[q]) begin
      if (int'(issue_q[q].req.slot) != s) begin
        keep.push_back(issue_q[q]);
      end
    end
    issue_q = keep;
    for (int l = 0; l < Lids; l++) begin
      if (lid_busy[l] && int'(flight[l].req.slot) == s && flight_age[l] >= 0 &&
          $urandom % 2 == 0) begin
        kill_drop[l] = 1;
      end
    end
  endtask

  // requests as issue sends them below a limit, without the bytes of fields at or above it
  function automatic void limit_requests(int s, int k);
    tb_req_t   keep[$];
    tb_instr_t t;
    t = cur[s];
    foreach (issue_q[q]) begin
      tb_req_t r;
      r = issue_q[q];
      if (int'(r.req.slot) == s) begin
        r.req.rows = '0;
        if (r.req.kind == ReqElem) begin
          for (int n = 0; n < MaxParts; n++) begin
            if (r.req.part[n].valid && int'(r.req.part[n].k) >= k) begin
              r.req.part[n].valid = 1'b0;
              for (
                  int b = int'(r.req.part[n].off);
                  b < 64 && b < int'(r.req.part[n].off) + bytes_of(
                      t.instr
                  ) - int'(r.req.part[n].skip);
                  b++
              ) begin
                r.req.be[b] = 1'b0;
              end
            end
            if (r.req.part[n].valid) begin
              tb_part_t p;
              p.seg   = int'(r.req.part[n].seg);
              p.field = int'(r.req.part[n].field);
              r.req.rows |= part_rows(t, p);
            end
          end
        end else begin
          for (int j = 0; j < 64; j++) begin
            int kk;
            kk = (int'(r.req.grp_off) + j) / bytes_of(t.instr);
            if (r.req.be[j] && kk >= k) begin
              r.req.be[j] = 1'b0;
            end
            if (r.req.be[j]) begin
              r.req.rows[(kk%nf_of(t.instr))*(1<<t.instr.emul)+
                         ((kk/nf_of(t.instr))*bytes_of(t.instr))/64] = 1'b1;
            end
          end
        end
        if (r.req.be == '0) begin
          continue;
        end
      end
      keep.push_back(r);
    end
    issue_q = keep;
  endfunction

  // every slot's buffer rows filled by a load of other addresses
  task automatic prefill();
    for (int n = 0; n < LsuSlots; n++) begin
      int s;
      start_instr(new_instr(FormUnit, 1, 0, 3, 512, 64'h9_0000 + 64'(n) * 64'h1000), s);
    end
    finish_all();
  endtask

  // A load whose fields from k on are not loaded, with the fault known before its rows
  // close: from the queue (a translation fault or trim), from issue's limit (a squashed
  // lane, a PMP deny or a Flush), or a response error. No byte at or above the fault may
  // carry what the buffer held before.
  typedef enum int {
    FromQueue,
    FromIssue,
    FromResponse
  } limit_e;

  task automatic test_stale(limit_e source, lsu_form_e form, int nf, int eew, int emul, int evl,
                            logic [63:0] base, int k);
    tb_instr_t t;
    int s;
    t = new_instr(form, nf, eew, emul, evl, base);
    t.instr.stride = 64'(nf * (1 << eew) + 8);
    s = int'(next_slot);
    if (source == FromQueue) begin
      slot[s].fault   = 1'b1;
      slot[s].fault_k = elem_idx_t'(k);
    end
    if (source == FromIssue) begin
      iss_limit_valid[s] = 1'b1;
      iss_limit_k[s] = evl_t'(k);
    end
    start_instr(t, s);
    if (source == FromQueue) begin
      slot[s].fault   = 1'b1;
      slot[s].fault_k = elem_idx_t'(k);
    end
    if (source == FromResponse) begin
      foreach (issue_q[q]) begin
        if (int'(issue_q[q].req.slot) == s && err_k[s] < 0 && int'(issue_q[q].req.first_k) >= k) begin
          issue_q[q].err = 1;
          err_k[s] = int'(issue_q[q].req.first_k);
        end
      end
    end else begin
      limit_requests(s, k);
    end
    finish_all();
  endtask

  // two slots with every row ready at once: the older one is written first
  task automatic test_oldest_first(bit second_older);
    int first;
    int second;
    int older;
    int order  [$];
    start_instr(new_instr(FormUnit, 1, 3, 3, 64, 64'ha000), first);
    start_instr(new_instr(FormUnit, 1, 3, 3, 64, 64'ha400), second);
    older = second_older ? second : first;
    head_slot = tag_t'(older);
    mask_valid[first] = 1'b0;
    mask_valid[second] = 1'b0;
    while (issue_q.size() != 0 || dut.req_count_q[first] != '0 || dut.req_count_q[second] != '0) begin
      @(negedge clk);
    end
    mask_valid[first]  = 1'b1;
    mask_valid[second] = 1'b1;
    while (order.size() < 16) begin
      @(posedge clk);
      if (rfwr_valid && rfwr_ready) begin
        order.push_back(int'(rfwr.tag));
      end
    end
    foreach (order[n]) begin
      if ((n < 8) != (order[n] == older)) begin
        $error("register write %0d of slot %0d, the older slot is %0d", n, order[n], older);
        errors++;
        break;
      end
    end
    finish_all();
  endtask

  // A segment line waits in the response buffer for the next line of its run, and the
  // slot is killed. The lines still out are either answered and dropped, or dropped unsent.
  // The waiting line, its identifier and its credit must all be released.
  task automatic test_segment_partner(bit drop);
    tb_instr_t t;
    int s;
    int lowest;
    t = new_instr(FormUnit, 3, 2, 1, 40, 64'hb006);
    for (int l = 0; l < Lids; l++) begin
      rsp_hold[l] = 1;
    end
    start_instr(t, s);
    while (issue_q.size() != 0) begin
      @(negedge clk);
    end
    lowest = -1;
    for (int l = 0; l < Lids; l++) begin
      if (lid_busy[l] && (lowest < 0 || flight[l].req.grp_off < flight[lowest].req.grp_off)) begin
        lowest = l;
      end
    end
    rsp_hold[lowest] = 0;
    while (!(dut.line_ready && !dut.seg_ready)) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
    if (!dut.ring_arrived_q[dut.ring_head_q] || dut.seg_ready) begin
      $error("the segment line does not wait for its next line");
      errors++;
    end
    kill_slot(s);
    for (int l = 0; l < Lids; l++) begin
      if (lid_busy[l] && flight_age[l] >= 0) begin
        kill_drop[l] = drop;
      end
    end
    for (int l = 0; l < Lids; l++) begin
      rsp_hold[l] = 0;
    end
    finish_all();
  endtask

  initial begin
    int seed;
    int offsets[$];
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    rf_writes = 0;
    cov_spill = 0;
    cov_coalesced = 0;
    cov_split = 0;
    cov_drop = 0;
    cov_kill = 0;
    cov_err = 0;
    cov_held = 0;
    cov_turns = 0;
    cov_stall = 0;
    cycle = 0;
    credits = RspLines;
    next_slot = '0;
    rsp_held = 0;
    rsp_lid = -1;
    offered_last = 0;
    for (int l = 0; l < Lids; l++) begin
      lid_busy[l]   = 0;
      kill_drop[l]  = 0;
      rsp_hold[l]   = 0;
      flight_age[l] = -1000000;
    end
    slot = '0;
    slot_instr = '0;
    mask = '0;
    mask_valid = '0;
    rows_closed = '0;
    alloc_valid = 1'b0;
    alloc_slot = '0;
    head_slot = '0;
    iss_limit_valid = '0;
    iss_limit_k = '0;
    for (int s = 0; s < LsuSlots; s++) begin
      err_k[s] = -1;
      err_pop_cycle[s] = -1;
    end
    mem_rsp_valid = 1'b0;
    mem_rsp = '0;
    lid_wr_valid = 1'b0;
    lid_wr = '0;
    lid_drop_valid = 1'b0;
    lid_drop = '0;
    rfwr_ready = 1'b0;
    rfwr_ready_pct = 100;
    rsp_pct = 100;
    issue_pct = 100;
    shuffle = 1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // segment unpack at NF 3 EEW 8, responses out of order, aligned and misaligned
    test_segment(64'h1000, 3, 0, 0, 64, 0, 0);
    test_segment(64'h2005, 3, 0, 1, 100, 1, 0);
    test_segment(64'h3021, 3, 0, 1, 128, 1, 7);
    // wider fields straddle the lines of a misaligned run
    test_segment(64'h4003, 3, 2, 0, 16, 0, 0);
    test_segment(64'h4803, 2, 3, 2, 30, 1, 0);
    test_segment(64'h5006, 8, 1, 0, 32, 1, 0);
    $display("segment tests done, %0d register writes, %0d errors", rf_writes, errors);

    // coalesced gather with permuted, repeated and masked offsets in one line
    offsets = '{12, 0, 4, 8, 28, 16, 20, 24};
    test_gather(2, 64'h6000, offsets, 0);
    offsets = '{12, 0, 4, 8, 28, 16, 20, 24};
    test_gather(2, 64'h6000, offsets, 1);
    offsets = '{8, 8, 0, 56, 8, 16, 0, 40};
    test_gather(3, 64'h6040, offsets, 0);
    offsets = '{5, 3, 3, 60, 1, 0, 63, 7, 9, 9, 2, 62, 4, 4, 11, 30};
    test_gather(0, 64'h6080, offsets, 1);
    offsets = '{61, 2, 33, 33, 63, 7, 126, 64};
    test_gather(1, 64'h60c0, offsets, 0);
    $display("gather tests done, %0d register writes, %0d errors", rf_writes, errors);

    test_latency();

    // oldest slot first, then loads cut at a fault over rows of an earlier load
    test_oldest_first(0);
    test_oldest_first(1);
    prefill();
    test_stale(FromQueue, FormUnit, 1, 0, 3, 512, 64'hc000, 200);
    test_stale(FromIssue, FormUnit, 1, 3, 3, 64, 64'hc403, 37);
    test_stale(FromResponse, FormUnit, 1, 1, 3, 256, 64'hc800, 100);
    test_stale(FromIssue, FormUnit, 1, 0, 3, 512, 64'hd000, 0);
    test_stale(FromQueue, FormUnit, 3, 0, 1, 100, 64'hd805, 31);
    test_stale(FromIssue, FormUnit, 4, 1, 0, 32, 64'he002, 50);
    test_stale(FromResponse, FormUnit, 2, 2, 2, 60, 64'he403, 41);
    test_stale(FromQueue, FormStrided, 2, 2, 1, 30, 64'hf000, 23);
    test_stale(FromIssue, FormStrided, 1, 3, 3, 64, 64'hf800, 9);
    $display("fault cut tests done, %0d register writes, %0d errors", rf_writes, errors);

    test_segment_partner(0);
    test_segment_partner(1);
    $display("segment release tests done, %0d register writes, %0d errors", rf_writes, errors);

    // line rotate with a misaligned base
    test_line(64'h7003, 0, 0, 64, 0);
    test_line(64'h7103, 3, 3, 64, 0);
    test_line(64'h723d, 2, 2, 60, 5);
    test_line(64'h7340, 1, 1, 64, 0);
    $display("line tests done, %0d register writes, %0d errors", rf_writes, errors);

    // random mixes with backpressure, errors and kills
    rfwr_ready_pct = 60;
    rsp_pct = 70;
    issue_pct = 80;
    test_random(40, 0);
    test_random(40, 1);
    $display("random tests done, %0d register writes, %0d errors", rf_writes, errors);

    $display("reached: %0d spilling segment steps, %0d coalesced and %0d split gathers,",
             cov_spill, cov_coalesced, cov_split);
    $display("  %0d kills, %0d drops, %0d response errors, %0d held writes, %0d contended steps",
             cov_kill, cov_drop, cov_err, cov_held, cov_turns);
    $display("  %0d cycles of response backpressure", cov_stall);
    if (cov_spill == 0 || cov_coalesced == 0 || cov_split == 0 || cov_kill == 0 ||
        cov_drop == 0 || cov_err == 0 || cov_held == 0 || cov_turns == 0 || cov_stall == 0) begin
      $error("a case was not reached");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_lsu_load seed %0d: %0d register writes in %0d cycles", seed, rf_writes,
               cycle);
    end else begin
      $error("FAIL tb_lsu_load seed %0d: %0d errors", seed, errors);
    end
    $finish;
  end

endmodule
