module cvt_ctx_fence
  import cvt_pkg::*;
#(
    parameter cvt_cfg_t Cfg = CvtDefaultCfg,
    parameter type ctx_t = cvt_pkg::ctx_t,
    parameter type fence_t = cvt_pkg::fence_t
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     ctx_valid_i,
    input  ctx_t                     ctx_i,
    output logic                     ctx_ready_o,
    input  logic                     fence_valid_i,
    input  fence_t                   fence_i,
    output logic                     fence_ready_o,
    output logic                     fence_ack_o,
    input  logic       [NumTags-1:0] tag_active_i,
    input  logic       [NumTags-1:0] tag_gen_i,
    output gen_ctx_t   [NumGens-1:0] gen_ctx_o,
    output logic                     cur_gen_o,
    output logic       [NumGens-1:0] gen_tlb_ok_o,
    output logic       [NumGens-1:0] gen_fill_ok_o,
    output logic       [NumGens-1:0] gen_release_o,
    output logic                     fence_busy_o,
    output logic                     fence_mark_o,
    output fence_cmd_t               fence_cmd_o,
    input  logic                     stlb_fence_done_i
);

  typedef enum logic [1:0] {
    FenceIdle,
    FenceMark,
    FenceWait,
    FenceAck
  } fence_state_e;

  localparam gen_ctx_t ResetCtx = '{
      mode: SatpBare,
      asid: '0,
      root_ppn: '0,
      priv: PrivM,
      sum: 1'b0,
      mxr: 1'b0
  };

  // asid bits above the configured width are dropped here, so every unit compares full width
  localparam asid_t AsidMask = asid_t'((32'd1 << Cfg.asid_width) - 32'd1);

  gen_ctx_t [NumGens-1:0] gen_q;
  logic cur_q;
  fence_state_e fence_state_q;
  fence_state_e fence_state_d;
  fence_cmd_t fence_cmd_q;

  logic [NumGens-1:0] gen_busy;
  logic ctx_take;
  logic fence_take;
  gen_ctx_t ctx_new;

  // generation use
  always_comb begin
    gen_busy = '0;
    for (int t = 0; t < NumTags; t++) begin
      if (tag_active_i[t]) begin
        gen_busy[tag_gen_i[t]] = 1'b1;
      end
    end
  end

  // a non-current generation that shares the ASID but not the table must not hit
  logic asid_alias;

  assign asid_alias = gen_q[0].asid == gen_q[1].asid &&
      (gen_q[0].root_ppn != gen_q[1].root_ppn || gen_q[0].mode != gen_q[1].mode);

  for (genvar g = 0; g < NumGens; g++) begin : g_gen
    assign gen_release_o[g] = cur_q != 1'(g) && !gen_busy[g];
    assign gen_fill_ok_o[g] = cur_q == 1'(g);
    assign gen_tlb_ok_o[g]  = cur_q == 1'(g) || !asid_alias;
  end

  assign gen_ctx_o = gen_q;
  assign cur_gen_o = cur_q;

  // context port
  assign ctx_ready_o = rst_ni && gen_release_o[!cur_q];
  assign ctx_take = ctx_valid_i && ctx_ready_o;

  assign ctx_new.mode = satp_mode_e'(ctx_i.mode);
  assign ctx_new.asid = asid_t'(ctx_i.asid) & AsidMask;
  assign ctx_new.root_ppn = ppn_t'(ctx_i.root_ppn);
  assign ctx_new.priv = priv_e'(ctx_i.priv);
  assign ctx_new.sum = ctx_i.sum;
  assign ctx_new.mxr = ctx_i.mxr;

  // fence sequence
  assign fence_ready_o = rst_ni && fence_state_q == FenceIdle;
  assign fence_take = fence_valid_i && fence_ready_o;

  always_comb begin
    fence_state_d = fence_state_q;
    unique case (fence_state_q)
      FenceIdle: if (fence_take) fence_state_d = FenceMark;
      FenceMark: fence_state_d = FenceWait;
      FenceWait: if (stlb_fence_done_i) fence_state_d = FenceAck;
      FenceAck:  fence_state_d = FenceIdle;
      default:   fence_state_d = FenceIdle;
    endcase
  end

  assign fence_busy_o = fence_state_q != FenceIdle;
  assign fence_mark_o = fence_state_q == FenceMark;
  assign fence_ack_o  = fence_state_q == FenceAck;
  assign fence_cmd_o  = fence_cmd_q;

  // registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= {NumGens{ResetCtx}};
      cur_q <= 1'b0;
      fence_state_q <= FenceIdle;
      fence_cmd_q <= '0;
    end else begin
      if (ctx_take) begin
        gen_q[!cur_q] <= ctx_new;
        cur_q <= !cur_q;
      end
      fence_state_q <= fence_state_d;
      if (fence_take) begin
        fence_cmd_q.asid_valid <= fence_i.rs2_nz;
        fence_cmd_q.asid <= asid_t'(fence_i.asid) & AsidMask;
        fence_cmd_q.va_valid <= fence_i.rs1_nz;
        fence_cmd_q.vpn <= vpn_t'(fence_i.va[PgOffW+:VpnW]);
      end
    end
  end

  // build checks
  if (Cfg.asid_width > AsidW) begin : g_asid_check
    $error("ASID width above the port width");
  end

`ifndef SYNTHESIS
  // the assertions take the asynchronous reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  logic legal_mode;

  assign legal_mode = ctx_i.mode == SatpBare || ctx_i.mode == SatpSv39 ||
      (Cfg.sv48 && ctx_i.mode == SatpSv48);

  ctx_mode_legal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_valid_i |-> legal_mode)
  else $error("cvt_ctx_fence: satp mode %0d is not supported", ctx_i.mode);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_i && !ctx_ready_o |=> ctx_valid_i && $stable(
      ctx_i
  ))
  else $error("cvt_ctx_fence: context request dropped or changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fence_valid_i && !fence_ready_o |=> fence_valid_i && $stable(
      fence_i
  ))
  else $error("cvt_ctx_fence: fence request dropped or changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_take |-> !gen_busy[!cur_q])
  else $error("cvt_ctx_fence: busy generation written");

  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_take |-> fence_state_q == FenceIdle)
  else $error("cvt_ctx_fence: second fence accepted while one is in progress");

  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_ack_o |=> !fence_ack_o)
  else $error("cvt_ctx_fence: acknowledge longer than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_mark_o |=> !fence_mark_o)
  else $error("cvt_ctx_fence: mark longer than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stlb_fence_done_i |-> fence_state_q == FenceWait)
  else $error("cvt_ctx_fence: fence done outside the wait for it");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
