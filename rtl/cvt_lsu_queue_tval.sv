module cvt_lsu_queue_tval
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic            start_valid_i,
    input tag_t            start_slot_i,
    input elem_idx_t       start_k_i,
    input logic            start_part2_i,
    input logic            start_form_tval_i,
    input lsu_form_e       start_form_i,
    input logic      [2:0] start_nf_i,
    input logic      [1:0] start_eew_i,
    input logic      [1:0] start_idx_eew_i,
    input va_t             start_base_i,
    input va_t             start_stride_i,

    input tag_mask_t killed_i,
    input tag_mask_t op_busy_i,

    output logic      busy_o,
    output tag_t      slot_o,
    output logic      done_valid_o,
    output elem_idx_t done_k_o,
    output logic      done_part2_o,
    output elem_idx_t done_seg_o,
    output logic      done_tval_valid_o,
    output va_t       done_tval_o,

    output logic     tval_req_valid_o,
    output tag_t     tval_req_slot_o,
    output reg_idx_t tval_req_vreg_o,
    input  logic     tval_req_ready_i,
    input  logic     tval_rsp_valid_i,
    input  vreg_t    tval_rsp_i
);

  localparam int unsigned OffsetW = ElemIdxW + 3;
  localparam int unsigned IndexOffW = $clog2(VlenBytes);
  localparam va_t LineMask = {{(VaW - LineOffW) {1'b0}}, {LineOffW{1'b1}}};

  typedef enum logic [3:0] {
    StIdle,
    StSeg,
    StField,
    StAdd,
    StMul,
    StReq,
    StRsp,
    StIndex,
    StLine,
    StDone
  } state_e;

  state_e                  state_q;
  state_e                  state_d;
  tag_t                    slot_q;
  elem_idx_t               k_q;
  logic                    part2_q;
  logic                    form_tval_q;
  lsu_form_e               form_q;
  logic      [        2:0] nf_q;
  logic      [        1:0] eew_q;
  logic      [        1:0] idx_eew_q;
  elem_idx_t               seg_q;
  va_t                     acc_q;
  va_t                     addend_q;
  va_t                     stride_q;
  elem_idx_t               multiplier_q;

  logic                    killed;
  logic      [OffsetW-1:0] seg_times_nf;
  logic      [        2:0] field;
  logic      [OffsetW-1:0] index_byte;
  va_t                     index_value;
  va_t                     index_mask;
  logic                    last_bit;

  assign killed = killed_i[slot_q];
  assign busy_o = state_q != StIdle;
  assign slot_o = slot_q;

  // field within the segment, k - i x NF as shifts and adds
  always_comb begin
    seg_times_nf = OffsetW'(seg_q);
    for (int b = 0; b < 3; b++) begin
      if (nf_q[b]) begin
        seg_times_nf = seg_times_nf + (OffsetW'(seg_q) << b);
      end
    end
    field = 3'(OffsetW'(k_q) - seg_times_nf);
  end

  // index element i of the refetched register, zero-extended
  assign index_byte = OffsetW'(seg_q) << idx_eew_q;
  always_comb begin
    logic [VlenBits+VaW-1:0] padded;
    index_mask = '1;
    unique case (idx_eew_q)
      2'd0: index_mask = va_t'(8'hff);
      2'd1: index_mask = va_t'(16'hffff);
      2'd2: index_mask = va_t'(32'hffff_ffff);
      default: index_mask = '1;
    endcase
    padded = {VaW'(0), tval_rsp_i};
    index_value = padded[{1'b0, index_byte[IndexOffW-1:0], 3'b000}+:VaW] & index_mask;
  end

  assign last_bit = (multiplier_q >> 1) == '0;

  assign tval_req_valid_o = state_q == StReq;
  assign tval_req_slot_o = slot_q;
  assign tval_req_vreg_o = reg_idx_t'(index_byte >> IndexOffW);

  assign done_valid_o = state_q == StDone && !killed;
  assign done_k_o = k_q;
  assign done_part2_o = part2_q;
  assign done_seg_o = seg_q;
  assign done_tval_valid_o = form_tval_q;
  assign done_tval_o = acc_q;

  // next state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (start_valid_i) begin
          state_d = StSeg;
        end
      end
      StSeg: begin
        state_d = form_tval_q ? StField : StDone;
      end
      StField: begin
        state_d = StAdd;
      end
      StAdd: begin
        unique case (form_q)
          FormUnit: state_d = part2_q ? StLine : StDone;
          FormStrided: state_d = StMul;
          default: state_d = StReq;
        endcase
      end
      StMul: begin
        if (last_bit) begin
          state_d = part2_q ? StLine : StDone;
        end
      end
      StReq: begin
        if (tval_req_ready_i) begin
          state_d = StRsp;
        end
      end
      StRsp: begin
        if (tval_rsp_valid_i) begin
          state_d = StIndex;
        end else if (killed && !op_busy_i[slot_q]) begin
          state_d = StIdle;
        end
      end
      StIndex: begin
        state_d = part2_q ? StLine : StDone;
      end
      StLine: begin
        state_d = StDone;
      end
      default: begin
        state_d = StIdle;
      end
    endcase

    // A killed slot needs no record, so the work stops at once. A refetch already
    // offered or in flight is still seen through, because its answer must not be
    // taken for the next one.
    if (killed && !(state_q inside {StIdle, StReq, StRsp})) begin
      state_d = StIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      slot_q <= '0;
      k_q <= '0;
      part2_q <= 1'b0;
      form_tval_q <= 1'b0;
      form_q <= FormUnit;
      nf_q <= '0;
      eew_q <= '0;
      idx_eew_q <= '0;
      seg_q <= '0;
      multiplier_q <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == StIdle && start_valid_i) begin
        slot_q <= start_slot_i;
        k_q <= start_k_i;
        part2_q <= start_part2_i;
        form_tval_q <= start_form_tval_i;
        form_q <= start_form_i;
        nf_q <= start_nf_i;
        eew_q <= start_eew_i;
        idx_eew_q <= start_idx_eew_i;
      end
      if (state_q == StSeg) begin
        seg_q <= field_seg(k_q, nf_q);
      end
      if (state_q == StField) begin
        multiplier_q <= seg_q;
      end
      if (state_q == StMul) begin
        multiplier_q <= multiplier_q >> 1;
      end
    end
  end

  // address datapath
  always_ff @(posedge clk_i) begin
    unique case (state_q)
      StIdle: begin
        if (start_valid_i) begin
          acc_q <= start_base_i;
          stride_q <= start_stride_i;
        end
      end
      StField: begin
        if (form_q == FormUnit) begin
          addend_q <= va_t'(k_q) << eew_q;
        end else begin
          addend_q <= va_t'(field) << eew_q;
        end
      end
      StAdd: begin
        acc_q <= va_sum(acc_q, addend_q, 1'b0);
      end
      StMul: begin
        if (multiplier_q[0]) begin
          acc_q <= va_sum(acc_q, stride_q, 1'b0);
        end
        stride_q <= stride_q << 1;
      end
      StRsp: begin
        if (tval_rsp_valid_i) begin
          addend_q <= index_value;
        end
      end
      StIndex: begin
        acc_q <= va_sum(acc_q, addend_q, 1'b0);
      end
      StLine: begin
        acc_q <= va_sum(acc_q | LineMask, '0, 1'b1);
      end
      default: begin
      end
    endcase
  end

`ifndef SYNTHESIS
  a_refetch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tval_req_valid_o && !tval_req_ready_i |=>
      tval_req_valid_o && $stable(
      tval_req_slot_o
  ) && $stable(
      tval_req_vreg_o
  ));

  m_refetch_answer :
  assume property (@(posedge clk_i) disable iff (!rst_ni) tval_rsp_valid_i |-> state_q == StRsp);

  a_refetch_abandoned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StRsp && state_d == StIdle |-> killed && !op_busy_i[slot_q]);
`endif

endmodule
