module cvt_lsu_load_rfwr
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter type instr_t = cvt_lsu_pkg::lsu_instr_t,
    parameter type rfwr_t  = cvt_lsu_pkg::lsu_rfwr_t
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
    input rows_t     [LsuSlots-1:0] rows_closed_i,
    input rows_t     [LsuSlots-1:0] rows_busy_i,

    input tag_mask_t                limit_valid_i,
    input evl_t      [LsuSlots-1:0] limit_k_i,
    input tag_mask_t                err_limit_valid_i,
    input elem_idx_t [LsuSlots-1:0] err_limit_k_i,

    output logic     buf_rd_en_o,
    output tag_t     buf_rd_slot_o,
    output reg_idx_t buf_rd_row_o,
    input  vreg_t    buf_rd_data_i,

    output logic  rfwr_valid_o,
    output rfwr_t rfwr_o,
    input  logic  rfwr_ready_i,

    output tag_mask_t rf_busy_o,
    output tag_mask_t rows_todo_o
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutPtrW = $clog2(OutDepth);
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned FieldsW = 4;

  typedef struct packed {
    tag_t     slot;
    reg_idx_t row;
    vreg_t    data;
    vreg_be_t be;
  } out_entry_t;

  // rows of each slot already picked
  rows_t [LsuSlots-1:0] written_q;
  rows_t [LsuSlots-1:0] written_d;

  // rows in the group that hold a segment in [vstart, evl), and rows ready to go
  rows_t [LsuSlots-1:0] in_group;
  rows_t [LsuSlots-1:0] ready;

  always_comb begin
    for (int s = 0; s < LsuSlots; s++) begin
      for (int r = 0; r < GroupRegs; r++) begin
        logic [EvlW:0] first;
        logic [EvlW:0] last;
        first = (EvlW + 1)'(r & ((1 << slot_instr_i[s].emul) - 1)) <<
            (LineOffW - int'(slot_instr_i[s].eew));
        last = first + ((EvlW + 1)'(LineBytes) >> slot_instr_i[s].eew);
        in_group[s][r] = (r >> slot_instr_i[s].emul) <= int'(slot_instr_i[s].nf) &&
            first < (EvlW + 1)'(slot_instr_i[s].evl) && last > (EvlW + 1)'(slot_instr_i[s].vstart);
      end
      // rows closed for the slot's last instruction are not yet cleared in its alloc cycle
      for (int r = 0; r < GroupRegs; r++) begin
        ready[s][r] = slot_i[s].valid && !slot_i[s].killed && !slot_instr_i[s].store &&
            !(alloc_valid_i && alloc_slot_i == tag_t'(s)) &&
            mask_valid_i[s] && in_group[s][r] && rows_closed_i[s][r] && !rows_busy_i[s][r] &&
            !written_q[s][r];
      end
      rows_todo_o[s] = slot_i[s].valid && !slot_i[s].killed && !slot_instr_i[s].store &&
          !(alloc_valid_i && alloc_slot_i == tag_t'(s)) &&
          (|(in_group[s] & rows_closed_i[s] & ~written_q[s]));
    end
  end

  // lowest fault known per slot, as a segment bound for each field
  //
  // Field k = i x NF + f is below the limit L when i < L div NF, or when i = L div NF and
  // f < L mod NF. The bound is registered, so a row read in one cycle is cut in the next
  // at the limit that was visible when it was read.
  logic      [LsuSlots-1:0]              cut_valid_q;
  elem_idx_t [LsuSlots-1:0]              cut_seg_q;
  logic      [LsuSlots-1:0][FieldsW-1:0] cut_field_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_valid_q <= '0;
      cut_seg_q   <= '0;
      cut_field_q <= '0;
    end else begin
      for (int s = 0; s < LsuSlots; s++) begin
        logic                 valid;
        logic      [EvlW-1:0] limit;
        elem_idx_t            seg;
        logic      [EvlW+3:0] start;
        valid = 1'b0;
        limit = '1;
        if (slot_i[s].fault) begin
          valid = 1'b1;
          limit = EvlW'(slot_i[s].fault_k);
        end
        if (limit_valid_i[s] && (!valid || limit_k_i[s] < limit)) begin
          valid = 1'b1;
          limit = limit_k_i[s];
        end
        if (err_limit_valid_i[s] && (!valid || EvlW'(err_limit_k_i[s]) < limit)) begin
          valid = 1'b1;
          limit = EvlW'(err_limit_k_i[s]);
        end
        // a limit past the last field index cuts nothing
        valid = valid && !limit[EvlW-1];
        seg   = field_seg(elem_idx_t'(limit), slot_instr_i[s].nf);
        start = (EvlW + 4)'(seg) * ((EvlW + 4)'(slot_instr_i[s].nf) + 1'b1);
        cut_valid_q[s] <= valid;
        cut_seg_q[s]   <= seg;
        cut_field_q[s] <= FieldsW'((EvlW + 4)'(limit) - start);
      end
    end
  end

  // pick a ready row of the oldest slot while the output queue has room for it
  logic                     rd_valid_q;
  tag_t                     rd_slot_q;
  reg_idx_t                 rd_row_q;
  logic     [OutCountW-1:0] out_count_q;
  logic                     room;
  logic                     pick_valid;
  tag_t                     pick_slot;
  reg_idx_t                 pick_row;

  assign room = (OutCountW + 1)'(out_count_q) + (OutCountW + 1)'(rd_valid_q) <
      (OutCountW + 1)'(OutDepth);

  always_comb begin
    pick_valid = 1'b0;
    pick_slot  = head_i;
    pick_row   = '0;
    for (int age = LsuSlots - 1; age >= 0; age--) begin
      if (|ready[head_i+tag_t'(age)]) begin
        pick_valid = room;
        pick_slot  = head_i + tag_t'(age);
      end
    end
    for (int r = GroupRegs - 1; r >= 0; r--) begin
      if (ready[pick_slot][r]) begin
        pick_row = reg_idx_t'(r);
      end
    end
  end

  always_comb begin
    written_d = written_q;
    if (pick_valid) begin
      written_d[pick_slot][pick_row] = 1'b1;
    end
    if (alloc_valid_i) begin
      written_d[alloc_slot_i] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q  <= '0;
      rd_valid_q <= 1'b0;
      rd_slot_q  <= '0;
      rd_row_q   <= '0;
    end else begin
      written_q  <= written_d;
      rd_valid_q <= pick_valid;
      if (pick_valid) begin
        rd_slot_q <= pick_slot;
        rd_row_q  <= pick_row;
      end
    end
  end

  assign buf_rd_en_o   = pick_valid;
  assign buf_rd_slot_o = pick_slot;
  assign buf_rd_row_o  = pick_row;

  // byte enables of active body elements below the cut
  vreg_be_t row_be;

  always_comb begin
    logic [1:0] eew;
    logic [1:0] emul;
    logic [GroupRegs-1:0] row_in_field;
    logic [FieldsW-1:0] field;
    logic [EvlW:0] first;
    logic [EvlW:0] vstart;
    logic [EvlW:0] evl;
    logic [EvlW:0] cut_end;
    logic [LineBytes-1:0] mask_bits;
    logic [LineBytes-1:0] active;
    eew = slot_instr_i[rd_slot_q].eew;
    emul = slot_instr_i[rd_slot_q].emul;
    vstart = (EvlW + 1)'(slot_instr_i[rd_slot_q].vstart);
    evl = (EvlW + 1)'(slot_instr_i[rd_slot_q].evl);
    row_in_field = GroupRegs'(rd_row_q) & ((GroupRegs'(1) << emul) - 1'b1);
    field = FieldsW'(rd_row_q >> emul);
    first = (EvlW + 1)'(row_in_field) << (3'(LineOffW) - {1'b0, eew});
    cut_end = (EvlW + 1)'(cut_seg_q[rd_slot_q]) + (EvlW + 1)'(field < cut_field_q[rd_slot_q]);
    if (cut_valid_q[rd_slot_q] && cut_end < evl) begin
      evl = cut_end;
    end
    mask_bits = LineBytes'(mask_i[rd_slot_q] >> first);
    for (int c = 0; c < LineBytes; c++) begin
      active[c] = c < (LineBytes >> eew) && first + (EvlW + 1)'(c) >= vstart &&
          first + (EvlW + 1)'(c) < evl && (!slot_instr_i[rd_slot_q].masked || mask_bits[c]);
    end
    for (int b = 0; b < VlenBytes; b++) begin
      row_be[b] = active[b>>eew];
    end
  end

  // output queue
  //
  // A row is offered in the cycle it arrives from the buffer's read register while the
  // queue is empty, and is queued only if it is not taken. A row with no enabled byte is
  // dropped here.
  out_entry_t [OutDepth-1:0] out_q;
  logic       [ OutPtrW-1:0] out_head_q;
  logic       [ OutPtrW-1:0] out_tail_q;
  logic                      offered_q;
  logic                      arrive;
  logic                      from_queue;
  out_entry_t                offer;
  logic                      offer_valid;
  logic                      offer_killed;
  logic                      offer_done;
  logic                      out_push;
  logic                      out_pop;

  assign arrive = rd_valid_q && (|row_be);
  assign from_queue = out_count_q != '0;
  assign offer = from_queue ? out_q[out_head_q] : '{
          slot: rd_slot_q,
          row: rd_row_q,
          data: buf_rd_data_i,
          be: row_be
      };
  assign offer_valid = from_queue || arrive;
  assign offer_killed = slot_i[offer.slot].killed;

  // a killed row that was not offered in the last cycle is dropped unseen
  assign rfwr_valid_o = offer_valid && (offered_q || !offer_killed);
  assign offer_done = offer_valid && (rfwr_ready_i || (!offered_q && offer_killed));
  assign out_pop = from_queue && offer_done;
  assign out_push = arrive && (from_queue || !offer_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_head_q  <= '0;
      out_tail_q  <= '0;
      out_count_q <= '0;
      offered_q   <= 1'b0;
    end else begin
      if (out_push) begin
        out_tail_q <= out_tail_q + 1'b1;
      end
      if (out_pop) begin
        out_head_q <= out_head_q + 1'b1;
      end
      out_count_q <= out_count_q + OutCountW'(out_push) - OutCountW'(out_pop);
      offered_q   <= rfwr_valid_o && !rfwr_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_push) begin
      out_q[out_tail_q] <= '{slot: rd_slot_q, row: rd_row_q, data: buf_rd_data_i, be: row_be};
    end
  end

  always_comb begin
    rfwr_o      = '0;
    rfwr_o.tag  = offer.slot;
    rfwr_o.vreg = offer.row;
    rfwr_o.data = offer.data;
    rfwr_o.be   = offer.be;
  end

  // slots with a row between the read and the port after this cycle
  //
  // The row taken or dropped at the port in this cycle no longer counts, so the queue can
  // offer the completion record in the cycle the last write is taken. A row just read counts
  // whatever its enables, which keeps the byte enable logic off the path to the record.
  always_comb begin
    logic [OutPtrW-1:0] distance;
    rf_busy_o = '0;
    if (rd_valid_q && (from_queue || !(rfwr_ready_i || slot_i[rd_slot_q].killed))) begin
      rf_busy_o[rd_slot_q] = 1'b1;
    end
    // the distance from the head wraps in its own width, unsigned
    for (int n = 0; n < OutDepth; n++) begin
      distance = OutPtrW'(n) - out_head_q;
      if (OutCountW'(distance) < out_count_q && !(out_pop && distance == '0)) begin
        rf_busy_o[out_q[n].slot] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET

  // held offer
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rfwr_valid_o && !rfwr_ready_i |=> rfwr_valid_o && $stable(
      rfwr_o
  ))
  else $error("cvt_lsu_load_rfwr: register write withdrawn or changed while held");

  // nothing new of a killed slot
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rfwr_valid_o && !offered_q |-> !slot_i[rfwr_o.tag].killed)
  else $error("cvt_lsu_load_rfwr: register write of killed slot %0d offered", rfwr_o.tag);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rfwr_valid_o |-> slot_i[rfwr_o.tag].valid && rfwr_o.be != '0);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(out_count_q) + 32'(rd_valid_q) <= OutDepth);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_push |-> 32'(out_count_q) < OutDepth || out_pop);

  // the oldest slot with a ready row is served
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid |-> ready[pick_slot][pick_row]);

  for (genvar s = 0; s < LsuSlots; s++) begin : gen_pick_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pick_valid && |ready[s] |-> (pick_slot - head_i) <= (tag_t'(s) - head_i));
  end

  // a slot starts with no row picked
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i |-> !rf_busy_o[alloc_slot_i] &&
      !(rd_valid_q && rd_slot_q == alloc_slot_i));

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
