module cvt_miss_tracker
  import cvt_pkg::*;
#(
  parameter cvt_cfg_t Cfg = CvtDefaultCfg
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic [NumPorts-1:0]      t2_valid_i,
  input  vtlb_rsp_t [NumPorts-1:0] t2_i,
  output logic [NumPorts-1:0]      m_wr_valid_o,
  output slot_wr_t [NumPorts-1:0]  m_wr_o,
  output logic [CreditW-1:0]       credit_ret_o,
  output logic                     res_valid_o,
  output resolve_t                 res_o,
  output logic                     vtlb_fill_valid_o,
  output vtlb_fill_t               vtlb_fill_o,
  output logic                     stlb_req_valid_o,
  output stlb_req_t                stlb_req_o,
  input  logic                     stlb_req_ready_i,
  input  logic                     stlb_rsp_valid_i,
  input  stlb_rsp_t                stlb_rsp_i,
  output logic                     stlb_fill_valid_o,
  output stlb_fill_t               stlb_fill_o,
  output logic                     walk_req_valid_o,
  output walk_req_t                walk_req_o,
  input  logic                     walk_req_ready_i,
  input  logic                     walk_rsp_valid_i,
  input  walk_rsp_t                walk_rsp_i,
  output logic                     walk_rsp_ready_o,
  output logic [MaxTrk-1:0]        kill_o,
  input  logic [MaxTrk-1:0]        trk_pending_i,
  input  logic                     grant_valid_i,
  input  trk_t                     grant_trk_i,
  input  gen_ctx_t [NumGens-1:0]   gen_ctx_i,
  input  logic [NumGens-1:0]       gen_tlb_ok_i,
  input  logic [NumGens-1:0]       gen_fill_ok_i,
  input  logic [NumGens-1:0]       gen_release_i,
  input  logic                     fence_mark_i,
  input  fence_cmd_t               fence_cmd_i
);

endmodule
