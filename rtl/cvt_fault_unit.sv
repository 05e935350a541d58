module cvt_fault_unit
  import cvt_pkg::*;
#(
  parameter cvt_cfg_t Cfg = CvtDefaultCfg,
  parameter type result_t = cvt_pkg::result_t,
  parameter type fault_t = cvt_pkg::fault_t
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     alloc_valid_i,
  input  sb_alloc_t                alloc_i,
  output logic                     alloc_ready_o,
  output sb_idx_t                  alloc_idx_o,
  input  logic [NumPorts-1:0]      t2_valid_i,
  input  vtlb_rsp_t [NumPorts-1:0] t2_i,
  input  logic [NumPorts-1:0]      m_wr_valid_i,
  input  slot_wr_t [NumPorts-1:0]  m_wr_i,
  input  logic                     res_valid_i,
  input  resolve_t                 res_i,
  input  gen_ctx_t [NumGens-1:0]   gen_ctx_i,
  output logic                     result_valid_o,
  output result_t                  result_o,
  input  logic                     result_ready_i,
  output logic                     fault_valid_o,
  output fault_t                   fault_o,
  input  logic                     fault_ready_i,
  output logic [NumTags-1:0]       tag_squash_o,
  output logic [NumTags-1:0]       tag_done_o,
  output logic [MaxTrk-1:0]        trk_pending_o,
  output logic                     grant_valid_o,
  output trk_t                     grant_trk_o
);

endmodule
