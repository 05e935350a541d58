module cvt_miss_tracker_props
  import cvt_pkg::*;
#(
    parameter cvt_cfg_t Cfg = CvtDefaultCfg,
    localparam int unsigned Entries = Cfg.trk_entries
) (
    // a checker reads only the fields it checks
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   res_valid_o,
    input resolve_t                               res_o,
    input logic                                   vtlb_fill_valid_o,
    input logic                                   stlb_req_valid_o,
    input logic                                   stlb_rsp_valid_i,
    input stlb_rsp_t                              stlb_rsp_i,
    input logic                                   stlb_fill_valid_o,
    input logic                                   walk_req_valid_o,
    input logic                                   walk_rsp_valid_i,
    input walk_rsp_t                              walk_rsp_i,
    input logic                                   walk_rsp_ready_o,
    input logic       [  MaxTrk-1:0]              kill_o,
    input gen_ctx_t   [ NumGens-1:0]              gen_ctx_i,
    input logic       [ NumGens-1:0]              gen_release_i,
    input logic                                   fence_mark_i,
    input fence_cmd_t                             fence_cmd_i,
    input logic       [ Entries-1:0]              valid_q,
    input logic       [ Entries-1:0][     VpnW:0] key_q,
    input logic       [NumPorts-1:0]              m_alloc,
    input logic       [NumPorts-1:0][Entries-1:0] alloc_pick
    /* verilator lint_on UNUSEDSIGNAL */
);

  // results taken since the entry last resolved or was killed
  logic [Entries-1:0] fresh_q;
  res_t [Entries-1:0] fresh_res_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (kill_o[e] || (res_valid_o && res_o.res_trk == trk_t'(e))) begin
          fresh_q[e] <= 1'b0;
        end else if (stlb_rsp_valid_i && stlb_rsp_i.trk == trk_t'(e)) begin
          fresh_q[e] <= stlb_rsp_i.hit;
        end else if (walk_rsp_valid_i && walk_rsp_ready_o && walk_rsp_i.trk == trk_t'(e)) begin
          fresh_q[e] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (stlb_rsp_valid_i && stlb_rsp_i.trk == trk_t'(e)) begin
        fresh_res_q[e] <= '{kind: ResOk, bare: 1'b0, x: stlb_rsp_i.x};
      end else if (walk_rsp_valid_i && walk_rsp_ready_o && walk_rsp_i.trk == trk_t'(e)) begin
        fresh_res_q[e] <= walk_rsp_i.res;
      end
    end
  end

  logic res_fresh;

  assign res_fresh = fresh_q[res_o.res_trk[$clog2(
      Entries
  )-1:0]] && fresh_res_q[res_o.res_trk[$clog2(
      Entries
  )-1:0]] == res_o.res && {1'b0, res_o.res_trk} < (TrkW + 1)'(Entries);

  // tracker full at allocation
  logic [NumPorts-1:0] alloc_found;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign alloc_found[p] = !m_alloc[p] || alloc_pick[p] != '0;
  end

  // one entry per key
  logic keys_unique;

  always_comb begin
    keys_unique = 1'b1;
    for (int unsigned e = 0; e < Entries; e++) begin
      for (int unsigned f = e + 1; f < Entries; f++) begin
        if (valid_q[e] && valid_q[f] && key_q[e] == key_q[f]) begin
          keys_unique = 1'b0;
        end
      end
    end
  end

  // every entry that a fence or a generation release covers is killed
  logic kill_complete;

  always_comb begin
    kill_complete = 1'b1;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (valid_q[e] && !kill_o[e] && (gen_release_i[key_q[e][0]] || (fence_mark_i &&
          (!fence_cmd_i.asid_valid || gen_ctx_i[key_q[e][0]].asid == fence_cmd_i.asid)))) begin
        kill_complete = 1'b0;
      end
    end
  end

  logic mark_quiet;

  assign mark_quiet = !res_valid_o && !vtlb_fill_valid_o && !stlb_fill_valid_o &&
      !stlb_req_valid_o && !walk_req_valid_o && !walk_rsp_ready_o;

`ifdef FORMAL
  not_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &alloc_found);
  unique_key_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keys_unique);
  mark_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fence_mark_i || mark_quiet);
  fresh_result_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !res_valid_o || res_fresh);
  kill_complete_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill_complete);
`else
  not_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &alloc_found)
  else $error("cvt_miss_tracker: no free entry for a missing lookup");
  unique_key_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keys_unique)
  else $error("cvt_miss_tracker: two valid entries share a key");
  mark_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_mark_i |-> mark_quiet)
  else $error("cvt_miss_tracker: resolve, fill or start in the mark cycle");
  fresh_result_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_o |-> res_fresh)
  else
    $error(
        "cvt_miss_tracker: entry %0d resolved without a result taken since its kill", res_o.res_trk
    );
  kill_complete_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill_complete)
  else $error("cvt_miss_tracker: covered entry not killed");
`endif

endmodule
