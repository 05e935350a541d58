module cvt_lsu_commit_props
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic instr_valid_i,
    input logic instr_store_i,
    input logic instr_ready_o,
    input tag_t instr_tag_o,

    input logic commit_valid_i,
    input tag_t commit_tag_i,

    input logic elem_valid_o,
    input tag_t elem_tag_o,
    input logic elem_store_o
);

  logic instr_fire;

  assign instr_fire = instr_valid_i && instr_ready_o;

  // store bit and commit of the instruction that holds each slot
  tag_mask_t store_q;
  tag_mask_t committed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_q <= '0;
      committed_q <= '0;
    end else begin
      if (commit_valid_i) begin
        committed_q[commit_tag_i] <= 1'b1;
      end
      if (instr_fire) begin
        store_q[instr_tag_o] <= instr_store_i;
        committed_q[instr_tag_o] <= 1'b0;
      end
    end
  end

  logic store_beat;
  logic commit_ok;

  assign store_beat = elem_valid_o && (elem_store_o || store_q[elem_tag_o]);
  assign commit_ok  = !store_beat || committed_q[elem_tag_o];

`ifdef FORMAL
  store_commit_a :
  assert property (@(posedge clk_i) !rst_ni || commit_ok);
`else
  // verilator lint_off SYNCASYNCNET
  store_commit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_beat |-> committed_q[elem_tag_o])
  else $error("cvt_lsu_commit_props: store beat of slot %0d before its commit", elem_tag_o);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
