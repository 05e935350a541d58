module cvt_lsu_load
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter cvt_lsu_cfg_t Cfg = LsuDefaultCfg,
    parameter type instr_t = cvt_lsu_pkg::lsu_instr_t,
    parameter type mem_rsp_t = cvt_lsu_pkg::lsu_mem_rsp_t,
    parameter type rfwr_t = cvt_lsu_pkg::lsu_rfwr_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     alloc_valid_i,
    input tag_t                     alloc_slot_i,
    input tag_t                     head_i,
    input lsu_slot_t [LsuSlots-1:0] slot_i,
    input instr_t    [LsuSlots-1:0] slot_instr_i,
    input vreg_t     [LsuSlots-1:0] mask_i,
    input tag_mask_t                mask_valid_i,

    input  logic     mem_rsp_valid_i,
    input  mem_rsp_t mem_rsp_i,
    output logic     mem_rsp_ready_o,

    input  logic                     lid_wr_valid_i,
    input  lsu_req_t                 lid_wr_i,
    output logic      [ MaxLids-1:0] lid_free_o,
    output logic      [         1:0] seg_credit_ret_o,
    input  rows_t     [LsuSlots-1:0] rows_closed_i,
    input  logic                     lid_drop_valid_i,
    input  lid_t                     lid_drop_i,
    input  tag_mask_t                limit_valid_i,
    input  evl_t      [LsuSlots-1:0] limit_k_i,

    output logic     [NumBanks-1:0] buf_wr_en_o,
    output tag_t     [NumBanks-1:0] buf_wr_slot_o,
    output vreg_t    [NumBanks-1:0] buf_wr_data_o,
    output vreg_be_t [NumBanks-1:0] buf_wr_be_o,
    output logic                    buf_rd_en_o,
    output tag_t                    buf_rd_slot_o,
    output reg_idx_t                buf_rd_row_o,
    input  vreg_t                   buf_rd_data_i,

    output logic  rfwr_valid_o,
    output rfwr_t rfwr_o,
    input  logic  rfwr_ready_i,

    output logic       ld_fault_valid_o,
    output lsu_fault_t ld_fault_o,
    output tag_mask_t  ld_idle_o,

    output logic                     rsp_err_valid_o,
    output tag_t                     rsp_err_slot_o,
    output elem_idx_t                rsp_err_k_o,
    output tag_mask_t                err_limit_valid_o,
    output elem_idx_t [LsuSlots-1:0] err_limit_k_o
);

  localparam int unsigned LoadIds = Cfg.load_ids;
  localparam int unsigned RspLines = Cfg.rsp_lines;
  localparam int unsigned RingW = RspLines > 1 ? $clog2(RspLines) : 1;
  localparam int unsigned CountW = $clog2(LoadIds + RspLines + 1);
  localparam int unsigned WinBytes = 2 * LineBytes;
  localparam int unsigned WinOffW = $clog2(WinBytes);
  localparam int unsigned SegOffW = WinOffW + 2;

  typedef logic [RingW-1:0] ring_idx_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic signed [SegOffW-1:0] seg_off_t;

  typedef struct packed {
    logic                valid;
    logic [LineOffW-1:0] off;
    logic [2:0]          skip;
    elem_idx_t           seg;
    logic [2:0]          field;
  } part_t;

  typedef struct packed {
    tag_t                 slot;
    lsu_req_kind_e        kind;
    line_be_t             be;
    rows_t                rows;
    grp_off_t             grp_off;
    part_t [MaxParts-1:0] part;
    elem_idx_t            first_k;
    logic                 first_part2;
    ring_idx_t            ring;
  } lid_entry_t;

  typedef struct packed {
    tag_t     slot;
    line_be_t be;
    rows_t    rows;
    grp_off_t grp_off;
    part_t    part;
  } ring_ctl_t;

  typedef struct packed {
    lid_t       lid;
    line_data_t data;
    logic       err;
  } rsp_entry_t;

  // identifier table
  logic       [LoadIds-1:0] lid_valid_q;
  lid_entry_t [LoadIds-1:0] lid_tab_q;
  lid_entry_t               lid_new;

  always_comb begin
    lid_new.slot = lid_wr_i.slot;
    lid_new.kind = lid_wr_i.kind;
    lid_new.be = lid_wr_i.be;
    lid_new.rows = lid_wr_i.rows;
    lid_new.grp_off = lid_wr_i.grp_off;
    for (int n = 0; n < MaxParts; n++) begin
      lid_new.part[n] = '{
          valid: lid_wr_i.part[n].valid,
          off: lid_wr_i.part[n].off,
          skip: lid_wr_i.part[n].skip,
          seg: lid_wr_i.part[n].seg,
          field: lid_wr_i.part[n].field
      };
    end
    lid_new.first_k = lid_wr_i.first_k;
    lid_new.first_part2 = lid_wr_i.first_part2;
    lid_new.ring = '0;
  end

  // response queue with a registered ready
  //
  // A response that finds the queue empty goes to the unpack in the cycle it is taken, and
  // is stored only when the unpack does not take it.
  rsp_entry_t [1:0] rsp_q;
  logic       [1:0] rsp_valid_q;
  logic             rsp_ready_q;
  logic             rsp_accept;
  logic             rsp_pop;
  rsp_entry_t       incoming;

  assign mem_rsp_ready_o = rsp_ready_q;
  assign rsp_accept = mem_rsp_valid_i && rsp_ready_q;
  assign incoming = '{lid: mem_rsp_i.lid, data: mem_rsp_i.data, err: mem_rsp_i.err};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
      rsp_ready_q <= 1'b0;
    end else begin
      logic [1:0] valid;
      valid = rsp_valid_q;
      if (rsp_accept) begin
        valid = {valid[0], 1'b1};
      end
      if (rsp_pop) begin
        valid = {1'b0, valid[1]};
      end
      rsp_valid_q <= valid;
      rsp_ready_q <= !valid[1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_pop && rsp_valid_q[1]) begin
      rsp_q[0] <= rsp_q[1];
    end else if (rsp_accept && (rsp_pop == rsp_valid_q[0])) begin
      rsp_q[0] <= incoming;
    end
    if (rsp_accept && rsp_valid_q[0] && !rsp_pop) begin
      rsp_q[1] <= incoming;
    end
  end

  // head response
  rsp_entry_t head;
  lid_entry_t head_entry;
  logic       head_valid;
  logic       head_killed;
  logic       head_seg;
  logic       head_direct;
  logic       direct_grant;

  assign head = rsp_valid_q[0] ? rsp_q[0] : incoming;
  assign head_valid = rsp_valid_q[0] || rsp_accept;
  assign head_entry = lid_tab_q[head.lid];
  assign head_killed = slot_i[head_entry.slot].killed;
  assign head_seg = head_entry.kind == ReqSeg;
  assign head_direct = head_valid && !head_seg && !head_killed && !head.err;
  assign rsp_pop = head_valid && (!head_direct || direct_grant);

  // dropped identifiers
  lid_entry_t drop_entry;

  assign drop_entry = lid_tab_q[lid_drop_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lid_valid_q <= '0;
    end else begin
      for (int l = 0; l < LoadIds; l++) begin
        if (lid_wr_valid_i && lid_wr_i.lid == lid_t'(l)) begin
          lid_valid_q[l] <= 1'b1;
        end else if ((rsp_pop && head.lid == lid_t'(l)) ||
                     (lid_drop_valid_i && lid_drop_i == lid_t'(l))) begin
          lid_valid_q[l] <= 1'b0;
        end
      end
    end
  end

  // response buffer for segment lines, a ring in issue order
  logic       [RspLines-1:0] ring_alloc_q;
  logic       [RspLines-1:0] ring_arrived_q;
  logic       [RspLines-1:0] ring_err_q;
  ring_ctl_t  [RspLines-1:0] ring_ctl_q;
  line_data_t [RspLines-1:0] ring_data_q;
  ring_idx_t                 ring_head_q;
  ring_idx_t                 ring_tail_q;
  ring_idx_t                 ring_next;
  logic                      ring_alloc;
  logic                      ring_pop;
  logic                      ring_fill;
  logic                      ring_drop;

  function automatic ring_idx_t ring_inc(ring_idx_t index);
    return (32'(index) == RspLines - 1) ? '0 : index + 1'b1;
  endfunction

  assign ring_next  = ring_inc(ring_head_q);
  assign ring_alloc = lid_wr_valid_i && lid_wr_i.kind == ReqSeg;
  assign ring_fill  = rsp_pop && head_seg;
  assign ring_drop  = lid_drop_valid_i && drop_entry.kind == ReqSeg;

  always_ff @(posedge clk_i) begin
    if (lid_wr_valid_i) begin
      lid_tab_q[lid_wr_i.lid] <= lid_new;
      lid_tab_q[lid_wr_i.lid].ring <= ring_tail_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_alloc_q   <= '0;
      ring_arrived_q <= '0;
      ring_err_q     <= '0;
      ring_head_q    <= '0;
      ring_tail_q    <= '0;
    end else begin
      if (ring_pop) begin
        ring_alloc_q[ring_head_q]   <= 1'b0;
        ring_arrived_q[ring_head_q] <= 1'b0;
        ring_head_q                 <= ring_next;
      end
      if (ring_alloc) begin
        ring_alloc_q[ring_tail_q]   <= 1'b1;
        ring_arrived_q[ring_tail_q] <= 1'b0;
        ring_err_q[ring_tail_q]     <= 1'b0;
        ring_tail_q                 <= ring_inc(ring_tail_q);
      end
      if (ring_fill) begin
        ring_arrived_q[head_entry.ring] <= 1'b1;
        ring_err_q[head_entry.ring]     <= head.err;
      end
      if (ring_drop) begin
        ring_arrived_q[drop_entry.ring] <= 1'b1;
        ring_err_q[drop_entry.ring]     <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ring_alloc) begin
      ring_ctl_q[ring_tail_q] <= '{
          slot: lid_wr_i.slot,
          be: lid_wr_i.be,
          rows: lid_wr_i.rows,
          grp_off: lid_wr_i.grp_off,
          part: lid_new.part[0]
      };
    end
    if (ring_fill) begin
      ring_data_q[head_entry.ring] <= head.data;
    end
  end

  // segment unpack cursor, as a byte offset into the head line
  logic            cur_valid_q;
  seg_off_t        cur_off_q;
  elem_idx_t       cur_seg_q;
  logic      [2:0] cur_field_q;

  ring_ctl_t       line_ctl;
  ring_ctl_t       next_ctl;
  logic      [2:0] seg_nf;
  logic      [1:0] seg_eew;
  logic            line_ready;
  logic            line_killed;
  line_be_t        line_be;
  line_be_t        next_be;
  logic            next_contig;
  logic            next_ready;
  seg_off_t        step_off;
  elem_idx_t       step_seg;
  logic      [2:0] step_field;
  seg_off_t        after_off;
  elem_idx_t       after_seg;
  logic      [2:0] after_field;
  logic            line_left;
  logic            line_more;
  logic            step_spill;
  logic            seg_ready;
  logic            seg_skip;
  logic            seg_grant;
  logic            step_pop;
  logic            step_continue;

  assign line_ctl = ring_ctl_q[ring_head_q];
  assign next_ctl = ring_ctl_q[ring_next];
  assign seg_nf = slot_instr_i[line_ctl.slot].nf;
  assign seg_eew = slot_instr_i[line_ctl.slot].eew;
  assign line_ready = ring_alloc_q[ring_head_q] && ring_arrived_q[ring_head_q];
  assign line_killed = slot_i[line_ctl.slot].killed;
  assign line_be = ring_err_q[ring_head_q] ? '0 : line_ctl.be;
  assign next_contig = RspLines > 1 && ring_alloc_q[ring_next] &&
      next_ctl.slot == line_ctl.slot &&
      next_ctl.grp_off == line_ctl.grp_off + grp_off_t'(LineBytes);
  assign next_ready = ring_arrived_q[ring_next];
  assign next_be = next_contig && next_ready && !ring_err_q[ring_next] ? next_ctl.be : '0;

  // a fresh line starts at its first field, which may have begun in the line before
  always_comb begin
    if (cur_valid_q) begin
      step_off   = cur_off_q;
      step_seg   = cur_seg_q;
      step_field = cur_field_q;
    end else begin
      step_off   = seg_off_t'(line_ctl.part.off) - seg_off_t'(line_ctl.part.skip);
      step_seg   = line_ctl.part.seg;
      step_field = line_ctl.part.field;
    end
  end

  // eight fields further on
  always_comb begin
    logic [6:0] fields;
    logic [3:0] count;
    logic [2:0] wraps;
    after_off = step_off + (seg_off_t'(8) << seg_eew);
    count = {1'b0, seg_nf} + 4'd1;
    fields = 7'(step_field) + 7'd8;
    wraps = '0;
    for (int q = 1; q <= 7; q++) begin
      if (fields >= 7'(q) * 7'(count)) begin
        wraps = 3'(q);
      end
    end
    after_field = 3'(fields - 7'(wraps) * 7'(count));
    after_seg   = step_seg + elem_idx_t'(wraps);
    if (seg_nf == '0) begin
      after_field = '0;
      after_seg   = step_seg + elem_idx_t'(8);
    end
  end

  // enabled bytes left in the head line at and after a window offset
  function automatic logic bytes_from(line_be_t be, seg_off_t from);
    line_be_t keep;
    for (int x = 0; x < LineBytes; x++) begin
      keep[x] = x >= int'(from);
    end
    return |(be & keep);
  endfunction

  assign line_left = bytes_from(line_be, step_off);
  assign line_more = after_off < seg_off_t'(LineBytes) && bytes_from(line_be, after_off);
  assign step_spill = after_off > seg_off_t'(LineBytes);
  assign seg_ready = line_ready && !line_killed && line_left &&
      (!step_spill || !next_contig || next_ready);
  assign seg_skip = line_ready && (line_killed || !line_left);
  assign step_pop = !line_more;
  assign step_continue = after_off >= seg_off_t'(LineBytes) && next_contig;
  assign ring_pop = seg_skip || (seg_grant && step_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_off_q   <= '0;
      cur_seg_q   <= '0;
      cur_field_q <= '0;
    end else if (seg_skip) begin
      cur_valid_q <= 1'b0;
    end else if (seg_grant) begin
      cur_valid_q <= !step_pop || step_continue;
      cur_off_q   <= step_pop ? after_off - seg_off_t'(LineBytes) : after_off;
      cur_seg_q   <= after_seg;
      cur_field_q <= after_field;
    end
  end

  // one step a cycle into the unpack, direct responses and segment steps taking turns
  logic prefer_direct_q;

  assign direct_grant = head_direct && (!seg_ready || prefer_direct_q);
  assign seg_grant = seg_ready && !direct_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_direct_q <= 1'b0;
    end else if (head_direct && seg_ready) begin
      prefer_direct_q <= seg_grant;
    end
  end

  // unpack step
  logic                         step_valid;
  lsu_req_kind_e                step_kind;
  tag_t                         step_slot;
  logic          [         2:0] step_nf;
  logic          [         1:0] step_eew;
  logic          [         1:0] step_emul;
  line_data_t    [         1:0] step_win;
  logic          [WinBytes-1:0] step_win_be;
  logic signed   [   WinOffW:0] step_win_off;
  grp_off_t                     step_grp_off;
  lsu_part_t     [MaxParts-1:0] step_part;
  rows_t                        step_rows;
  logic                         step_dec;

  assign step_valid = direct_grant || seg_grant;

  always_comb begin
    step_part = '0;
    if (seg_grant) begin
      step_kind = ReqSeg;
      step_slot = line_ctl.slot;
      step_win = {ring_data_q[ring_next], ring_data_q[ring_head_q]};
      step_win_be = {next_be, line_be};
      step_win_off = (WinOffW + 1)'(step_off);
      step_grp_off = line_ctl.grp_off;
      step_rows = line_ctl.rows;
      step_dec = step_pop;
    end else begin
      step_kind = head_entry.kind;
      step_slot = head_entry.slot;
      step_win = {head.data, head.data};
      step_win_be = {head_entry.be, head_entry.be};
      step_win_off = (WinOffW + 1)'(-head_entry.grp_off) & (WinOffW + 1)'(LineBytes - 1);
      step_grp_off = head_entry.grp_off;
      step_rows = head_entry.rows;
      step_dec = 1'b1;
      for (int n = 0; n < MaxParts; n++) begin
        step_part[n].valid = head_entry.part[n].valid;
        step_part[n].off   = head_entry.part[n].off;
        step_part[n].skip  = head_entry.part[n].skip;
        step_part[n].seg   = head_entry.part[n].seg;
        step_part[n].field = head_entry.part[n].field;
      end
    end
    step_nf   = slot_instr_i[step_slot].nf;
    step_eew  = slot_instr_i[step_slot].eew;
    step_emul = slot_instr_i[step_slot].emul;
  end


  cvt_lsu_load_unpack u_unpack (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .step_valid_i  (step_valid),
      .step_kind_i   (step_kind),
      .step_slot_i   (step_slot),
      .step_nf_i     (step_nf),
      .step_eew_i    (step_eew),
      .step_emul_i   (step_emul),
      .step_win_i    (step_win),
      .step_win_be_i (step_win_be),
      .step_off_i    (step_win_off),
      .step_grp_off_i(step_grp_off),
      .step_seg_i    (step_seg),
      .step_field_i  (step_field),
      .step_part_i   (step_part),
      .buf_wr_en_o   (buf_wr_en_o),
      .buf_wr_slot_o (buf_wr_slot_o),
      .buf_wr_data_o (buf_wr_data_o),
      .buf_wr_be_o   (buf_wr_be_o)
  );

  // outstanding requests per slot and per row, from the identifier write until the
  // request's data is in the buffer or it is dropped. A step writes the buffer at the end
  // of the next cycle, so its count is taken off then, and a register write may read the
  // row from the cycle after.
  localparam int unsigned DecSources = 4;

  logic  [DecSources-1:0] dec_valid_src;
  tag_t  [DecSources-1:0] dec_slot_src;
  rows_t [DecSources-1:0] dec_rows_src;
  logic                   head_drop;
  logic                   lid_drop_now;
  logic                   written_valid_q;
  tag_t                   written_slot_q;
  rows_t                  written_rows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_valid_q <= 1'b0;
      written_slot_q  <= '0;
      written_rows_q  <= '0;
    end else begin
      written_valid_q <= step_valid && step_dec;
      written_slot_q  <= step_slot;
      written_rows_q  <= step_rows;
    end
  end

  assign head_drop = rsp_pop && !head_seg && !direct_grant;
  assign lid_drop_now = lid_drop_valid_i && drop_entry.kind != ReqSeg;

  assign dec_valid_src = {lid_drop_now, seg_skip, head_drop, written_valid_q};
  assign dec_slot_src = {drop_entry.slot, line_ctl.slot, head_entry.slot, written_slot_q};
  assign dec_rows_src = {drop_entry.rows, line_ctl.rows, head_entry.rows, written_rows_q};

  count_t [LsuSlots-1:0]                req_count_q;
  count_t [LsuSlots-1:0][GroupRegs-1:0] row_count_q;
  rows_t  [LsuSlots-1:0]                rows_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_count_q <= '0;
      row_count_q <= '0;
    end else begin
      for (int s = 0; s < LsuSlots; s++) begin
        count_t req_count;
        req_count = req_count_q[s];
        if (lid_wr_valid_i && lid_wr_i.slot == tag_t'(s)) begin
          req_count = req_count + 1'b1;
        end
        for (int d = 0; d < DecSources; d++) begin
          if (dec_valid_src[d] && dec_slot_src[d] == tag_t'(s)) begin
            req_count = req_count - 1'b1;
          end
        end
        req_count_q[s] <= req_count;
        for (int r = 0; r < GroupRegs; r++) begin
          count_t row_count;
          row_count = row_count_q[s][r];
          if (lid_wr_valid_i && lid_wr_i.slot == tag_t'(s) && lid_wr_i.rows[r]) begin
            row_count = row_count + 1'b1;
          end
          for (int d = 0; d < DecSources; d++) begin
            if (dec_valid_src[d] && dec_slot_src[d] == tag_t'(s) && dec_rows_src[d][r]) begin
              row_count = row_count - 1'b1;
            end
          end
          row_count_q[s][r] <= row_count;
        end
      end
    end
  end

  // a row is busy while counted, and in the cycle its next request is written
  always_comb begin
    for (int s = 0; s < LsuSlots; s++) begin
      for (int r = 0; r < GroupRegs; r++) begin
        rows_busy[s][r] = row_count_q[s][r] != '0 ||
            (lid_wr_valid_i && lid_wr_i.slot == tag_t'(s) && lid_wr_i.rows[r]);
      end
    end
  end

  // response error taken this cycle, looked up apart from the head
  assign rsp_err_valid_o = rsp_accept && mem_rsp_i.err;
  assign rsp_err_slot_o  = lid_tab_q[mem_rsp_i.lid].slot;
  assign rsp_err_k_o     = lid_tab_q[mem_rsp_i.lid].first_k;

  // lowest response error of each slot, from the cycle after its response is taken
  //
  // Issue cuts its requests with it, because the queue learns the error two or more
  // cycles later. The register write cut needs it too, because the count of the rows can
  // fall a cycle before the queue learns the error.
  tag_mask_t                err_valid_q;
  elem_idx_t [LsuSlots-1:0] err_k_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= '0;
      err_k_q     <= '0;
    end else begin
      for (int s = 0; s < LsuSlots; s++) begin
        if (alloc_valid_i && alloc_slot_i == tag_t'(s)) begin
          err_valid_q[s] <= 1'b0;
        end else if (rsp_err_valid_o && rsp_err_slot_o == tag_t'(s) &&
                     (!err_valid_q[s] || rsp_err_k_o < err_k_q[s])) begin
          err_valid_q[s] <= 1'b1;
          err_k_q[s]     <= rsp_err_k_o;
        end
      end
    end
  end

  assign err_limit_valid_o = err_valid_q;
  assign err_limit_k_o     = err_k_q;

  // register writes
  tag_mask_t rf_busy;
  tag_mask_t rows_todo;

  cvt_lsu_load_rfwr #(
      .instr_t(instr_t),
      .rfwr_t (rfwr_t)
  ) u_rfwr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid_i),
      .alloc_slot_i     (alloc_slot_i),
      .head_i           (head_i),
      .slot_i           (slot_i),
      .slot_instr_i     (slot_instr_i),
      .mask_i           (mask_i),
      .mask_valid_i     (mask_valid_i),
      .rows_closed_i    (rows_closed_i),
      .rows_busy_i      (rows_busy),
      .limit_valid_i    (limit_valid_i),
      .limit_k_i        (limit_k_i),
      .err_limit_valid_i(err_valid_q),
      .err_limit_k_i    (err_k_q),
      .buf_rd_en_o      (buf_rd_en_o),
      .buf_rd_slot_o    (buf_rd_slot_o),
      .buf_rd_row_o     (buf_rd_row_o),
      .buf_rd_data_i    (buf_rd_data_i),
      .rfwr_valid_o     (rfwr_valid_o),
      .rfwr_o           (rfwr_o),
      .rfwr_ready_i     (rfwr_ready_i),
      .rf_busy_o        (rf_busy),
      .rows_todo_o      (rows_todo)
  );

  always_comb begin
    for (int s = 0; s < LsuSlots; s++) begin
      ld_idle_o[s] = req_count_q[s] == '0 && !rf_busy[s] && !rows_todo[s];
    end
  end

  // freed identifiers, credits and response errors
  logic       [MaxLids-1:0] lid_free_q;
  logic                     credit_q;
  logic                     fault_valid_q;
  lsu_fault_t               fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lid_free_q    <= '0;
      credit_q      <= 1'b0;
      fault_valid_q <= 1'b0;
      fault_q       <= '0;
    end else begin
      lid_free_q <= '0;
      if (rsp_pop) begin
        lid_free_q[head.lid] <= 1'b1;
      end
      if (lid_drop_valid_i) begin
        lid_free_q[lid_drop_i] <= 1'b1;
      end
      credit_q <= ring_pop;
      fault_valid_q <= rsp_pop && head.err && !head_killed;
      if (rsp_pop && head.err) begin
        fault_q <= '{
            slot: head_entry.slot,
            k: head_entry.first_k,
            cause: LsuCauseLoadAccess,
            part2: head_entry.first_part2,
            tval_valid: 1'b0,
            tval: '0
        };
      end
    end
  end

  assign lid_free_o = lid_free_q;
  assign seg_credit_ret_o = {1'b0, credit_q};
  assign ld_fault_valid_o = fault_valid_q;
  assign ld_fault_o = fault_q;

  // unused fields
  logic unused;

  always_comb begin
    unused = ^{lid_wr_i.line, lid_wr_i.store, next_ctl.be, next_ctl.rows, next_ctl.part};
    for (int n = 0; n < MaxParts; n++) begin
      unused ^= ^lid_wr_i.part[n].k;
    end
    unused ^= ^{drop_entry.be, drop_entry.grp_off, drop_entry.part, drop_entry.first_k,
                drop_entry.first_part2};
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET

  // held response
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_rsp_valid_i && !mem_rsp_ready_o |=> mem_rsp_valid_i && $stable(
      mem_rsp_i
  ))
  else $error("cvt_lsu_load: response withdrawn or changed while not taken");

  // responses and drops name identifiers in use, and an identifier in use is not reused
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_accept |-> 32'(mem_rsp_i.lid) < LoadIds && lid_valid_q[mem_rsp_i.lid])
  else $error("cvt_lsu_load: response for free identifier %0d", mem_rsp_i.lid);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lid_drop_valid_i |-> 32'(lid_drop_i) < LoadIds && lid_valid_q[lid_drop_i])
  else $error("cvt_lsu_load: drop of free identifier %0d", lid_drop_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lid_wr_valid_i |-> 32'(lid_wr_i.lid) < LoadIds && !lid_valid_q[lid_wr_i.lid] &&
      !lid_wr_i.store)
  else $error("cvt_lsu_load: identifier %0d written while in use", lid_wr_i.lid);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lid_drop_valid_i && rsp_pop |-> lid_drop_i != head.lid);

  // one identifier, one response
  for (genvar q = 0; q < 2; q++) begin : gen_rsp_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_accept && rsp_valid_q[q] && !(q == 0 && rsp_pop) |-> rsp_q[q].lid != mem_rsp_i.lid)
    else $error("cvt_lsu_load: second response for identifier %0d", mem_rsp_i.lid);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_q[1] |-> rsp_valid_q[0]);

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_accept |-> !rsp_valid_q[1]);

  // issue takes a credit for every segment line, so the ring never overflows
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_alloc |-> !ring_alloc_q[ring_tail_q] || (ring_pop && ring_tail_q == ring_head_q))
  else $error("cvt_lsu_load: segment line beyond the response buffer credits");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_pop |-> ring_alloc_q[ring_head_q] && ring_arrived_q[ring_head_q]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_fill |-> ring_alloc_q[head_entry.ring] && !ring_arrived_q[head_entry.ring]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_drop |-> ring_alloc_q[drop_entry.ring] && !ring_arrived_q[drop_entry.ring]);

  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      ring_alloc_q
  ) <= RspLines && 32'(seg_credit_ret_o) <= 1);

  // counts never underflow, and a slot starts with none
  for (genvar s = 0; s < LsuSlots; s++) begin : gen_count_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
        {dec_valid_src[3] && dec_slot_src[3] == tag_t'(s),
                    dec_valid_src[2] && dec_slot_src[2] == tag_t'(s),
                    dec_valid_src[1] && dec_slot_src[1] == tag_t'(s),
                    dec_valid_src[0] && dec_slot_src[0] == tag_t'(s)}
    ) <= 32'(req_count_q[s]))
    else $error("cvt_lsu_load: request count of slot %0d underflows", s);

    for (genvar r = 0; r < GroupRegs; r++) begin : gen_row
      assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
          {dec_valid_src[3] && dec_slot_src[3] == tag_t'(s) && dec_rows_src[3][r],
                      dec_valid_src[2] && dec_slot_src[2] == tag_t'(s) && dec_rows_src[2][r],
                      dec_valid_src[1] && dec_slot_src[1] == tag_t'(s) && dec_rows_src[1][r],
                      dec_valid_src[0] && dec_slot_src[0] == tag_t'(s) && dec_rows_src[0][r]}
      ) <= 32'(row_count_q[s][r]))
      else $error("cvt_lsu_load: row %0d count of slot %0d underflows", r, s);
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_valid_i && alloc_slot_i == tag_t'(s) |-> req_count_q[s] == '0)
    else $error("cvt_lsu_load: slot %0d allocated with loads outstanding", s);
  end

  // a response error is reported once, for a live slot
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ld_fault_valid_o |-> slot_i[ld_fault_o.slot].valid);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_valid |-> !(direct_grant && seg_grant));

  initial assert (LoadIds <= MaxLids && RspLines >= 1 && CountW <= 8);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
