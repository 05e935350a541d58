`timescale 1ns / 1ps

module tb_lsu_issue;
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;

  localparam int unsigned MaxInstr = 48;
  localparam int unsigned Timeout = 20000;
  localparam cvt_lsu_cfg_t Cfg = LsuDefaultCfg;

  // clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // unit ports
  logic                        alloc_valid;
  tag_t                        alloc_slot;
  lsu_slot_t    [LsuSlots-1:0] slot;
  lsu_instr_t   [LsuSlots-1:0] slot_instr;
  vreg_t        [LsuSlots-1:0] mask;
  tag_mask_t                   mask_valid;
  logic                        result_valid;
  result_t                     result;
  logic                        result_ready;
  logic                        fault_valid;
  fault_t                      fault;
  logic                        fault_ready;
  logic                        pmp_valid;
  lsu_pmp_req_t                pmp;
  logic                        pmp_deny;
  lsu_pmp_req_t                pmp_prev;
  tag_mask_t                   ord_clear;
  tag_mask_t                   err_valid;
  elem_idx_t    [LsuSlots-1:0] err_k;
  logic                        req_valid;
  lsu_req_t                    req;
  logic                        req_ready;
  logic                        req_direct;
  logic                        path_empty;
  logic                        lid_wr_valid;
  lsu_req_t                    lid_wr;
  logic         [ MaxLids-1:0] lid_free;
  logic         [         1:0] credit_ret;
  rows_t        [LsuSlots-1:0] rows_closed;
  logic                        rec_valid;
  fault_t                      rec;
  logic                        iss_fault_valid;
  lsu_fault_t                  iss_fault;
  logic                        deny_valid;
  tag_t                        deny_slot;
  elem_idx_t                   deny_k;
  tag_mask_t                   limit_valid;
  evl_t         [LsuSlots-1:0] limit_k;

  cvt_lsu_issue #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .alloc_valid_i    (alloc_valid),
      .alloc_slot_i     (alloc_slot),
      .slot_i           (slot),
      .slot_instr_i     (slot_instr),
      .mask_i           (mask),
      .mask_valid_i     (mask_valid),
      .result_valid_i   (result_valid),
      .result_i         (result),
      .result_ready_o   (result_ready),
      .fault_valid_i    (fault_valid),
      .fault_i          (fault),
      .fault_ready_o    (fault_ready),
      .pmp_valid_o      (pmp_valid),
      .pmp_o            (pmp),
      .pmp_deny_i       (pmp_deny),
      .ord_clear_i      (ord_clear),
      .err_limit_valid_i(err_valid),
      .err_limit_k_i    (err_k),
      .req_valid_o      (req_valid),
      .req_o            (req),
      .req_ready_i      (req_ready),
      .req_direct_i     (req_direct),
      .lid_wr_valid_o   (lid_wr_valid),
      .lid_wr_o         (lid_wr),
      .lid_free_i       (lid_free),
      .seg_credit_ret_i (credit_ret),
      .rows_closed_o    (rows_closed),
      .rec_valid_o      (rec_valid),
      .rec_o            (rec),
      .iss_fault_valid_o(iss_fault_valid),
      .iss_fault_o      (iss_fault),
      .deny_valid_o     (deny_valid),
      .deny_slot_o      (deny_slot),
      .deny_k_o         (deny_k),
      .iss_limit_valid_o(limit_valid),
      .iss_limit_k_o    (limit_k)
  );

  // the store path takes a load straight to the memory port while it is empty
  assign req_direct = path_empty && !req.store;

  // scenario
  int                errors;
  string             scenario;
  int                count;
  lsu_instr_t        t_instr      [MaxInstr];
  vreg_t             t_mask       [MaxInstr];
  logic       [63:0] t_index      [MaxInstr]          [512];
  int                t_kill       [MaxInstr];
  int                t_inject_k   [MaxInstr];
  int                t_inject_at  [MaxInstr];
  int                t_error_req  [MaxInstr];
  int                t_ord        [MaxInstr];
  int                t_late       [MaxInstr];
  int                fault_page   [logic      [51:0]];
  logic       [55:0] deny_lo;
  logic       [55:0] deny_hi;
  logic       [55:0] kill_pa;
  int                kill_inst;
  logic              kill_now;
  logic       [55:0] ord_pa;
  int                ord_inst;
  logic              ord_now;
  int                ready_pct;
  int                result_pct;
  int                split_pct;
  int                lid_max;
  int                lid_fixed;
  int                credit_max;
  int                most_lids;
  int                most_lines;
  logic              full_beats;
  int                first_req;
  int                first_result;
  int                last_req;
  int                stat_bytes;
  int                stat_fields;

  // expected outcome of each instruction
  typedef struct {
    int          k;
    logic        part2;
    logic [63:0] va;
    int          len;
  } part_t;

  typedef struct {
    int          k;
    logic        squash;
    logic [63:0] va;
  } lane_t;

  part_t e_parts        [MaxInstr] [$];
  lane_t e_lanes        [MaxInstr] [$];
  int    e_trans_k      [MaxInstr];
  int    e_pmp_part     [MaxInstr];
  int    seen           [MaxInstr] [logic [64:0]];
  int    last_k         [MaxInstr];
  logic  faulted        [MaxInstr];
  int    iss_faults     [MaxInstr];
  int    iss_fault_k    [MaxInstr];
  logic  iss_fault_p2   [MaxInstr];
  logic  passed         [MaxInstr];
  int    loads_sent     [MaxInstr];
  int    error_k        [MaxInstr];
  int    answer_k       [MaxInstr];
  int    answer_cycle   [MaxInstr];
  int    report_k       [MaxInstr];
  int    report_cycle   [MaxInstr];
  int    inst_of        [LsuSlots];
  int    last_inst;
  int    stat_requests;
  int    stat_coalesced;
  int    stat_split;
  int    stat_denies;
  int    stat_faults;
  int    stat_errors;

  function automatic logic [43:0] ppn_of(logic [51:0] vpn);
    return vpn[43:0] ^ 44'h0_0000_3a5c_1;
  endfunction

  function automatic logic [55:0] pa_of(logic [63:0] va);
    return {ppn_of(va[63:12]), va[11:0]};
  endfunction

  function automatic logic touches_fault(logic [63:0] va, int len);
    return fault_page.exists(va[63:12]) || fault_page.exists((va + 64'(len - 1)) >> 12);
  endfunction

  function automatic logic denied(logic [55:0] pa, int len);
    return (pa < deny_hi) && (pa + 56'(len) > deny_lo);
  endfunction

  function automatic logic seg_active(int i, int n);
    lsu_instr_t ins;
    ins = t_instr[n];
    return (i >= int'(ins.vstart)) && (i < int'(ins.evl)) && (!ins.masked || t_mask[n][i]);
  endfunction

  function automatic logic [63:0] field_va(int n, int i, int f);
    lsu_instr_t ins;
    logic [63:0] s;
    ins = t_instr[n];
    s   = 64'(1) << ins.eew;
    unique case (ins.form)
      FormUnit: return ins.base + 64'(i * (int'(ins.nf) + 1) + f) * s;
      FormStrided: return ins.base + 64'(i) * ins.stride + 64'(f) * s;
      default: return ins.base + t_index[n][i] + 64'(f) * s;
    endcase
  endfunction

  function automatic logic in_list(logic [51:0] list[$], logic [51:0] page);
    foreach (list[i]) if (list[i] == page) return 1'b1;
    return 1'b0;
  endfunction

  // translation lanes, squash point, parts and the first denied part
  task automatic plan(int n);
    lsu_instr_t ins;
    int nf;
    int s;
    logic [51:0] led[$];
    ins = t_instr[n];
    nf  = int'(ins.nf) + 1;
    s   = 1 << ins.eew;
    e_lanes[n].delete();
    e_parts[n].delete();
    e_trans_k[n] = 1 << 30;
    for (int i = 0; i < int'(ins.evl); i++) begin
      if (!seg_active(i, n)) continue;
      for (int f = 0; f < nf; f++) begin
        logic [63:0] va;
        logic lead;
        int k;
        k = i * nf + f;
        va = field_va(n, i, f);
        lead = 1'b1;
        if (ins.form == FormUnit) begin
          lead = 1'b0;
          if (!in_list(led, va[63:12])) begin
            led.push_back(va[63:12]);
            lead = 1'b1;
          end
          if (!in_list(led, 52'((va + 64'(s - 1)) >> 12))) begin
            led.push_back(52'((va + 64'(s - 1)) >> 12));
            lead = 1'b1;
          end
        end
        if (lead) begin
          if (e_trans_k[n] > k && touches_fault(va, s)) begin
            e_trans_k[n] = k;
          end
          e_lanes[n].push_back('{k: k, squash: k >= e_trans_k[n], va: va});
        end
        if (k < e_trans_k[n]) begin
          int first_len;
          first_len = 64 - int'(va[5:0]);
          if (first_len >= s) begin
            e_parts[n].push_back('{k: k, part2: 1'b0, va: va, len: s});
          end else begin
            e_parts[n].push_back('{k: k, part2: 1'b0, va: va, len: first_len});
            e_parts[n].push_back('{k: k, part2: 1'b1, va: va + 64'(first_len),
                                 len: s - first_len});
          end
        end
      end
    end
    // fields of a translated page that lie above the squash point are not performed
    while (e_parts[n].size() > 0 && e_parts[n][$].k >= e_trans_k[n]) begin
      void'(e_parts[n].pop_back());
    end
    e_pmp_part[n] = -1;
    for (int p = 0; p < e_parts[n].size(); p++) begin
      if (denied(pa_of(e_parts[n][p].va), e_parts[n][p].len)) begin
        e_pmp_part[n] = p;
        break;
      end
    end
  endtask

  // drivers
  result_t groups      [       $];
  int      group_inst  [       $];
  int      group_due   [       $];
  int      groups_left [MaxInstr];
  int      groups_sent [MaxInstr];
  logic    planned     [MaxInstr];
  int      alloc_time  [MaxInstr];
  int      cycle;
  int      next_alloc;
  int      next_plan;
  int      next_record;
  int      record_wait;
  logic    slot_busy   [LsuSlots];
  int      lid_due     [ MaxLids];
  int      lid_owner   [ MaxLids];
  int      lid_error   [ MaxLids];
  int      credit_due  [       $];
  int      credits_out;

  task automatic make_groups(int n);
    int l;
    int total;
    l = 0;
    total = 0;
    // with t_late set, each lane has a group of its own and every group after the first
    // waits that many cycles
    while (l < e_lanes[n].size() || total == 0) begin
      result_t beat;
      int take;
      int pos;
      beat = '0;
      beat.tag = tag_t'(n % LsuSlots);
      take = full_beats ? 8 : (t_late[n] > 0) ? 1 : 1 + ($urandom % 8);
      pos = 0;
      while (take > 0 && l < e_lanes[n].size() && pos < 8) begin
        if (!full_beats && $urandom % 100 < 20 && pos < 7) begin
          pos++;
          continue;
        end
        beat.lane[pos].valid = 1'b1;
        beat.lane[pos].idx = elem_idx_t'(e_lanes[n][l].k);
        beat.lane[pos].squash = e_lanes[n][l].squash;
        if (!e_lanes[n][l].squash) begin
          logic [63:0] va;
          logic [63:0] va_last;
          va = e_lanes[n][l].va;
          va_last = va + 64'((1 << t_instr[n].eew) - 1);
          beat.lane[pos].pa = pa_of(va);
          if (va_last[63:12] != va[63:12]) begin
            beat.lane[pos].straddle = 1'b1;
            beat.lane[pos].pa2 = pa_of({va_last[63:12], 12'h000});
          end
        end
        pos++;
        l++;
        take--;
      end
      if (t_late[n] == 0 && $urandom % 100 < split_pct) begin
        result_t low;
        result_t high;
        int cut;
        cut  = 1 + ($urandom % 7);
        low  = beat;
        high = beat;
        for (int j = 0; j < 8; j++) begin
          if (j < cut) high.lane[j] = '0;
          else low.lane[j] = '0;
        end
        groups.push_back(low);
        group_inst.push_back(n);
        group_due.push_back(0);
        groups.push_back(high);
        group_inst.push_back(n);
        group_due.push_back(0);
        total += 2;
      end else begin
        groups.push_back(beat);
        group_inst.push_back(n);
        group_due.push_back(cycle + t_late[n] * total);
        total++;
      end
    end
    if (!full_beats && t_late[n] == 0 && $urandom % 100 < 30) begin
      result_t empty;
      empty = '0;
      empty.tag = tag_t'(n % LsuSlots);
      groups.push_back(empty);
      group_inst.push_back(n);
      group_due.push_back(0);
      total++;
    end
    groups_left[n] = total;
  endtask

  // highest field with a byte in a request
  function automatic int last_field(lsu_req_t r);
    int last;
    last = -1;
    if (r.kind == ReqElem) begin
      for (int p = 0; p < MaxParts; p++) begin
        if (r.part[p].valid) last = int'(r.part[p].k);
      end
    end else begin
      for (int j = 0; j < 64; j++) begin
        if (r.be[j]) last = (int'(r.grp_off) + j) >>> t_instr[inst_of[r.slot]].eew;
      end
    end
    return last;
  endfunction

  // checks on one request
  task automatic check_request(lsu_req_t r);
    int n;
    lsu_instr_t ins;
    int s;
    int nf;
    int first_k;
    logic first_p2;
    int first_j;
    rows_t rows;
    n = inst_of[r.slot];
    ins = t_instr[n];
    s = 1 << ins.eew;
    nf = int'(ins.nf) + 1;
    first_k = 1 << 30;
    first_p2 = 1'b0;
    first_j = -1;
    rows = '0;

    if (n < last_inst) begin
      $error("%s: request of instruction %0d after instruction %0d", scenario, n, last_inst);
      errors++;
    end
    last_inst = n;
    if (r.store != ins.store) begin
      $error("%s: request direction", scenario);
      errors++;
    end
    if (ins.form == FormUnit && r.kind != ((ins.nf == 0) ? ReqLine : ReqSeg)
        || ins.form != FormUnit && r.kind != ReqElem) begin
      $error("%s: request kind %0d for form %0d", scenario, r.kind, ins.form);
      errors++;
    end
    if ((r.rows & rows_closed[r.slot]) != '0) begin
      $error("%s: request of instruction %0d on closed rows %b", scenario, n,
             r.rows & rows_closed[r.slot]);
      errors++;
    end
    if (r.be == '0) begin
      $error("%s: request with no byte", scenario);
      errors++;
    end
    for (int j = 0; j < 64; j++) begin
      if (r.be[j]) begin
        if (first_j < 0) first_j = j;
      end
    end
    begin
      int last_j;
      last_j = first_j;
      for (int j = 0; j < 64; j++) if (r.be[j]) last_j = j;
      if (denied({r.line, 6'(first_j)}, last_j - first_j + 1)) begin
        $error("%s: denied range sent", scenario);
        errors++;
      end
    end

    if (r.kind != ReqElem) begin
      for (int j = 0; j < 64; j++) begin
        if (r.be[j]) begin
          int x;
          int k;
          int i;
          int f;
          logic [63:0] va;
          x  = int'(r.grp_off) + j;
          k  = x >>> ins.eew;
          i  = k / nf;
          f  = k % nf;
          va = ins.base + 64'(x);
          if (x < 0 || !seg_active(i, n)) begin
            $error("%s: line byte %0d of an inactive field %0d", scenario, j, k);
            errors++;
          end
          if (pa_of(va) != {r.line, 6'(j)}) begin
            $error("%s: line byte %0d at %h, expected %h", scenario, j, {r.line, 6'(j)}, pa_of(va));
            errors++;
          end
          seen[n][{k[8:0], pa_of(va)}]++;
          rows[f*(1<<ins.emul)+((i*s)>>6)] = 1'b1;
          if (k < first_k) begin
            first_k  = k;
            first_p2 = (x % s) != 0;
          end
        end
      end
      if (r.kind == ReqSeg) begin
        if (!r.part[0].valid || int'(r.part[0].k) != first_k || int'(r.part[0].off) != first_j
            || int'(r.part[0].seg) != first_k / nf || int'(r.part[0].field) != first_k % nf
            || (r.part[0].skip != 0) != first_p2) begin
          $error("%s: segment part %p, first field %0d at %0d", scenario, r.part[0], first_k,
                 first_j);
          errors++;
        end
      end
    end else begin
      line_be_t be;
      int parts;
      be = '0;
      parts = 0;
      for (int p = 0; p < MaxParts; p++) begin
        if (r.part[p].valid) begin
          int k;
          int len;
          int skip;
          logic [63:0] va;
          parts++;
          if (p > 0 && !r.part[p-1].valid) begin
            $error("%s: parts not packed", scenario);
            errors++;
          end
          k = int'(r.part[p].k);
          skip = int'(r.part[p].skip);
          len = s - skip;
          if (64 - int'(r.part[p].off) < len) len = 64 - int'(r.part[p].off);
          if (!seg_active(
                  k / nf, n
              ) || int'(r.part[p].seg) != k / nf || int'(r.part[p].field) != k % nf) begin
            $error("%s: part %0d of field %0d: seg %0d field %0d", scenario, p, k, r.part[p].seg,
                   r.part[p].field);
            errors++;
          end
          if (p > 0 && skip != 0) begin
            $error("%s: second part of a field not first in its request", scenario);
            errors++;
          end
          if (p > 0 && ins.form == FormIdxUnord && ins.nf == 0 && int'(r.part[p].off) + s > 64)
          begin
            $error("%s: first part of field %0d coalesced behind other fields", scenario, k);
            errors++;
          end
          if (p > 0 && int'(r.part[p].k) <= int'(r.part[p-1].k)) begin
            $error("%s: parts out of field order", scenario);
            errors++;
          end
          if (p > 0 && (ins.form != FormIdxUnord || ins.nf != 0)
              && r.part[p].seg != r.part[0].seg) begin
            $error("%s: request mixes segments in form %0d", scenario, ins.form);
            errors++;
          end
          va = field_va(n, k / nf, k % nf) + 64'(skip);
          for (int b = 0; b < len; b++) begin
            if (pa_of(va + 64'(b)) != {r.line, 6'(int'(r.part[p].off) + b)}) begin
              $error("%s: part byte at %h, expected %h", scenario, {
                     r.line, 6'(int'(r.part[p].off) + b)}, pa_of(va + 64'(b)));
              errors++;
            end
            be[int'(r.part[p].off)+b] = 1'b1;
            seen[n][{k[8:0], pa_of(va+64'(b))}]++;
          end
          rows[int'(r.part[p].field)*(1<<ins.emul)+((int'(r.part[p].seg)*s)>>6)] = 1'b1;
          if (p == 0) begin
            first_k  = k;
            first_p2 = skip != 0;
          end
        end
      end
      if (be != r.be) begin
        $error("%s: byte enables %h, parts give %h", scenario, r.be, be);
        errors++;
      end
      if (parts > 1 && ins.form == FormIdxUnord && ins.nf == 0) stat_coalesced++;
      if (r.part[0].skip != 0) stat_split++;
      if (parts > ((ins.form == FormIdxUnord && ins.nf == 0) ? Cfg.coalesce : MaxParts)) begin
        $error("%s: %0d parts", scenario, parts);
        errors++;
      end
    end
    if ((rows & ~r.rows) != '0) begin
      $error("%s: rows %b miss %b", scenario, r.rows, rows);
      errors++;
    end
    if (int'(r.first_k) != first_k || r.first_part2 != first_p2) begin
      $error("%s: first field %0d/%0b, expected %0d/%0b", scenario, r.first_k, r.first_part2,
             first_k, first_p2);
      errors++;
    end
    if (first_k < last_k[n]) begin
      $error("%s: instruction %0d request at field %0d after field %0d", scenario, n, first_k,
             last_k[n]);
      errors++;
    end
    last_k[n] = first_k;

    // requests leave in field order, so no later one writes a row below this first segment
    for (int row = 0; row < 8 && row < (nf << ins.emul); row++) begin
      if ((row & ((1 << ins.emul) - 1)) < (((first_k / nf) * s) >> 6)) begin
        rows_due[r.slot][row] = 1'b1;
      end
    end
  endtask

  // lowest field that a squash or a deny keeps from being sent
  function automatic int expected_limit(int n);
    int limit;
    limit = e_trans_k[n];
    if (e_pmp_part[n] >= 0 && e_parts[n][e_pmp_part[n]].k < limit) begin
      limit = e_parts[n][e_pmp_part[n]].k;
    end
    return limit;
  endfunction

  // highest field of row r of the destination group
  function automatic int row_last_k(int n, int r);
    lsu_instr_t ins;
    int per_row;
    int f;
    ins = t_instr[n];
    per_row = 64 >> ins.eew;
    f = r >> ins.emul;
    return ((r & ((1 << ins.emul) - 1)) * per_row + per_row - 1) * (int'(ins.nf) + 1) + f;
  endfunction

  // the set of bytes performed against the plan
  task automatic check_instruction(int n);
    int   limit;
    int   expected [logic [64:0]];
    int   optional [logic [64:0]];
    int   performed[logic [64:0]];
    logic relaxed;
    relaxed = (t_kill[n] >= 0) || (t_inject_k[n] >= 0) || (error_k[n] >= 0);
    limit   = e_parts[n].size();
    if (e_pmp_part[n] >= 0) limit = e_pmp_part[n];
    for (int p = 0; p < limit; p++) begin
      logic may;
      if (t_inject_k[n] >= 0 && e_parts[n][p].k >= t_inject_k[n]) break;
      if (error_k[n] >= 0 && e_parts[n][p].k >= error_k[n]) break;
      // the first part of a denied field is sent only if it was offered before the answer
      may = e_pmp_part[n] >= 0 && e_parts[n][p].k == e_parts[n][e_pmp_part[n]].k;
      for (int b = 0; b < e_parts[n][p].len; b++) begin
        if (may) optional[{e_parts[n][p].k[8:0], pa_of(e_parts[n][p].va+64'(b))}]++;
        else expected[{e_parts[n][p].k[8:0], pa_of(e_parts[n][p].va+64'(b))}]++;
      end
    end
    foreach (expected[key]) begin
      if (relaxed && t_kill[n] >= 0) break;
      if (!seen[n].exists(key) || seen[n][key] != expected[key]) begin
        $error("%s: instruction %0d field %0d byte %h performed %0d times, expected %0d", scenario,
               n, key[64:56], key[55:0], seen[n].exists(key) ? seen[n][key] : 0, expected[key]);
        errors++;
        break;
      end
    end
    performed = seen[n];
    foreach (performed[key]) begin
      if (!relaxed && !expected.exists(key) && !optional.exists(key) || performed[key] > 1) begin
        $error("%s: instruction %0d field %0d byte %h performed %0d times, not expected", scenario,
               n, key[64:56], key[55:0], performed[key]);
        errors++;
        break;
      end
    end
    if (!relaxed) begin
      if (e_pmp_part[n] >= 0 && e_parts[n][e_pmp_part[n]].k < e_trans_k[n]) begin
        if (iss_faults[n] != 1 || iss_fault_k[n] != e_parts[n][e_pmp_part[n]].k
            || iss_fault_p2[n] != e_parts[n][e_pmp_part[n]].part2) begin
          $error("%s: instruction %0d PMP fault %0d at %0d/%0b, expected field %0d/%0b", scenario,
                 n, iss_faults[n], iss_fault_k[n], iss_fault_p2[n], e_parts[n][e_pmp_part[n]].k,
                 e_parts[n][e_pmp_part[n]].part2);
          errors++;
        end
      end else if (iss_faults[n] != 0) begin
        $error("%s: instruction %0d unexpected PMP fault at %0d", scenario, n, iss_fault_k[n]);
        errors++;
      end
    end
  endtask

  // one cycle of every driver, sampled before the edge
  int        ord_seen       [LsuSlots];

  tag_mask_t killed_seen;
  rows_t     rows_due       [LsuSlots];
  logic      offer_prev;
  logic      taken_prev;
  logic      direct_prev;
  lsu_req_t  req_prev;
  logic      deny_prev;
  tag_t      deny_slot_prev;
  elem_idx_t deny_k_prev;
  int        empty_pct;

  task automatic drive_cycle();
    int top_field;
    // checks at the edge
    for (int s = 0; s < LsuSlots; s++) begin
      if ((rows_due[s] & ~rows_closed[s]) != '0) begin
        $error("%s: rows %b of slot %0d still open after a request above them left", scenario,
               rows_due[s] & ~rows_closed[s], s);
        errors++;
        rows_due[s] = '0;
      end
    end
    // the store path sees a deny in the cycle before the queue does
    if (iss_fault_valid != deny_prev || (iss_fault_valid && (iss_fault.slot != deny_slot_prev
                                                             || iss_fault.k != deny_k_prev))) begin
      $error("%s: PMP fault not given to the store path a cycle ahead", scenario);
      errors++;
    end
    deny_prev = deny_valid;
    deny_slot_prev = deny_slot;
    deny_k_prev = deny_k;
    if (deny_valid && report_cycle[inst_of[deny_slot]] < 0) begin
      report_cycle[inst_of[deny_slot]] = cycle;
      report_k[inst_of[deny_slot]] = int'(deny_k);
    end

    // A denied range that is exactly one part of one instruction in flight was the check of a
    // request of that part alone, so its field counts as faulted from this cycle.
    if (pmp_deny) begin
      int hits;
      int hit_n;
      int hit_k;
      hits = 0;
      hit_n = 0;
      hit_k = 0;
      for (int s = 0; s < LsuSlots; s++) begin
        int n;
        n = inst_of[s];
        if (!slot_busy[s]) continue;
        foreach (e_parts[n][p]) begin
          if (pa_of(e_parts[n][p].va) == pmp_prev.pa && e_parts[n][p].len == int'(pmp_prev.count))
          begin
            hits++;
            hit_n = n;
            hit_k = e_parts[n][p].k;
            break;
          end
        end
      end
      if (hits == 1 && (answer_k[hit_n] < 0 || hit_k < answer_k[hit_n])) begin
        answer_k[hit_n] = hit_k;
        if (answer_cycle[hit_n] < 0) answer_cycle[hit_n] = cycle;
      end
    end
    if (req_valid && !(offer_prev && !taken_prev && direct_prev)
        && answer_k[inst_of[req.slot]] >= 0 && last_field(req) >= answer_k[inst_of[req.slot]]) begin
      $error("%s: request of instruction %0d up to field %0d offered after a PMP deny at %0d",
             scenario, inst_of[req.slot], last_field(req), answer_k[inst_of[req.slot]]);
      errors++;
    end
    if (pmp_valid && kill_inst >= 0 && pmp.pa == kill_pa) kill_now = 1'b1;
    if (pmp_valid && ord_inst >= 0 && pmp.pa == ord_pa) ord_now = 1'b1;
    if (req_valid && killed_seen[req.slot] && !(offer_prev && !taken_prev && direct_prev)) begin
      $error("%s: request of slot %0d offered after its kill was visible", scenario, req.slot);
      errors++;
    end
    if (offer_prev && !taken_prev && direct_prev && !(req_valid && req == req_prev)) begin
      $error("%s: load offered at the memory port withdrawn or changed", scenario);
      errors++;
    end
    top_field = last_field(req);
    if (req_valid && !(offer_prev && !taken_prev && direct_prev) && err_valid[req.slot]
        && top_field >= int'(err_k[req.slot])) begin
      $error("%s: request of slot %0d up to field %0d offered after a response error at %0d",
             scenario, req.slot, top_field, err_k[req.slot]);
      errors++;
    end
    offer_prev = req_valid;
    taken_prev = req_valid && req_ready;
    direct_prev = req_valid && req_direct;
    req_prev = req;
    if (req_valid && req_ready) begin
      if (ord_seen[req.slot] == 0) begin
        $error("%s: request of slot %0d before its ordering input", scenario, req.slot);
        errors++;
      end
      check_request(req);
      stat_requests++;
      if (first_req < 0) first_req = cycle;
      last_req = cycle;
      stat_bytes += $countones(req.be);
      if (!req.store) begin
        if (!lid_wr_valid || lid_wr != req) begin
          $error("%s: identifier table not written with the request", scenario);
          errors++;
        end
        if (lid_due[req.lid] != 0) begin
          $error("%s: identifier %0d given twice", scenario, req.lid);
          errors++;
        end
        lid_due[req.lid] = (lid_fixed > 0) ? cycle + lid_fixed : cycle + 1 + ($urandom % lid_max);
        lid_owner[req.lid] = inst_of[req.slot];
        lid_error[req.lid] = (loads_sent[inst_of[req.slot]] == t_error_req[inst_of[req.slot]]) ?
            int'(req.first_k) : -1;
        loads_sent[inst_of[req.slot]]++;
        begin
          int busy;
          busy = 0;
          foreach (lid_due[l]) if (lid_due[l] != 0) busy++;
          if (busy > most_lids) most_lids = busy;
        end
        if (req.kind == ReqSeg) begin
          credits_out++;
          if (credits_out > most_lines) most_lines = credits_out;
          credit_due.push_back(cycle + 2 + ($urandom % credit_max));
          if (credits_out > int'(Cfg.rsp_lines)) begin
            $error("%s: %0d segment lines outstanding", scenario, credits_out);
            errors++;
          end
        end
      end
    end else if (lid_wr_valid) begin
      $error("%s: identifier table written without a request", scenario);
      errors++;
    end
    if (iss_fault_valid) begin
      int n;
      n = inst_of[iss_fault.slot];
      stat_faults++;
      iss_faults[n]++;
      iss_fault_k[n]  = int'(iss_fault.k);
      iss_fault_p2[n] = iss_fault.part2;
      if (iss_fault.cause != (t_instr[n].store ? LsuCauseStoreAccess : LsuCauseLoadAccess)
          || iss_fault.tval_valid) begin
        $error("%s: PMP fault cause %0d", scenario, iss_fault.cause);
        errors++;
      end
    end
    // a row closed with a field at or above a squash or a deny has that limit exported
    for (int s = 0; s < LsuSlots; s++) begin
      int   n;
      int   limit;
      logic covered;
      n = inst_of[s];
      if (!slot_busy[s] || t_kill[n] >= 0 || t_inject_k[n] >= 0 || t_error_req[n] >= 0) begin
        continue;
      end
      if (alloc_valid && alloc_slot == tag_t'(s)) continue;
      limit   = expected_limit(n);
      covered = limit_valid[s] && int'(limit_k[s]) <= limit;
      for (int r = 0; r < 8; r++) begin
        if (rows_closed[s][r] && !covered && row_last_k(n, r) >= limit) begin
          $error("%s: row %0d of instruction %0d closed before its limit %0d was exported",
                 scenario, r, n, limit);
          errors++;
          break;
        end
      end
    end

    if (rec_valid) begin
      int n;
      n = inst_of[rec.tag];
      if (rows_closed[rec.tag] != '1) begin
        $error("%s: record of slot %0d passed with rows %b open", scenario, rec.tag,
               ~rows_closed[rec.tag]);
        errors++;
      end
      if (passed[n] || groups_sent[n] != groups_left[n]) begin
        $error("%s: record of instruction %0d passed early or twice", scenario, n);
        errors++;
      end
      passed[n] = 1'b1;
      check_instruction(n);
    end

    // next inputs, applied after the edge
    for (int s = 0; s < LsuSlots; s++) killed_seen[s] = slot[s].killed;
    @(posedge clk);
    #0.1;
    cycle++;
    alloc_valid = 1'b0;
    lid_free = '0;
    credit_ret = '0;

    // the queue learns a response error a cycle after the load path
    for (int s = 0; s < LsuSlots; s++) begin
      if (err_valid[s] && slot_busy[s] && (!slot[s].fault || slot[s].fault_k > err_k[s])) begin
        slot[s].fault   = 1'b1;
        slot[s].fault_k = err_k[s];
      end
    end

    // identifiers and credits come back, and an error response is seen in the cycle after
    for (int l = 0; l < MaxLids; l++) begin
      if (lid_due[l] != 0 && lid_due[l] <= cycle) begin
        lid_free[l] = 1'b1;
        lid_due[l]  = 0;
        if (lid_error[l] >= 0) begin
          int n;
          int s;
          n = lid_owner[l];
          s = n % LsuSlots;
          if (!err_valid[s] || int'(err_k[s]) > lid_error[l]) begin
            err_valid[s] = 1'b1;
            err_k[s]     = elem_idx_t'(lid_error[l]);
          end
          if (error_k[n] < 0 || error_k[n] > lid_error[l]) error_k[n] = lid_error[l];
          lid_error[l] = -1;
          stat_errors++;
        end
      end
    end
    for (int c = 0; c < credit_due.size() && credit_ret < 2; c++) begin
      if (credit_due[c] <= cycle) begin
        credit_ret++;
        credit_due.delete(c);
        credits_out--;
        c--;
      end
    end

    // slots: free after the record has passed and every load has answered
    for (int s = 0; s < LsuSlots; s++) begin
      if (slot_busy[s] && passed[inst_of[s]]) begin
        logic loads;
        loads = 1'b0;
        for (int l = 0; l < MaxLids; l++) begin
          if (lid_due[l] != 0 && lid_owner[l] == inst_of[s]) loads = 1'b1;
        end
        if (!loads) begin
          slot_busy[s] = 1'b0;
          slot[s] = '0;
          ord_clear[s] = 1'b0;
          mask_valid[s] = 1'b0;
        end
      end
    end
    if (next_alloc < count && !slot_busy[next_alloc%LsuSlots]) begin
      int s;
      s = next_alloc % LsuSlots;
      alloc_valid = 1'b1;
      alloc_slot = tag_t'(s);
      slot_instr[s] = t_instr[next_alloc];
      mask[s] = t_instr[next_alloc].masked ? t_mask[next_alloc] : '1;
      mask_valid[s] = 1'b1;
      slot[s] = '0;
      slot[s].valid = 1'b1;
      slot_busy[s] = 1'b1;
      err_valid[s] = 1'b0;
      rows_due[s] = '0;
      inst_of[s] = next_alloc;
      alloc_time[next_alloc] = cycle;
      ord_seen[s] = 0;
      next_alloc++;
    end

    // ordering input, kill and faults of other sources
    for (int s = 0; s < LsuSlots; s++) begin
      int n;
      n = inst_of[s];
      if (!slot_busy[s]) continue;
      if (cycle >= alloc_time[n] + t_ord[n]) ord_clear[s] = 1'b1;
      if (t_kill[n] >= 0 && cycle >= alloc_time[n] + t_kill[n]) slot[s].killed = 1'b1;
      if (kill_now && n == kill_inst) slot[s].killed = 1'b1;
      if (ord_now && n == ord_inst) ord_clear[s] = 1'b1;
      if (t_inject_k[n] >= 0 && cycle == alloc_time[n] + t_inject_at[n]
          && (!slot[s].fault || int'(slot[s].fault_k) > t_inject_k[n])) begin
        slot[s].fault   = 1'b1;
        slot[s].fault_k = elem_idx_t'(t_inject_k[n]);
      end
    end

    // translation: groups of each allocated instruction in order
    if (next_plan < next_alloc && cycle >= alloc_time[next_plan] + 6) begin
      make_groups(next_plan);
      planned[next_plan] = 1'b1;
      next_plan++;
    end

    kill_now  = 1'b0;
    ord_now   = 1'b0;
    req_ready = ($urandom % 100) < ready_pct;
    if (!(offer_prev && !taken_prev && direct_prev)) path_empty = ($urandom % 100) < empty_pct;
    #0.2;
  endtask

  // pmp answer and handshakes seen at the edge
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < LsuSlots; s++) begin
        if (ord_clear[s]) ord_seen[s]++;
      end
      if (iss_fault_valid) begin
        int s;
        s = int'(iss_fault.slot);
        if (!slot[s].fault || slot[s].fault_k > iss_fault.k) begin
          slot[s].fault   <= 1'b1;
          slot[s].fault_k <= iss_fault.k;
        end
      end
    end
  end

  always @(posedge clk) begin
    pmp_deny <= rst_n && pmp_valid && denied(pmp.pa, int'(pmp.count));
    pmp_prev <= pmp;
    if (pmp_deny) stat_denies++;
  end

  // result and record ports
  always @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      fault_valid  <= 1'b0;
    end else begin
      if (result_valid && result_ready) begin
        if (first_result < 0) first_result = cycle;
        groups_sent[group_inst[0]]++;
        void'(groups.pop_front());
        void'(group_inst.pop_front());
        void'(group_due.pop_front());
      end
      if (fault_valid && fault_ready) begin
        next_record++;
      end
      if (!result_valid || result_ready) begin
        result_valid <= 1'b0;
        if (groups.size() > 0 && group_due[0] <= cycle && ($urandom % 100) < result_pct) begin
          result_valid <= 1'b1;
          result       <= groups[0];
        end
      end
      if (!fault_valid || fault_ready) begin
        fault_valid <= 1'b0;
        if (next_record < next_plan && groups_sent[next_record] == groups_left[next_record]
            && ($urandom % 100) < result_pct) begin
          fault_t f;
          int n;
          n = next_record;
          f = '0;
          f.tag = tag_t'(n % LsuSlots);
          if (e_trans_k[n] < (1 << 30)) begin
            f.outcome = OutcomeTrap;
            f.cause = t_instr[n].store ? CauseStorePage : CauseLoadPage;
            f.idx = elem_idx_t'(e_trans_k[n]);
          end
          fault_valid <= 1'b1;
          fault       <= f;
        end
      end
    end
  end

  // scenario plumbing
  task automatic clear_scenario();
    count = 0;
    fault_page.delete();
    deny_lo = '1;
    deny_hi = '1;
    kill_pa = '0;
    kill_inst = -1;
    ord_pa = '0;
    ord_inst = -1;
    ready_pct = 80;
    result_pct = 70;
    split_pct = 20;
    lid_max = 24;
    lid_fixed = 0;
    credit_max = 12;
    empty_pct = 70;
    full_beats = 1'b0;
  endtask

  function automatic lsu_instr_t unit_instr(logic store, logic [2:0] nf, logic [1:0] eew,
                                            logic [1:0] emul, int evl, logic [63:0] base);
    lsu_instr_t ins;
    ins = '0;
    ins.form = FormUnit;
    ins.store = store;
    ins.nf = nf;
    ins.eew = eew;
    ins.emul = emul;
    ins.evl = evl_t'(evl);
    ins.base = base;
    return ins;
  endfunction

  task automatic add(lsu_instr_t ins);
    t_instr[count] = ins;
    t_mask[count] = '1;
    t_kill[count] = -1;
    t_inject_k[count] = -1;
    t_inject_at[count] = 0;
    t_error_req[count] = -1;
    t_ord[count] = 0;
    t_late[count] = 0;
    for (int i = 0; i < 512; i++) t_index[count][i] = 64'(i) << ins.eew;
    count++;
  endtask

  task automatic run(string name);
    int start;
    scenario = name;
    rst_n = 1'b0;
    alloc_valid = 1'b0;
    slot = '0;
    slot_instr = '0;
    mask = '0;
    mask_valid = '0;
    ord_clear = '0;
    err_valid = '0;
    err_k = '0;
    req_ready = 1'b0;
    path_empty = 1'b0;
    direct_prev = 1'b0;
    lid_free = '0;
    credit_ret = '0;
    groups.delete();
    group_inst.delete();
    group_due.delete();
    credit_due.delete();
    credits_out = 0;
    killed_seen = '0;
    kill_now = 1'b0;
    ord_now = 1'b0;
    deny_prev = 1'b0;
    offer_prev = 1'b0;
    taken_prev = 1'b0;
    cycle = 0;
    stat_requests = 0;
    stat_coalesced = 0;
    stat_split = 0;
    stat_denies = 0;
    stat_faults = 0;
    stat_errors = 0;
    stat_bytes = 0;
    most_lids = 0;
    most_lines = 0;
    first_req = -1;
    first_result = -1;
    last_req = 0;
    next_alloc = 0;
    next_plan = 0;
    next_record = 0;
    last_inst = 0;
    for (int s = 0; s < LsuSlots; s++) begin
      slot_busy[s] = 1'b0;
      inst_of[s]   = 0;
      ord_seen[s]  = 0;
      rows_due[s]  = '0;
    end
    for (int l = 0; l < MaxLids; l++) begin
      lid_due[l]   = 0;
      lid_owner[l] = 0;
      lid_error[l] = -1;
    end
    for (int n = 0; n < count; n++) begin
      plan(n);
      seen[n].delete();
      last_k[n] = 0;
      iss_faults[n] = 0;
      iss_fault_k[n] = 0;
      iss_fault_p2[n] = 1'b0;
      passed[n] = 1'b0;
      loads_sent[n] = 0;
      error_k[n] = -1;
      answer_k[n] = -1;
      answer_cycle[n] = -1;
      report_k[n] = -1;
      report_cycle[n] = -1;
      planned[n] = 1'b0;
      groups_left[n] = -1;
      groups_sent[n] = 0;
    end
    repeat (3) @(posedge clk);
    if (req_valid || pmp_valid || rec_valid || lid_wr_valid || iss_fault_valid || result_ready
        || fault_ready) begin
      $error("%s: valid or ready output high in reset", name);
      errors++;
    end
    #0.1;
    rst_n = 1'b1;
    start = errors;
    while (!(next_alloc == count && passed[count-1])) begin
      drive_cycle();
      if (cycle > Timeout) begin
        $error("%s: timeout at instruction %0d (records %0d, groups queued %0d)", name, next_alloc,
               next_record, groups.size());
        errors++;
        break;
      end
    end
    repeat (30) drive_cycle();
    $display(
        "%s %s: %0d instructions, %0d cycles, %0d requests (%0d coalesced, %0d second parts), %0d denied checks, %0d faults, %0d response errors",
        (errors == start) ? "pass" : "FAIL", name, count, cycle, stat_requests, stat_coalesced,
        stat_split, stat_denies, stat_faults, stat_errors);
  endtask

  // scenarios
  task automatic line_aligned();
    clear_scenario();
    add(unit_instr(1'b0, 3'd0, 2'd0, 2'd3, 512, 64'h0000_0000_0001_0000));
    add(unit_instr(1'b1, 3'd0, 2'd3, 2'd3, 64, 64'h0000_0000_0002_0000));
    add(unit_instr(1'b0, 3'd0, 2'd2, 2'd3, 128, 64'h0000_0000_0003_0200));
    add(unit_instr(1'b0, 3'd0, 2'd1, 2'd0, 32, 64'h0000_0000_0003_0000));
    run("line aligned");
  endtask

  task automatic line_misaligned();
    clear_scenario();
    add(unit_instr(1'b0, 3'd0, 2'd0, 2'd3, 512, 64'h0000_0000_0002_0003));
    add(unit_instr(1'b1, 3'd0, 2'd3, 2'd3, 64, 64'h0000_0000_0003_0003));
    add(unit_instr(1'b0, 3'd0, 2'd3, 2'd3, 64, 64'h0000_0000_0004_0ff3));
    t_instr[count-1].vstart = 9'd5;
    add(unit_instr(1'b0, 3'd0, 2'd2, 2'd2, 60, 64'h0000_0000_0005_0f81));
    t_instr[count-1].masked = 1'b1;
    t_mask[count-1] = {16{32'hf0f0_3c5a}};
    run("line misaligned");
  endtask

  task automatic segment_runs();
    clear_scenario();
    add(unit_instr(1'b0, 3'd1, 2'd0, 2'd2, 256, 64'h0000_0000_0006_0000));
    add(unit_instr(1'b1, 3'd2, 2'd2, 2'd1, 32, 64'h0000_0000_0006_1005));
    add(unit_instr(1'b0, 3'd7, 2'd0, 2'd0, 64, 64'h0000_0000_0006_2ff1));
    t_instr[count-1].masked = 1'b1;
    t_mask[count-1] = {8{64'h5a5a_ffff_0000_1234}};
    add(unit_instr(1'b0, 3'd3, 2'd3, 2'd1, 16, 64'h0000_0000_0006_4fc4));
    t_instr[count-1].vstart = 9'd2;
    run("segment runs");
  endtask

  task automatic straddle_squash();
    clear_scenario();
    // field 2 straddles into a faulting page; its first part must not be performed
    add(unit_instr(1'b1, 3'd0, 2'd3, 2'd3, 64, 64'h0000_0000_0007_0fec));
    fault_page[52'h0_0000_0000_0071] = 1;
    // the same with the straddling field masked off
    add(unit_instr(1'b0, 3'd0, 2'd3, 2'd3, 64, 64'h0000_0000_0008_0fec));
    t_instr[count-1].masked = 1'b1;
    t_mask[count-1] = ~(vreg_t'(1) << 2);
    fault_page[52'h0_0000_0000_0081] = 1;
    // segment run straddling into a good page
    add(unit_instr(1'b0, 3'd2, 2'd1, 2'd1, 40, 64'h0000_0000_0009_0fe1));
    run("straddling leaders");
  endtask

  task automatic gathers();
    lsu_instr_t ins;
    int perm[8] = '{3, 0, 1, 2, 7, 4, 5, 6};
    clear_scenario();
    ins = '0;
    ins.form = FormIdxUnord;
    ins.eew = 2'd2;
    ins.emul = 2'd3;
    ins.idx_eew = 2'd2;
    ins.idx_emul = 2'd3;
    ins.evl = evl_t'(128);
    ins.base = 64'h0000_0000_000a_0000;
    add(ins);
    for (int i = 0; i < 128; i++) t_index[count-1][i] = 64'((i / 8) * 64 + perm[i%8] * 4);
    add(ins);
    t_instr[count-1].masked = 1'b1;
    t_mask[count-1] = {16{32'h7bde_f7bd}};
    for (int i = 0; i < 128; i++) t_index[count-1][i] = 64'((i / 8) * 64 + ((i % 3) * 4));
    add(ins);
    t_instr[count-1].store = 1'b1;
    for (int i = 0; i < 128; i++) t_index[count-1][i] = 64'((i / 5) * 64 + 61 - (i % 5) * 8);
    ins.form = FormIdxOrd;
    add(ins);
    for (int i = 0; i < 128; i++) t_index[count-1][i] = 64'((i / 8) * 64 + perm[i%8] * 4);
    ins.form = FormIdxUnord;
    ins.nf   = 3'd1;
    ins.emul = 2'd2;
    ins.evl  = evl_t'(64);
    add(ins);
    for (int i = 0; i < 64; i++) t_index[count-1][i] = 64'(i * 8 + 4 * (i % 2));
    run("coalesced gathers");

    // every eighth field crosses into the next line
    clear_scenario();
    ins.form = FormIdxUnord;
    ins.nf   = 3'd0;
    ins.emul = 2'd3;
    ins.evl  = evl_t'(128);
    ins.base = 64'h0000_0000_000a_8000;
    add(ins);
    for (int i = 0; i < 128; i++) t_index[count-1][i] = 64'((i / 8) * 64 + (i % 8) * 8 + 6);
    add(ins);
    t_instr[count-1].store = 1'b1;
    for (int i = 0; i < 128; i++) t_index[count-1][i] = 64'((i / 8) * 64 + (i % 8) * 8 + 6);
    run("coalesced gathers across lines");
  endtask

  task automatic line_splits();
    lsu_instr_t ins;
    clear_scenario();
    ins = '0;
    ins.form = FormStrided;
    ins.eew = 2'd3;
    ins.emul = 2'd3;
    ins.evl = evl_t'(64);
    ins.base = 64'h0000_0000_000b_0f00;
    ins.stride = 64'd61;
    add(ins);
    ins.store = 1'b1;
    ins.nf = 3'd2;
    ins.emul = 2'd1;
    ins.evl = evl_t'(16);
    ins.stride = -64'sd300;
    ins.base = 64'h0000_0000_000c_1003;
    add(ins);
    ins.store = 1'b0;
    ins.nf = 3'd0;
    ins.eew = 2'd2;
    ins.stride = 64'd4094;
    ins.evl = evl_t'(64);
    ins.emul = 2'd3;
    ins.base = 64'h0000_0000_000d_0ffe;
    add(ins);
    run("line splits");
  endtask

  task automatic pmp_denies();
    lsu_instr_t ins;
    int perm[8] = '{3, 0, 1, 2, 7, 4, 5, 6};
    clear_scenario();
    ins = '0;
    ins.form = FormIdxUnord;
    ins.eew = 2'd2;
    ins.emul = 2'd3;
    ins.evl = evl_t'(64);
    ins.base = 64'h0000_0000_000e_0000;
    add(ins);
    // a hole between the parts of one coalesced request: replayed, no fault
    for (int i = 0; i < 64; i++) t_index[count-1][i] = 64'((i / 8) * 64 + perm[i%8] * 8);
    deny_lo = pa_of(64'h0000_0000_000e_0084);
    deny_hi = deny_lo + 56'd4;
    run("pmp replay without fault");

    clear_scenario();
    add(ins);
    for (int i = 0; i < 64; i++) t_index[count-1][i] = 64'((i / 8) * 64 + perm[i%8] * 8);
    deny_lo = pa_of(64'h0000_0000_000e_0092);
    deny_hi = deny_lo + 56'd2;
    add(unit_instr(1'b0, 3'd0, 2'd0, 2'd3, 512, 64'h0000_0000_000f_0000));
    run("pmp replay with fault");

    clear_scenario();
    add(unit_instr(1'b1, 3'd0, 2'd3, 2'd3, 64, 64'h0000_0000_0010_0003));
    deny_lo = pa_of(64'h0000_0000_0010_0080);
    deny_hi = deny_lo + 56'd64;
    add(unit_instr(1'b0, 3'd1, 2'd2, 2'd2, 64, 64'h0000_0000_0011_0000));
    run("pmp deny on a line split");

    clear_scenario();
    ins.form = FormStrided;
    ins.eew = 2'd3;
    ins.evl = evl_t'(32);
    ins.stride = 64'd125;
    ins.base = 64'h0000_0000_0012_0000;
    add(ins);
    deny_lo = pa_of(64'h0000_0000_0012_0080);
    deny_hi = deny_lo + 56'd8;
    run("pmp deny on a second part");
  endtask

  // A hole in the middle of a line of narrow fields makes the line request replay field by
  // field. The second and third runs start the replayed line with the second part of a field.
  task automatic pmp_narrow_fields();
    clear_scenario();
    add(unit_instr(1'b0, 3'd0, 2'd0, 2'd3, 128, 64'h0000_0000_0056_0000));
    deny_lo = pa_of(64'h0000_0000_0056_0021);
    deny_hi = deny_lo + 56'd1;
    run("pmp deny in a line of 8-bit fields");

    clear_scenario();
    add(unit_instr(1'b0, 3'd1, 2'd1, 2'd1, 40, 64'h0000_0000_0057_0001));
    deny_lo = pa_of(64'h0000_0000_0057_0059);
    deny_hi = deny_lo + 56'd2;
    run("pmp deny in a segment line of 16-bit fields");

    clear_scenario();
    add(unit_instr(1'b1, 3'd0, 2'd2, 2'd3, 32, 64'h0000_0000_0058_0002));
    deny_lo = pa_of(64'h0000_0000_0058_0052);
    deny_hi = deny_lo + 56'd4;
    run("pmp deny in a line of 32-bit fields");
  endtask

  // The deny of field k is reported in the cycle of its first answer, and no byte of field k
  // or above is sent.
  task automatic check_deny_prompt(int n, int k);
    if (answer_cycle[n] < 0 || answer_k[n] != k) begin
      $error("%s: no deny answered at field %0d", scenario, k);
      errors++;
    end else if (report_cycle[n] != answer_cycle[n] || report_k[n] != k) begin
      $error("%s: deny at field %0d answered in cycle %0d, reported in cycle %0d at field %0d",
             scenario, k, answer_cycle[n], report_cycle[n], report_k[n]);
      errors++;
    end
    foreach (seen[n][key]) begin
      if (int'(key[64:56]) >= k) begin
        $error("%s: field %0d of instruction %0d sent", scenario, key[64:56], n);
        errors++;
        break;
      end
    end
  endtask

  // settings of the deny cases, with every port ready
  task automatic deny_case();
    clear_scenario();
    ready_pct = 100;
    result_pct = 100;
    split_pct = 0;
    empty_pct = 100;
  endtask

  // The ordering input of instruction n rises a number of cycles after allocation, or with no
  // count given in the cycle after its range at va is first checked. The request of that
  // range can then leave the second stage exactly when the part behind it gets its first
  // answer.
  task automatic hold_order(int n, int cycles, logic [63:0] va);
    t_ord[n] = (cycles > 0) ? cycles : 1 << 30;
    if (cycles == 0) begin
      ord_inst = n;
      ord_pa   = pa_of(va);
    end
  endtask

  // The request holding the first part of a field waits in the second stage, for the
  // ordering input or for a load identifier, while the second part waits alone in the first
  // stage and is denied at every check.
  task automatic pmp_deny_while_waiting();
    lsu_instr_t ins;
    ins = '0;
    ins.form = FormStrided;
    ins.eew = 2'd3;
    ins.evl = evl_t'(1);
    ins.stride = 64'd64;
    for (int r = 0; r < 2; r++) begin
      deny_case();
      ins.base = 64'h0000_0000_0070_003c + 64'(r << 12);
      add(ins);
      hold_order(0, (r == 0) ? 60 : 0, ins.base);
      add(unit_instr(1'b0, 3'd0, 2'd3, 2'd0, 8, 64'h0000_0000_0079_0000));
      deny_lo = pa_of(ins.base + 64'd4);
      deny_hi = deny_lo + 56'd4;
      run((r == 0) ? "pmp deny of a second part, load waiting for the ordering input" :
              "pmp deny of a second part, load ordered in the cycle of the answer");
      check_deny_prompt(0, 0);
    end

    deny_case();
    ins.store = 1'b1;
    ins.base = 64'h0000_0000_0072_003c;
    add(ins);
    hold_order(0, 0, ins.base);
    deny_lo = pa_of(64'h0000_0000_0072_0040);
    deny_hi = deny_lo + 56'd4;
    run("pmp deny of a second part, store ordered in the cycle of the answer");
    check_deny_prompt(0, 0);

    deny_case();
    full_beats = 1'b1;
    lid_fixed = 40;
    ins.store = 1'b0;
    ins.emul = 2'd3;
    ins.evl = evl_t'(64);
    ins.base = 64'h0000_0000_0073_003c;
    add(ins);
    deny_lo = pa_of(64'h0000_0000_0073_0440);
    deny_hi = deny_lo + 56'd4;
    run("pmp deny of a second part, load waiting for an identifier");
    check_deny_prompt(0, 16);

    // the waiting request also holds fields below the denied one, which are sent on replay
    deny_case();
    add(unit_instr(1'b0, 3'd0, 2'd3, 2'd0, 8, 64'h0000_0000_0074_0004));
    hold_order(0, 0, 64'h0000_0000_0074_0004);
    deny_lo = pa_of(64'h0000_0000_0074_0040);
    deny_hi = deny_lo + 56'd4;
    run("pmp deny of a second part, line of eight fields ordered in the cycle of the answer");
    check_deny_prompt(0, 7);

    deny_case();
    full_beats = 1'b1;
    ins = '0;
    ins.form = FormStrided;
    ins.nf = 3'd1;
    ins.eew = 2'd2;
    ins.evl = evl_t'(4);
    ins.stride = 64'd256;
    ins.base = 64'h0000_0000_0075_003a;
    add(ins);
    hold_order(0, 0, ins.base);
    deny_lo = pa_of(64'h0000_0000_0075_0040);
    deny_hi = deny_lo + 56'd2;
    run("pmp deny of a second part, segment of two fields ordered in the cycle of the answer");
    check_deny_prompt(0, 1);

    // the slot is killed in the cycle of the first answer
    deny_case();
    ins = '0;
    ins.form = FormStrided;
    ins.eew = 2'd3;
    ins.evl = evl_t'(1);
    ins.stride = 64'd64;
    ins.base = 64'h0000_0000_0076_003c;
    add(ins);
    t_ord[count-1] = 60;
    t_kill[count-1] = 1 << 30;
    kill_inst = count - 1;
    kill_pa = pa_of(64'h0000_0000_0076_0040);
    add(unit_instr(1'b0, 3'd0, 2'd3, 2'd0, 8, 64'h0000_0000_0077_0000));
    deny_lo = kill_pa;
    deny_hi = deny_lo + 56'd4;
    run("pmp deny of a second part in the cycle of a kill");
    if (answer_cycle[0] < 0 || iss_faults[0] != 0 || report_cycle[0] >= 0 || seen[0].size() != 0)
    begin
      $error("%s: killed instruction answered in cycle %0d, %0d faults, %0d bytes sent", scenario,
             answer_cycle[0], iss_faults[0], seen[0].size());
      errors++;
    end
  endtask

  // slow memory: every identifier and every segment credit in use
  task automatic exhaustion();
    lsu_instr_t ins;
    clear_scenario();
    ready_pct = 100;
    result_pct = 100;
    lid_max = 120;
    credit_max = 60;
    add(unit_instr(1'b0, 3'd1, 2'd0, 2'd2, 256, 64'h0000_0000_0050_0000));
    add(unit_instr(1'b0, 3'd3, 2'd2, 2'd1, 32, 64'h0000_0000_0051_0008));
    ins = '0;
    ins.form = FormStrided;
    ins.eew = 2'd3;
    ins.emul = 2'd3;
    ins.evl = evl_t'(64);
    ins.stride = 64'd192;
    ins.base = 64'h0000_0000_0052_0000;
    add(ins);
    add(unit_instr(1'b1, 3'd0, 2'd3, 2'd3, 64, 64'h0000_0000_0055_0000));
    run("identifiers and segment credits exhausted");
    $display("most identifiers in use %0d, most segment lines %0d", most_lids, most_lines);
    if (most_lids != int'(Cfg.load_ids) || most_lines != int'(Cfg.rsp_lines)) begin
      $error("identifiers or segment credits not exhausted");
      errors++;
    end
  endtask

  // a kill while a denied request is being replayed
  task automatic kill_in_replay();
    lsu_instr_t ins;
    clear_scenario();
    ins = '0;
    ins.form = FormIdxUnord;
    ins.eew = 2'd2;
    ins.emul = 2'd3;
    ins.evl = evl_t'(64);
    ins.base = 64'h0000_0000_0060_0000;
    for (int n = 0; n < 4; n++) begin
      add(ins);
      for (int i = 0; i < 64; i++) t_index[count-1][i] = 64'((i / 8) * 64 + (7 - i % 8) * 8);
      t_kill[count-1] = (n == 1) ? 14 + ($urandom % 8) : -1;
    end
    deny_lo = pa_of(64'h0000_0000_0060_0004);
    deny_hi = pa_of(64'h0000_0000_0060_0008);
    run("kill during replay");
  endtask

  task automatic order_and_kill();
    clear_scenario();
    add(unit_instr(1'b0, 3'd0, 2'd0, 2'd3, 512, 64'h0000_0000_0013_0000));
    t_ord[count-1] = 40;
    add(unit_instr(1'b1, 3'd0, 2'd3, 2'd3, 64, 64'h0000_0000_0014_0000));
    t_ord[count-1] = 60;
    add(unit_instr(1'b0, 3'd0, 2'd3, 2'd3, 64, 64'h0000_0000_0015_0000));
    t_kill[count-1] = 12;
    add(unit_instr(1'b0, 3'd1, 2'd0, 2'd2, 256, 64'h0000_0000_0016_0000));
    t_kill[count-1] = 0;
    add(unit_instr(1'b0, 3'd0, 2'd0, 2'd3, 512, 64'h0000_0000_0017_0010));
    t_inject_k[count-1]  = 200;
    t_inject_at[count-1] = 14;
    run("ordering gate, kills and faults of other sources");
  endtask

  // A load killed while it waits for an ordering input that never rises is dropped, so its
  // record passes and the next instruction runs.
  task automatic kill_before_order();
    clear_scenario();
    add(unit_instr(1'b0, 3'd0, 2'd3, 2'd3, 64, 64'h0000_0000_0018_0000));
    t_ord[count-1]  = 1 << 30;
    t_kill[count-1] = 24;
    add(unit_instr(1'b0, 3'd0, 2'd3, 2'd3, 64, 64'h0000_0000_0019_0000));
    run("kill while waiting for the ordering input");
  endtask

  // The second page's leader straddles and faults, and its result comes long after the
  // first page's. The last line of the first page waits for it and is cut below it.
  task automatic late_straddle_fault();
    clear_scenario();
    add(unit_instr(1'b1, 3'd0, 2'd3, 2'd3, 64, 64'h0000_0000_001a_0fec));
    fault_page[52'h0_0000_0000_01a1] = 1;
    t_late[count-1] = 20;
    add(unit_instr(1'b0, 3'd0, 2'd3, 2'd3, 64, 64'h0000_0000_001b_0fec));
    fault_page[52'h0_0000_0000_01b1] = 1;
    t_late[count-1] = 20;
    add(unit_instr(1'b1, 3'd0, 2'd3, 2'd3, 64, 64'h0000_0000_001c_0fec));
    t_late[count-1] = 20;
    run("late straddling leader");
  endtask

  // A load answered with an error stops its instruction's requests from the cycle after the
  // response. Here the memory takes every load at once and answers it a cycle later, so the
  // line after the error still leaves in the response cycle and the next one must not.
  task automatic response_errors();
    lsu_instr_t ins;
    clear_scenario();
    ready_pct  = 100;
    result_pct = 100;
    split_pct  = 0;
    empty_pct  = 100;
    lid_fixed  = 2;
    full_beats = 1'b1;
    add(unit_instr(1'b0, 3'd0, 2'd1, 2'd3, 256, 64'h0000_0000_0021_0000));
    t_error_req[count-1] = 3;
    add(unit_instr(1'b0, 3'd0, 2'd1, 2'd3, 256, 64'h0000_0000_0022_0000));
    run("response error on the fourth line");
    $display("lines sent of the instruction with the error: %0d of 8", loads_sent[0]);

    clear_scenario();
    ready_pct  = 100;
    result_pct = 100;
    split_pct  = 0;
    lid_fixed  = 2;
    full_beats = 1'b1;
    add(unit_instr(1'b0, 3'd2, 2'd0, 2'd0, 64, 64'h0000_0000_0023_0000));
    t_error_req[count-1] = 1;
    ins = '0;
    ins.form = FormStrided;
    ins.eew = 2'd3;
    ins.emul = 2'd3;
    ins.evl = evl_t'(64);
    ins.stride = 64'd72;
    ins.base = 64'h0000_0000_0024_0000;
    add(ins);
    t_error_req[count-1] = 5;
    ins.form = FormIdxUnord;
    ins.base = 64'h0000_0000_0025_0000;
    add(ins);
    for (int i = 0; i < 64; i++) t_index[count-1][i] = 64'((i / 4) * 64 + (i % 4) * 8);
    t_error_req[count-1] = 2;
    run("response errors on segment lines and element requests");
  endtask

  task automatic random_mix(int rounds, int error_pct = 0);
    clear_scenario();
    ready_pct  = 60;
    result_pct = 60;
    split_pct  = 30;
    for (int n = 0; n < rounds; n++) begin
      lsu_instr_t ins;
      int s;
      int regs;
      ins = '0;
      ins.form = lsu_form_e'($urandom % 4);
      ins.store = $urandom % 2;
      ins.eew = 2'($urandom % 4);
      s = 1 << ins.eew;
      ins.nf = ($urandom % 3 == 0) ? 3'($urandom % 8) : 3'd0;
      regs = 8 / (int'(ins.nf) + 1);
      ins.emul = (regs >= 8) ? 2'($urandom % 4) : (regs >= 4) ? 2'($urandom % 3) :
          (regs >= 2) ? 2'($urandom % 2) : 2'd0;
      ins.evl = evl_t'($urandom % ((64 * (1 << ins.emul)) / s + 1));
      ins.vstart = elem_idx_t'(($urandom % 4 == 0) ? $urandom % 8 : 0);
      ins.masked = $urandom % 2;
      ins.base = {44'h0, 8'(n + 32), 12'($urandom)};
      ins.stride = 64'($signed(($urandom % 400) - 200));
      add(ins);
      t_mask[count-1] = {
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      };
      for (int i = 0; i < 512; i++) begin
        t_index[count-1][i] = ($urandom % 2) ? 64'($urandom % 4096) : 64'(i * s + $urandom % 3);
      end
      if ($urandom % 6 == 0) t_kill[count-1] = $urandom % 30;
      if ($urandom % 6 == 0) begin
        t_inject_k[count-1]  = $urandom % 64;
        t_inject_at[count-1] = $urandom % 30;
      end
      if (error_pct > 0 && !ins.store && $urandom % 100 < error_pct) begin
        t_error_req[count-1] = $urandom % 4;
      end
      t_ord[count-1] = $urandom % 20;
      if ($urandom % 5 == 0) fault_page[52'(n+33)] = 1;
    end
    deny_lo = {ppn_of(52'd40), 12'h100};
    deny_hi = deny_lo + 56'd40;
    run((error_pct > 0) ? "random mix with response errors" : "random mix");
  endtask

  // issue alone, every port ready: line requests and coalesced fields a cycle
  task automatic throughput();
    lsu_instr_t ins;
    real rate;
    clear_scenario();
    ready_pct = 100;
    result_pct = 100;
    split_pct = 0;
    lid_max = 4;
    for (int n = 0; n < 16; n++) begin
      add(unit_instr(1'b0, 3'd0, 2'd3, 2'd3, 64, 64'h0000_0000_0020_0000 + 64'(n * 512)));
    end
    run("line throughput, aligned");
    $display("first line request offered %0d cycles after the first result group was taken",
             first_req - first_result - 1);
    if (first_req - first_result - 1 > 1) begin
      $error("issue latency above 1 cycle");
      errors++;
    end
    rate = real'(stat_bytes) / real'(last_req - first_req + 1);
    $display("line path: %0.1f bytes a cycle", rate);
    if (rate < 56.0) begin
      $error("line path below 56 bytes a cycle");
      errors++;
    end

    clear_scenario();
    ready_pct = 100;
    result_pct = 100;
    split_pct = 0;
    lid_max = 4;
    for (int n = 0; n < 16; n++) begin
      add(unit_instr(1'b1, 3'd0, 2'd0, 2'd3, 512, 64'h0000_0000_0030_0003 + 64'(n * 512)));
    end
    run("line throughput, misaligned");
    rate = real'(stat_bytes) / real'(last_req - first_req + 1);
    $display("line path, misaligned: %0.1f bytes a cycle", rate);
    if (rate < 50.0) begin
      $error("misaligned line path below 50 bytes a cycle");
      errors++;
    end

    clear_scenario();
    ready_pct = 100;
    result_pct = 100;
    split_pct = 0;
    lid_max = 4;
    full_beats = 1'b1;
    ins = '0;
    ins.form = FormIdxUnord;
    ins.eew = 2'd3;
    ins.emul = 2'd3;
    ins.evl = evl_t'(64);
    for (int n = 0; n < 16; n++) begin
      ins.base = 64'h0000_0000_0040_0000 + 64'(n * 4096);
      add(ins);
      for (int i = 0; i < 64; i++) t_index[count-1][i] = 64'((i / 8) * 64 + ((i * 3) % 8) * 8);
    end
    run("coalesced throughput");
    rate = real'(16 * 64) / real'(last_req - first_req + 1);
    $display("coalesced gather: %0.2f fields a cycle", rate);
    if (rate < 6.0) begin
      $error("coalesced gather below 6 fields a cycle");
      errors++;
    end
  endtask

  initial begin
    int seed;
    errors = 0;
    rst_n = 1'b0;
    result_valid = 1'b0;
    fault_valid = 1'b0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    line_aligned();
    line_misaligned();
    segment_runs();
    straddle_squash();
    gathers();
    line_splits();
    pmp_denies();
    pmp_narrow_fields();
    pmp_deny_while_waiting();
    order_and_kill();
    exhaustion();
    kill_in_replay();
    kill_before_order();
    late_straddle_fault();
    random_mix(24);
    random_mix(24);
    response_errors();
    random_mix(24, 60);
    random_mix(24, 60);
    throughput();
    if (errors == 0) $display("PASS tb_lsu_issue");
    else $display("FAIL tb_lsu_issue: %0d errors", errors);
    $finish;
  end

endmodule
