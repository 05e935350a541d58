module cvt_lsu_rfwr_formal
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter bit          FaultRule = 1'b0,
    parameter int unsigned LoadIds   = 2,
    parameter int unsigned RspLines  = 2,
    parameter int unsigned EvlBits   = 7,
    parameter int unsigned KeyBits   = 7
) (
    input logic clk_i,
    input logic rst_ni,

    input logic               instr_valid_i,
    input logic               instr_strided_i,
    input logic               instr_store_i,
    input logic               instr_fof_i,
    input logic [        2:0] instr_nf_i,
    input logic [        1:0] instr_eew_i,
    input logic [        1:0] instr_emul_i,
    input logic               instr_masked_i,
    input logic [EvlBits-1:0] instr_evl_i,
    input logic [EvlBits-1:0] instr_vstart_i,

    input logic commit_valid_i,
    input tag_t commit_tag_i,
    input logic kill_valid_i,
    input tag_t kill_tag_i,
    input logic cpl_ready_i,

    input logic      beat_first_i,
    input tag_t      beat_first_slot_i,
    input tag_mask_t agu_idle_i,
    input tag_mask_t st_busy_i,
    input tag_mask_t op_busy_i,

    input logic                   rec_valid_i,
    input tag_t                   rec_tag_i,
    input outcome_e               rec_outcome_i,
    input logic     [KeyBits-1:0] rec_idx_i,
    input logic                   fault_valid_i,
    input tag_t                   fault_slot_i,
    input logic     [KeyBits-1:0] fault_k_i,

    input tag_mask_t                     mask_valid_i,
    input logic      [LsuSlots-1:0][7:0] mask_bits_i,
    input rows_t     [LsuSlots-1:0]      rows_close_i,
    input tag_mask_t                     limit_valid_i,
    input logic      [LsuSlots-1:0][KeyBits-1:0] limit_k_i,

    input logic                         lid_wr_valid_i,
    input tag_t                         lid_wr_slot_i,
    input lsu_req_kind_e                lid_wr_kind_i,
    input lid_t                         lid_wr_lid_i,
    input logic          [         3:0] lid_wr_be_i,
    input rows_t                        lid_wr_rows_i,
    input logic          [LineOffW-1:0] lid_wr_off_i,
    input logic          [ KeyBits-1:0] lid_wr_first_k_i,
    input logic                         lid_drop_valid_i,
    input lid_t                         lid_drop_i,

    input logic mem_rsp_valid_i,
    input lid_t mem_rsp_lid_i,
    input logic mem_rsp_err_i,
    input logic rfwr_ready_i
);

  localparam cvt_lsu_cfg_t Cfg = '{
      load_ids: LoadIds,
      index_regs: 1,
      rsp_lines: RspLines,
      coalesce: 8
  };

  lsu_instr_t                  instr;
  logic                        instr_ready;
  tag_t                        instr_tag;
  logic                        cpl_valid;
  lsu_cpl_t                    cpl;
  tag_mask_t                   ord_pending;
  logic                        alloc_valid;
  tag_t                        alloc_slot;
  logic                        free_valid;
  tag_t                        free_slot;
  tag_t                        head;
  evl_t         [LsuSlots-1:0] limit_k;
  lsu_slot_t    [LsuSlots-1:0] slots;
  lsu_instr_t   [LsuSlots-1:0] slot_instr;
  logic                        first_hold;
  fault_t                      rec;
  lsu_fault_t                  fault;
  logic                        tval_req_valid;
  tag_t                        tval_req_slot;
  reg_idx_t                    tval_req_vreg;

  vreg_t        [LsuSlots-1:0] mask;
  lsu_req_t                    lid_wr;
  lsu_mem_rsp_t                mem_rsp;
  logic                        mem_rsp_ready;
  logic         [ MaxLids-1:0] lid_free;
  logic         [         1:0] seg_credit_ret;
  rows_t        [LsuSlots-1:0] rows_closed_q;
  logic         [NumBanks-1:0] buf_wr_en;
  tag_t         [NumBanks-1:0] buf_wr_slot;
  vreg_t        [NumBanks-1:0] buf_wr_data;
  vreg_be_t     [NumBanks-1:0] buf_wr_be;
  logic                        buf_rd_en;
  tag_t                        buf_rd_slot;
  reg_idx_t                    buf_rd_row;
  logic                        rfwr_valid;
  lsu_rfwr_t                   rfwr;
  logic                        ld_fault_valid;
  lsu_fault_t                  ld_fault;
  tag_mask_t                   ld_idle;
  logic                        rsp_err_valid;
  tag_t                        rsp_err_slot;
  elem_idx_t                   rsp_err_k;
  tag_mask_t                   err_limit_valid;
  elem_idx_t    [LsuSlots-1:0] err_limit_k;

  // narrow fields, the rest held at zero
  always_comb begin
    instr = '0;
    instr.form = instr_strided_i ? FormStrided : FormUnit;
    instr.store = instr_store_i;
    instr.fof = instr_fof_i;
    instr.nf = instr_nf_i;
    instr.eew = instr_eew_i;
    instr.emul = instr_emul_i;
    instr.masked = instr_masked_i;
    instr.evl = evl_t'(instr_evl_i);
    instr.vstart = elem_idx_t'(instr_vstart_i);

    for (int s = 0; s < LsuSlots; s++) begin
      for (int b = 0; b < VlenBits; b++) begin
        mask[s][b] = mask_bits_i[s][b%8];
      end
    end

    rec = '0;
    rec.tag = rec_tag_i;
    rec.outcome = rec_outcome_i;
    rec.cause = CauseLoadPage;
    rec.idx = elem_idx_t'(rec_idx_i);

    fault = '0;
    fault.slot = fault_slot_i;
    fault.k = elem_idx_t'(fault_k_i);
    fault.cause = LsuCauseLoadAccess;
    fault.tval_valid = 1'b1;

    lid_wr = '0;
    lid_wr.slot = lid_wr_slot_i;
    lid_wr.kind = lid_wr_kind_i;
    for (int j = 0; j < LineBytes; j++) begin
      lid_wr.be[j] = lid_wr_be_i[j/16];
    end
    lid_wr.rows = lid_wr_rows_i;
    lid_wr.part[0].valid = 1'b1;
    lid_wr.part[0].off = lid_wr_off_i;
    lid_wr.first_k = elem_idx_t'(lid_wr_first_k_i);
    lid_wr.lid = lid_wr_lid_i;

    for (int s = 0; s < LsuSlots; s++) begin
      limit_k[s] = evl_t'(limit_k_i[s]);
    end

    mem_rsp = '0;
    mem_rsp.lid = mem_rsp_lid_i;
    mem_rsp.err = mem_rsp_err_i;
  end

  cvt_lsu_queue dut_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .instr_valid_i    (instr_valid_i),
      .instr_i          (instr),
      .instr_ready_o    (instr_ready),
      .instr_tag_o      (instr_tag),
      .commit_valid_i   (commit_valid_i),
      .commit_tag_i     (commit_tag_i),
      .kill_valid_i     (kill_valid_i),
      .kill_tag_i       (kill_tag_i),
      .cpl_valid_o      (cpl_valid),
      .cpl_o            (cpl),
      .cpl_ready_i      (cpl_ready_i),
      .ord_pending_o    (ord_pending),
      .alloc_valid_o    (alloc_valid),
      .alloc_slot_o     (alloc_slot),
      .free_valid_o     (free_valid),
      .free_slot_o      (free_slot),
      .head_o           (head),
      .slot_o           (slots),
      .slot_instr_o     (slot_instr),
      .first_hold_o     (first_hold),
      .beat_first_i     (beat_first_i),
      .beat_first_slot_i(beat_first_slot_i),
      .agu_idle_i       (agu_idle_i),
      .agu_fault_valid_i(1'b0),
      .agu_fault_i      ('0),
      .rec_valid_i      (rec_valid_i),
      .rec_i            (rec),
      .iss_fault_valid_i(fault_valid_i),
      .iss_fault_i      (fault),
      .ld_fault_valid_i (ld_fault_valid),
      .ld_fault_i       (ld_fault),
      .ld_idle_i        (ld_idle),
      .st_busy_i        (st_busy_i),
      .op_busy_i        (op_busy_i),
      .tval_req_valid_o (tval_req_valid),
      .tval_req_slot_o  (tval_req_slot),
      .tval_req_vreg_o  (tval_req_vreg),
      .tval_req_ready_i (1'b1),
      .tval_rsp_valid_i (1'b0),
      .tval_rsp_i       ('0)
  );

  cvt_lsu_load #(
      .Cfg(Cfg)
  ) dut_load (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid),
      .alloc_slot_i     (alloc_slot),
      .head_i           (head),
      .slot_i           (slots),
      .slot_instr_i     (slot_instr),
      .mask_i           (mask),
      .mask_valid_i     (mask_valid_i),
      .mem_rsp_valid_i  (mem_rsp_valid_i),
      .mem_rsp_i        (mem_rsp),
      .mem_rsp_ready_o  (mem_rsp_ready),
      .lid_wr_valid_i   (lid_wr_valid_i),
      .lid_wr_i         (lid_wr),
      .lid_free_o       (lid_free),
      .seg_credit_ret_o (seg_credit_ret),
      .rows_closed_i    (rows_closed_q),
      .lid_drop_valid_i (lid_drop_valid_i),
      .lid_drop_i       (lid_drop_i),
      .limit_valid_i    (limit_valid_i),
      .limit_k_i        (limit_k),
      .buf_wr_en_o      (buf_wr_en),
      .buf_wr_slot_o    (buf_wr_slot),
      .buf_wr_data_o    (buf_wr_data),
      .buf_wr_be_o      (buf_wr_be),
      .buf_rd_en_o      (buf_rd_en),
      .buf_rd_slot_o    (buf_rd_slot),
      .buf_rd_row_o     (buf_rd_row),
      .buf_rd_data_i    ('0),
      .rfwr_valid_o     (rfwr_valid),
      .rfwr_o           (rfwr),
      .rfwr_ready_i     (rfwr_ready_i),
      .ld_fault_valid_o (ld_fault_valid),
      .ld_fault_o       (ld_fault),
      .ld_idle_o        (ld_idle),
      .rsp_err_valid_o  (rsp_err_valid),
      .rsp_err_slot_o   (rsp_err_slot),
      .rsp_err_k_o      (rsp_err_k),
      .err_limit_valid_o(err_limit_valid),
      .err_limit_k_o    (err_limit_k)
  );

  if (FaultRule) begin : g_fault
    cvt_lsu_rfwr_fault_props u_props (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .instr_valid_i(instr_valid_i),
        .instr_nf_i   (instr.nf),
        .instr_eew_i  (instr.eew),
        .instr_emul_i (instr.emul),
        .instr_ready_o(instr_ready),
        .instr_tag_o  (instr_tag),
        .slot_o       (slots),
        .rd_en_o      (buf_rd_en),
        .rd_slot_o    (buf_rd_slot),
        .rd_row_o     (buf_rd_row),
        .rfwr_valid_o (rfwr_valid),
        .rfwr_tag_o   (rfwr.tag),
        .rfwr_vreg_o  (rfwr.vreg),
        .rfwr_be_o    (rfwr.be),
        .rfwr_ready_i (rfwr_ready_i)
    );
  end else begin : g_live
    cvt_lsu_rfwr_props u_props (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .instr_valid_i(instr_valid_i),
        .instr_ready_o(instr_ready),
        .instr_tag_o  (instr_tag),
        .cpl_valid_o  (cpl_valid),
        .cpl_tag_o    (cpl.tag),
        .slot_o       (slots),
        .rfwr_valid_o (rfwr_valid),
        .rfwr_tag_o   (rfwr.tag),
        .rfwr_ready_i (rfwr_ready_i)
    );
  end

  // the formal flow starts this register from its declared value, so reset comes first
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // rows closed by issue, cleared a cycle after allocation as issue does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_closed_q <= '0;
    end else begin
      for (int s = 0; s < LsuSlots; s++) begin
        if (alloc_valid && alloc_slot == tag_t'(s)) begin
          rows_closed_q[s] <= '0;
        end else begin
          rows_closed_q[s] <= rows_closed_q[s] | rows_close_i[s];
        end
      end
    end
  end

  // instructions as the core and translation see them
  tag_mask_t retired_q;
  tag_mask_t offered_q;
  tag_mask_t beat_q;
  tag_mask_t rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q <= '0;
      offered_q <= '0;
      beat_q <= '0;
      rec_q <= '0;
    end else begin
      if (cpl_valid) offered_q[cpl.tag] <= 1'b1;
      if (cpl_valid && cpl_ready_i) retired_q[cpl.tag] <= 1'b1;
      if (beat_first_i) beat_q[beat_first_slot_i] <= 1'b1;
      if (rec_valid_i) rec_q[rec_tag_i] <= 1'b1;
      if (instr_valid_i && instr_ready) begin
        retired_q[instr_tag] <= 1'b0;
        offered_q[instr_tag] <= 1'b0;
        beat_q[instr_tag] <= 1'b0;
        rec_q[instr_tag] <= 1'b0;
      end
    end
  end

  // load identifiers from the write until the load path frees them, and segment credits
  logic         [LoadIds-1:0] lid_used_q;
  logic         [LoadIds-1:0] lid_answered_q;
  tag_t         [LoadIds-1:0] lid_slot_q;
  elem_idx_t    [LoadIds-1:0] lid_k_q;
  logic         [        2:0] credit_q;
  logic                       rsp_held_q;
  lsu_mem_rsp_t               rsp_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lid_used_q <= '0;
      lid_answered_q <= '0;
      lid_slot_q <= '0;
      lid_k_q <= '0;
      credit_q <= 3'(RspLines);
      rsp_held_q <= 1'b0;
      rsp_last_q <= '0;
    end else begin
      rsp_held_q <= mem_rsp_valid_i && !mem_rsp_ready;
      rsp_last_q <= mem_rsp;
      credit_q   <= credit_q - 3'(lid_wr_valid_i && lid_wr_kind_i == ReqSeg) + 3'(seg_credit_ret);
      for (int l = 0; l < LoadIds; l++) begin
        if (lid_free[l]) begin
          lid_used_q[l] <= 1'b0;
        end
        if ((mem_rsp_valid_i && mem_rsp_ready && mem_rsp_lid_i == lid_t'(l)) ||
            (lid_drop_valid_i && lid_drop_i == lid_t'(l))) begin
          lid_answered_q[l] <= 1'b1;
        end
        if (lid_wr_valid_i && lid_wr_lid_i == lid_t'(l)) begin
          lid_used_q[l] <= 1'b1;
          lid_answered_q[l] <= 1'b0;
          lid_slot_q[l] <= lid_wr_slot_i;
          lid_k_q[l] <= lid_wr.first_k;
        end
      end
    end
  end

  // core, issue, store path and memory contracts
  logic commit_older_open;

  always_comb begin
    commit_older_open = 1'b0;
    for (int s = 0; s < LsuSlots; s++) begin
      if (slots[s].valid && !slots[s].killed && !retired_q[s] && !slots[s].committed &&
          (tag_t'(s) - dut_queue.head_q) < (commit_tag_i - dut_queue.head_q)) begin
        commit_older_open = 1'b1;
      end
    end

    if (!started_q) assume (!rst_ni);

    if (rst_ni) begin
      if (instr_valid_i) begin
        assume (((4'(instr_nf_i) + 4'd1) << instr_emul_i) <= 4'd8);
        assume ((32'(instr_evl_i) << instr_eew_i) <= (32'd64 << instr_emul_i));
        assume (32'(instr_evl_i) * (32'(instr_nf_i) + 1) <= 32'(1 << ElemIdxW));
        assume (!(instr_fof_i && (instr_store_i || instr_strided_i)));
      end

      if (commit_valid_i) begin
        assume (slots[commit_tag_i].valid && !slots[commit_tag_i].killed &&
                !retired_q[commit_tag_i] && !slots[commit_tag_i].committed && !commit_older_open);
      end
      if (kill_valid_i) begin
        assume (slots[kill_tag_i].valid && !slots[kill_tag_i].killed &&
                !retired_q[kill_tag_i] && !slots[kill_tag_i].committed);
      end
      if (commit_valid_i && kill_valid_i) begin
        assume ((commit_tag_i - dut_queue.head_q) < (kill_tag_i - dut_queue.head_q));
      end

      if (beat_first_i) begin
        assume (slots[beat_first_slot_i].valid && !beat_q[beat_first_slot_i] && !first_hold);
      end
      // Issue passes the record with every row closed and sends nothing of the slot after it.
      if (rec_valid_i) begin
        assume (slots[rec_tag_i].valid && beat_q[rec_tag_i] && !rec_q[rec_tag_i] &&
                rows_closed_q[rec_tag_i] == '1 && !(lid_wr_valid_i && lid_wr_slot_i == rec_tag_i));
      end
      if (fault_valid_i) begin
        assume (slots[fault_slot_i].valid && !offered_q[fault_slot_i] &&
                !(cpl_valid && cpl.tag == fault_slot_i));
      end

      if (lid_wr_valid_i) begin
        assume (slots[lid_wr_slot_i].valid && !slot_instr[lid_wr_slot_i].store &&
                beat_q[lid_wr_slot_i] && !rec_q[lid_wr_slot_i] &&
                32'(lid_wr_lid_i) < LoadIds && !lid_used_q[lid_wr_lid_i] &&
                lid_wr_kind_i inside {ReqLine, ReqSeg, ReqElem} && lid_wr_rows_i != '0);
        if (lid_wr_kind_i == ReqSeg) begin
          assume (credit_q != '0 && slot_instr[lid_wr_slot_i].nf != '0);
        end
      end
      // The store path drops a load only while it is not yet sent, and killed or at or above
      // a response error of its slot.
      if (lid_drop_valid_i) begin
        assume (32'(lid_drop_i) < LoadIds && lid_used_q[lid_drop_i] && !lid_answered_q[lid_drop_i] &&
                (slots[lid_slot_q[lid_drop_i]].killed ||
                 (err_limit_valid[lid_slot_q[lid_drop_i]] &&
                  lid_k_q[lid_drop_i] >= err_limit_k[lid_slot_q[lid_drop_i]])) &&
                !(mem_rsp_valid_i && mem_rsp_lid_i == lid_drop_i) &&
                !(lid_wr_valid_i && lid_wr_lid_i == lid_drop_i));
      end
      if (rsp_held_q) assume (mem_rsp_valid_i && mem_rsp == rsp_last_q);
      if (mem_rsp_valid_i) begin
        assume (32'(mem_rsp_lid_i) < LoadIds && lid_used_q[mem_rsp_lid_i] &&
                !lid_answered_q[mem_rsp_lid_i] &&
                !(lid_wr_valid_i && lid_wr_lid_i == mem_rsp_lid_i));
      end
    end
  end

  // induction helpers, tying the write pipeline and the queue to the checker
  if (!FaultRule) begin : g_live_helpers
    tag_mask_t write_busy;
    logic      ports_ok;
    tag_mask_t busy_ok;
    tag_mask_t record_ok;
    tag_mask_t written_ok;

    always_comb begin
      write_busy = '0;
      if (dut_load.u_rfwr.rd_valid_q) write_busy[dut_load.u_rfwr.rd_slot_q] = 1'b1;
      for (int n = 0; n < 4; n++) begin
        logic [1:0] distance;
        distance = 2'(n) - dut_load.u_rfwr.out_head_q;
        if (3'(distance) < dut_load.u_rfwr.out_count_q) begin
          write_busy[dut_load.u_rfwr.out_q[n].slot] = 1'b1;
        end
      end

      ports_ok = g_live.u_props.held_q == dut_load.u_rfwr.offered_q &&
          g_live.u_props.cpl_seen_q == dut_queue.cpl_sent_q &&
          dut_load.u_rfwr.out_count_q <= 3'd4 &&
          dut_load.u_rfwr.out_tail_q == dut_load.u_rfwr.out_head_q + 2'(dut_load.u_rfwr.out_count_q) &&
          (!dut_load.u_rfwr.offered_q || rfwr_valid) &&
          (!dut_queue.cpl_valid_q || (dut_queue.cpl_sent_q[dut_queue.cpl_q.tag] &&
           dut_queue.valid_q[dut_queue.cpl_q.tag] && !dut_queue.retired_q[dut_queue.cpl_q.tag]));

      for (int s = 0; s < LsuSlots; s++) begin
        busy_ok[s] = !write_busy[s] ||
            (dut_queue.valid_q[s] && !dut_queue.cpl_sent_q[s] && !slot_instr[s].store);
        record_ok[s] = !dut_queue.valid_q[s] ||
            ((!dut_queue.retired_q[s] || dut_queue.cpl_sent_q[s]) &&
             (!dut_queue.cpl_sent_q[s] || dut_queue.retired_q[s] ||
              (dut_queue.cpl_valid_q && dut_queue.cpl_q.tag == tag_t'(s))));
        written_ok[s] = (!dut_queue.rec_q[s] || rows_closed_q[s] == '1) &&
            (!dut_queue.valid_q[s] || !dut_queue.cpl_sent_q[s] || slot_instr[s].store ||
             (alloc_valid && alloc_slot == tag_t'(s)) ||
             (dut_queue.rec_q[s] &&
              (dut_load.u_rfwr.in_group[s] & ~dut_load.u_rfwr.written_q[s]) == '0));
      end
    end

    ports_a :
    assert property (@(posedge clk_i) !rst_ni || ports_ok);
    busy_a :
    assert property (@(posedge clk_i) !rst_ni || &busy_ok);
    record_a :
    assert property (@(posedge clk_i) !rst_ni || &record_ok);
    written_a :
    assert property (@(posedge clk_i) !rst_ni || &written_ok);
  end

  // cases the environment must reach
  rfwr_c :
  cover property (@(posedge clk_i) rst_ni && rfwr_valid && rfwr_ready_i);
  rfwr_held_kill_c :
  cover property (@(posedge clk_i) rst_ni && rfwr_valid && slots[rfwr.tag].killed);
  rfwr_fault_c :
  cover property (@(posedge clk_i) rst_ni && rfwr_valid && slots[rfwr.tag].fault);
  rfwr_segment_fault_c :
  cover property (@(posedge clk_i) rst_ni && rfwr_valid && slots[rfwr.tag].fault &&
      slot_instr[rfwr.tag].nf != '0);
  rfwr_limit_c :
  cover property (@(posedge clk_i) rst_ni && rfwr_valid && limit_valid_i[rfwr.tag] &&
      !slots[rfwr.tag].fault);
  rfwr_error_c :
  cover property (@(posedge clk_i) rst_ni && rfwr_valid && dut_load.err_valid_q[rfwr.tag]);
  cut_drop_c :
  cover property (@(posedge clk_i) rst_ni && lid_drop_valid_i &&
      !slots[lid_slot_q[lid_drop_i]].killed);
  load_cpl_c :
  cover property (@(posedge clk_i) rst_ni && cpl_valid && cpl_ready_i &&
      !slot_instr[cpl.tag].store);

  // outputs that no property reads
  logic unused;
  assign unused = ^{ord_pending, free_valid, free_slot, tval_req_valid, tval_req_slot,
                    tval_req_vreg, buf_wr_en, buf_wr_slot, buf_wr_data, buf_wr_be, buf_rd_en,
                    buf_rd_slot, buf_rd_row, rfwr, cpl, rsp_err_valid, rsp_err_slot, rsp_err_k};

endmodule
