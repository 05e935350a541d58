module cvt_page_walker_tb
  import cvt_pkg::*;
#(
    parameter bit Sv48  = 1'b1,
    parameter bit Napot = 1'b1,
    parameter bit HwAd  = 1'b1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   req_valid_i,
    input  trk_t                   req_trk_i,
    input  vpn_t                   req_vpn_i,
    input  logic                   req_gen_i,
    output logic                   req_ready_o,
    output logic                   rsp_valid_o,
    output trk_t                   rsp_trk_o,
    output logic      [       1:0] rsp_kind_o,
    output logic                   rsp_bare_o,
    output ppn_t                   rsp_ppn_o,
    output logic      [       2:0] rsp_psize_o,
    output logic      [       6:0] rsp_flags_o,
    input  logic                   rsp_ready_i,
    input  logic      [MaxTrk-1:0] kill_i,
    input  logic                   grant_valid_i,
    input  trk_t                   grant_trk_i,
    input  logic      [       3:0] ctx0_mode_i,
    input  asid_t                  ctx0_asid_i,
    input  ppn_t                   ctx0_root_i,
    input  logic      [       1:0] ctx0_priv_i,
    input  logic                   ctx0_sum_i,
    input  logic                   ctx0_mxr_i,
    input  logic      [       3:0] ctx1_mode_i,
    input  asid_t                  ctx1_asid_i,
    input  ppn_t                   ctx1_root_i,
    input  logic      [       1:0] ctx1_priv_i,
    input  logic                   ctx1_sum_i,
    input  logic                   ctx1_mxr_i,
    input  logic      [       1:0] gen_tlb_ok_i,
    input  logic      [       1:0] gen_fill_ok_i,
    input  logic                   fence_mark_i,
    input  logic                   fence_asid_valid_i,
    input  asid_t                  fence_asid_i,
    input  logic                   fence_va_valid_i,
    input  vpn_t                   fence_vpn_i,
    output logic                   mem_req_valid_o,
    output walk_tag_t              mem_req_tag_o,
    output logic                   mem_req_cas_o,
    output pa_t                    mem_req_addr_o,
    output pte_t                   mem_req_cmp_o,
    output pte_t                   mem_req_swap_o,
    input  logic                   mem_req_ready_i,
    input  logic                   mem_rsp_valid_i,
    input  walk_tag_t              mem_rsp_tag_i,
    input  pte_t                   mem_rsp_data_i,
    input  logic                   mem_rsp_err_i,
    output logic                   mem_rsp_ready_o
);

  function automatic cvt_cfg_t build_cfg();
    cvt_cfg_t cfg;
    cfg       = CvtDefaultCfg;
    cfg.sv48  = Sv48;
    cfg.napot = Napot;
    cfg.hw_ad = HwAd;
    return cfg;
  endfunction

  localparam cvt_cfg_t Cfg = build_cfg();

  walk_req_t                req;
  walk_rsp_t                rsp;
  gen_ctx_t   [NumGens-1:0] gen_ctx;
  fence_cmd_t               fence_cmd;
  mem_req_t                 mem_req;
  mem_rsp_t                 mem_rsp;

  assign req = '{trk: req_trk_i, vpn: req_vpn_i, gen: req_gen_i};

  assign gen_ctx[0] = '{
          mode: satp_mode_e'(ctx0_mode_i),
          asid: ctx0_asid_i,
          root_ppn: ctx0_root_i,
          priv: priv_e'(ctx0_priv_i),
          sum: ctx0_sum_i,
          mxr: ctx0_mxr_i
      };
  assign gen_ctx[1] = '{
          mode: satp_mode_e'(ctx1_mode_i),
          asid: ctx1_asid_i,
          root_ppn: ctx1_root_i,
          priv: priv_e'(ctx1_priv_i),
          sum: ctx1_sum_i,
          mxr: ctx1_mxr_i
      };

  assign fence_cmd = '{
          asid_valid: fence_asid_valid_i,
          asid: fence_asid_i,
          va_valid: fence_va_valid_i,
          vpn: fence_vpn_i
      };

  assign mem_rsp = '{tag: mem_rsp_tag_i, data: mem_rsp_data_i, err: mem_rsp_err_i};

  cvt_page_walker #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid_i),
      .req_i          (req),
      .req_ready_o    (req_ready_o),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_o          (rsp),
      .rsp_ready_i    (rsp_ready_i),
      .kill_i         (kill_i),
      .grant_valid_i  (grant_valid_i),
      .grant_trk_i    (grant_trk_i),
      .gen_ctx_i      (gen_ctx),
      .gen_tlb_ok_i   (gen_tlb_ok_i),
      .gen_fill_ok_i  (gen_fill_ok_i),
      .fence_mark_i   (fence_mark_i),
      .fence_cmd_i    (fence_cmd),
      .mem_req_valid_o(mem_req_valid_o),
      .mem_req_o      (mem_req),
      .mem_req_ready_i(mem_req_ready_i),
      .mem_rsp_valid_i(mem_rsp_valid_i),
      .mem_rsp_i      (mem_rsp),
      .mem_rsp_ready_o(mem_rsp_ready_o)
  );

  assign rsp_trk_o = rsp.trk;
  assign rsp_kind_o = rsp.res.kind;
  assign rsp_bare_o = rsp.res.bare;
  assign rsp_ppn_o = rsp.res.x.ppn;
  assign rsp_psize_o = rsp.res.x.psize;
  assign rsp_flags_o = {
    rsp.res.x.r, rsp.res.x.w, rsp.res.x.x, rsp.res.x.u, rsp.res.x.g, rsp.res.x.a, rsp.res.x.d
  };
  assign mem_req_tag_o = mem_req.tag;
  assign mem_req_cas_o = mem_req.op == MemCas;
  assign mem_req_addr_o = mem_req.addr;
  assign mem_req_cmp_o = mem_req.cmp;
  assign mem_req_swap_o = mem_req.swap;

endmodule
