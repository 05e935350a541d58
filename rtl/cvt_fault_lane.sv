module cvt_fault_lane
  import cvt_pkg::*;
(
  input  sb_lane_t                 lane_i,
  input  logic      [VaW-1:PgOffW] next_page_i,
  input  logic      [NumSlots-1:0] slot_pending_i,
  input  logic      [NumSlots-1:0] slot_resolved_i,
  input  trk_t                     slot_trk_i     [NumSlots],
  input  res_kind_e                slot_check_i   [NumSlots],
  input  logic      [NumSlots-1:0] slot_bare_i,
  input  ppn_t                     slot_ppn_i     [NumSlots],
  input  pgsize_e                  slot_psize_i   [NumSlots],
  output logic                     done_o,
  output logic                     fault_o,
  output res_kind_e                fault_kind_o,
  output va_t                      tval_o,
  output logic                     pending_o,
  output trk_t                     pending_trk_o,
  output pa_t                      pa_o,
  output pgsize_e                  psize_o,
  output pa_t                      pa2_o,
  output pgsize_e                  psize2_o
);

  logic      early;
  logic      first_resolved;
  logic      first_fault;
  logic      first_ok;
  logic      second_resolved;
  logic      second_fault;
  res_kind_e first_check;
  res_kind_e second_check;
  va_t       second_va;
  xlate_t    first_xlate;
  xlate_t    second_xlate;

  assign early = lane_i.early != ResOk;
  assign first_resolved = slot_resolved_i[lane_i.slot1];
  assign first_check = slot_check_i[lane_i.slot1];
  assign second_resolved = slot_resolved_i[lane_i.slot2];
  assign second_check = slot_check_i[lane_i.slot2];

  // first part is checked before the second
  assign first_fault = lane_i.active && (early || (first_resolved && (first_check != ResOk)));
  assign first_ok = lane_i.active && !early && first_resolved && (first_check == ResOk);
  assign second_fault = first_ok && lane_i.part2 && second_resolved && (second_check != ResOk);

  assign done_o = !lane_i.active || first_fault || (first_ok && (!lane_i.part2 || second_resolved));
  assign fault_o = first_fault || second_fault;
  assign fault_kind_o = !first_fault ? second_check : early ? lane_i.early : first_check;

  assign second_va = {next_page_i, {PgOffW{1'b0}}};
  assign tval_o = first_fault ? lane_i.va : second_va;

  // lowest part still waiting on a tracker entry
  assign pending_o = lane_i.active && !early &&
      (slot_pending_i[lane_i.slot1] || (first_ok && lane_i.part2 && slot_pending_i[lane_i.slot2]));
  assign pending_trk_o = slot_pending_i[lane_i.slot1] ? slot_trk_i[lane_i.slot1] :
      slot_trk_i[lane_i.slot2];

  // physical addresses
  always_comb begin
    first_xlate = '0;
    first_xlate.ppn = slot_ppn_i[lane_i.slot1];
    first_xlate.psize = slot_psize_i[lane_i.slot1];
    second_xlate = '0;
    second_xlate.ppn = slot_ppn_i[lane_i.slot2];
    second_xlate.psize = slot_psize_i[lane_i.slot2];

    if (slot_bare_i[lane_i.slot1]) begin
      pa_o = lane_i.va[PaW-1:0];
    end else begin
      pa_o = {xlate_ppn(first_xlate, lane_i.va[PgOffW+:VpnW]), lane_i.va[PgOffW-1:0]};
    end
    psize_o = first_xlate.psize;

    if (slot_bare_i[lane_i.slot2]) begin
      pa2_o = second_va[PaW-1:0];
    end else begin
      pa2_o = {xlate_ppn(second_xlate, second_va[PgOffW+:VpnW]), {PgOffW{1'b0}}};
    end
    psize2_o = second_xlate.psize;
  end

  logic unused;
  assign unused = ^lane_i.idx;

endmodule
