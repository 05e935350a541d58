module cvt_ctx_fence_props
  import cvt_pkg::*;
#(
    parameter int unsigned DoneBound = 258,
    parameter int unsigned AckBound  = 300
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   ctx_valid_i,
    input logic                   ctx_ready_o,
    input logic                   fence_valid_i,
    input logic                   fence_ready_o,
    input logic                   fence_ack_o,
    input logic     [NumTags-1:0] tag_active_i,
    input logic     [NumTags-1:0] tag_gen_i,
    input gen_ctx_t [NumGens-1:0] gen_ctx_o,
    input logic                   cur_gen_o,
    input logic                   fence_busy_o,
    input logic                   fence_mark_o,
    input logic                   stlb_fence_done_i
);

  localparam int unsigned AgeW = $clog2(AckBound + 2);

  // generations in use
  logic [NumGens-1:0] busy;

  always_comb begin
    busy = '0;
    for (int t = 0; t < NumTags; t++) begin
      if (tag_active_i[t]) begin
        busy[tag_gen_i[t]] = 1'b1;
      end
    end
  end

  logic ctx_take;
  logic fence_take;

  assign ctx_take   = ctx_valid_i && ctx_ready_o;
  assign fence_take = fence_valid_i && fence_ready_o;

  // fence in progress and its age, counted from the mark cycle
  logic            open_q;
  logic            done_seen_q;
  logic [AgeW-1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      done_seen_q <= 1'b0;
      age_q <= '0;
    end else if (fence_take) begin
      open_q <= 1'b1;
      done_seen_q <= 1'b0;
      age_q <= '0;
    end else if (fence_ack_o) begin
      open_q <= 1'b0;
    end else if (open_q) begin
      done_seen_q <= done_seen_q || stlb_fence_done_i;
      if (age_q != AgeW'(AckBound + 1)) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // shared tlb clear completes once per fence, within its bound
  done_in_wait_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !stlb_fence_done_i || (open_q && age_q != '0 && !done_seen_q));
  done_bound_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(open_q && !done_seen_q && age_q == AgeW'(DoneBound)) || stlb_fence_done_i);

`ifdef FORMAL
  // last cycle
  logic                   past_q;
  gen_ctx_t [NumGens-1:0] gen_past_q;
  logic     [NumGens-1:0] busy_past_q;
  logic                   cur_past_q;
  logic                   ack_past_q;
  logic                   done_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_q <= 1'b0;
      busy_past_q <= '0;
      cur_past_q <= 1'b0;
      ack_past_q <= 1'b0;
      done_past_q <= 1'b0;
    end else begin
      past_q <= 1'b1;
      busy_past_q <= busy;
      cur_past_q <= cur_gen_o;
      ack_past_q <= fence_ack_o;
      done_past_q <= stlb_fence_done_i;
    end
  end

  always_ff @(posedge clk_i) begin
    gen_past_q <= gen_ctx_o;
  end

  logic [NumGens-1:0] gen_kept;

  for (genvar g = 0; g < NumGens; g++) begin : g_kept
    assign gen_kept[g] = !past_q || gen_ctx_o[g] == gen_past_q[g] ||
        (!busy_past_q[g] && cur_past_q != 1'(g));
  end

  busy_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ctx_take || !busy[!cur_gen_o]);
  gen_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &gen_kept);
  ack_one_cycle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ack_past_q && fence_ack_o));
  ack_after_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_ack_o == (open_q && done_past_q));
  ack_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fence_ack_o || open_q);
  ack_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !open_q || age_q <= AgeW'(AckBound));
  take_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fence_take || !open_q);
  clear_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !open_q || done_seen_q || age_q <= AgeW'(DoneBound));
  ack_follows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(open_q && done_seen_q) || fence_ack_o);
  busy_span_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_busy_o == open_q);
  mark_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_mark_o == (open_q && age_q == '0));
`else
  busy_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_take |-> !busy[!cur_gen_o])
  else $error("cvt_ctx_fence: context written into a busy generation");
  for (genvar g = 0; g < NumGens; g++) begin : g_kept
    gen_kept_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        busy[g] || cur_gen_o == 1'(g) |=> $stable(
        gen_ctx_o[g]
    ))
    else $error("cvt_ctx_fence: generation %0d changed while busy or current", g);
  end
  ack_one_cycle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_ack_o |=> !fence_ack_o)
  else $error("cvt_ctx_fence: acknowledge longer than one cycle");
  ack_after_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_q && stlb_fence_done_i |=> fence_ack_o)
  else $error("cvt_ctx_fence: no acknowledge in the cycle after the shared tlb clear");
  ack_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_ack_o |-> open_q)
  else $error("cvt_ctx_fence: acknowledge without a fence");
  ack_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q |-> age_q <= AgeW'(AckBound))
  else $error("cvt_ctx_fence: no acknowledge within %0d cycles", AckBound);
  take_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_take |-> !open_q)
  else $error("cvt_ctx_fence: fence accepted while one is in progress");
  busy_span_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_busy_o == open_q)
  else $error("cvt_ctx_fence: element port held over the wrong cycles");
  mark_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_take |=> fence_mark_o ##1 !fence_mark_o)
  else $error("cvt_ctx_fence: mark not in the cycle after acceptance");
`endif

endmodule
