module cvt_lsu_rfwr_props
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic instr_valid_i,
    input logic instr_ready_o,
    input tag_t instr_tag_o,

    input logic cpl_valid_o,
    input tag_t cpl_tag_o,

    input lsu_slot_t [LsuSlots-1:0] slot_o,

    input logic rfwr_valid_o,
    input tag_t rfwr_tag_o,
    input logic rfwr_ready_i
);

  // records offered to each slot's instruction, and a write held from the last cycle
  tag_mask_t cpl_seen_q;
  logic      held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_seen_q <= '0;
      held_q <= 1'b0;
    end else begin
      held_q <= rfwr_valid_o && !rfwr_ready_i;
      if (cpl_valid_o) begin
        cpl_seen_q[cpl_tag_o] <= 1'b1;
      end
      if (instr_valid_i && instr_ready_o) begin
        cpl_seen_q[instr_tag_o] <= 1'b0;
      end
    end
  end

  logic live_ok;
  logic kill_ok;
  logic done_ok;

  always_comb begin
    live_ok = !rfwr_valid_o || slot_o[rfwr_tag_o].valid;
    kill_ok = !rfwr_valid_o || held_q || !slot_o[rfwr_tag_o].killed;
    done_ok = !rfwr_valid_o || (!cpl_seen_q[rfwr_tag_o] &&
        (rfwr_ready_i || !(cpl_valid_o && cpl_tag_o == rfwr_tag_o)));
  end

`ifdef FORMAL
  rfwr_live_a :
  assert property (@(posedge clk_i) !rst_ni || live_ok);
  rfwr_not_killed_a :
  assert property (@(posedge clk_i) !rst_ni || kill_ok);
  rfwr_before_cpl_a :
  assert property (@(posedge clk_i) !rst_ni || done_ok);
`else
  // verilator lint_off SYNCASYNCNET
  rfwr_live_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rfwr_valid_o |-> slot_o[rfwr_tag_o].valid)
  else $error("cvt_lsu_rfwr_props: register write of slot %0d, which is not valid", rfwr_tag_o);

  rfwr_not_killed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rfwr_valid_o && !held_q |-> !slot_o[rfwr_tag_o].killed)
  else $error("cvt_lsu_rfwr_props: register write of slot %0d offered after its kill", rfwr_tag_o);

  rfwr_before_cpl_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rfwr_valid_o |-> done_ok)
  else
    $error(
        "cvt_lsu_rfwr_props: register write of slot %0d after its completion record",
        rfwr_tag_o
    );
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
