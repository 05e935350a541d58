module cvt_lsu_rfwr_fault_props
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       instr_valid_i,
    input logic [2:0] instr_nf_i,
    input logic [1:0] instr_eew_i,
    input logic [1:0] instr_emul_i,
    input logic       instr_ready_o,
    input tag_t       instr_tag_o,

    input lsu_slot_t [LsuSlots-1:0] slot_o,

    input logic     rd_en_o,
    input tag_t     rd_slot_o,
    input reg_idx_t rd_row_o,

    input logic     rfwr_valid_o,
    input tag_t     rfwr_tag_o,
    input reg_idx_t rfwr_vreg_o,
    input vreg_be_t rfwr_be_o,
    input logic     rfwr_ready_i
);

  localparam int unsigned FieldW = ElemIdxW + 3;

  // shape of the instruction that holds each slot
  logic [LsuSlots-1:0][2:0] nf_q;
  logic [LsuSlots-1:0][1:0] eew_q;
  logic [LsuSlots-1:0][1:0] emul_q;
  logic                     held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nf_q   <= '0;
      eew_q  <= '0;
      emul_q <= '0;
      held_q <= 1'b0;
    end else begin
      held_q <= rfwr_valid_o && !rfwr_ready_i;
      if (instr_valid_i && instr_ready_o) begin
        nf_q[instr_tag_o]   <= instr_nf_i;
        eew_q[instr_tag_o]  <= instr_eew_i;
        emul_q[instr_tag_o] <= instr_emul_i;
      end
    end
  end

  // lowest fault of the slot in the cycle each row was read
  logic      [LsuSlots-1:0][GroupRegs-1:0] read_fault_q;
  elem_idx_t [LsuSlots-1:0][GroupRegs-1:0] read_fault_k_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_fault_q <= '0;
    end else if (rd_en_o) begin
      read_fault_q[rd_slot_o][rd_row_o] <= slot_o[rd_slot_o].fault;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_o) begin
      read_fault_k_q[rd_slot_o][rd_row_o] <= slot_o[rd_slot_o].fault_k;
    end
  end

  // field index of each byte of the written row, rows being field-major
  logic     [FieldW-1:0] field_k[VlenBytes];
  vreg_be_t              above;

  always_comb begin
    logic [2:0] nf;
    logic [1:0] eew;
    logic [1:0] emul;
    logic [2:0] field;
    logic [2:0] reg_in_field;
    logic [FieldW-1:0] group_byte;
    logic [FieldW-1:0] seg;
    nf = nf_q[rfwr_tag_o];
    eew = eew_q[rfwr_tag_o];
    emul = emul_q[rfwr_tag_o];
    field = rfwr_vreg_o >> emul;
    reg_in_field = rfwr_vreg_o & ((3'd1 << emul) - 3'd1);
    for (int b = 0; b < VlenBytes; b++) begin
      group_byte = (FieldW'(reg_in_field) << LineOffW) + FieldW'(b);
      seg = group_byte >> eew;
      field_k[b] = seg * (FieldW'(nf) + FieldW'(1)) + FieldW'(field);
      above[b] = read_fault_q[rfwr_tag_o][rfwr_vreg_o] &&
          field_k[b] >= FieldW'(read_fault_k_q[rfwr_tag_o][rfwr_vreg_o]);
    end
  end

  logic below_ok;

  assign below_ok = !rfwr_valid_o || held_q || (rfwr_be_o & above) == '0;

`ifdef FORMAL
  rfwr_below_fault_a :
  assert property (@(posedge clk_i) !rst_ni || below_ok);
`else
  // verilator lint_off SYNCASYNCNET
  rfwr_below_fault_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rfwr_valid_o && !held_q |-> (rfwr_be_o & above) == '0)
  else
    $error(
        "cvt_lsu_rfwr_fault_props: register write of slot %0d row %0d enables bytes at or above field %0d",
        rfwr_tag_o,
        rfwr_vreg_o,
        read_fault_k_q[rfwr_tag_o][rfwr_vreg_o]
    );
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
