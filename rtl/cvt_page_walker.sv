module cvt_page_walker
  import cvt_pkg::*;
#(
  parameter cvt_cfg_t Cfg = CvtDefaultCfg,
  parameter type mem_req_t = cvt_pkg::mem_req_t,
  parameter type mem_rsp_t = cvt_pkg::mem_rsp_t
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   req_valid_i,
  input  walk_req_t              req_i,
  output logic                   req_ready_o,
  output logic                   rsp_valid_o,
  output walk_rsp_t              rsp_o,
  input  logic                   rsp_ready_i,
  input  logic [MaxTrk-1:0]      kill_i,
  input  logic                   grant_valid_i,
  input  trk_t                   grant_trk_i,
  input  gen_ctx_t [NumGens-1:0] gen_ctx_i,
  input  logic [NumGens-1:0]     gen_tlb_ok_i,
  input  logic [NumGens-1:0]     gen_fill_ok_i,
  input  logic                   fence_mark_i,
  input  fence_cmd_t             fence_cmd_i,
  output logic                   mem_req_valid_o,
  output mem_req_t               mem_req_o,
  input  logic                   mem_req_ready_i,
  input  logic                   mem_rsp_valid_i,
  input  mem_rsp_t               mem_rsp_i,
  output logic                   mem_rsp_ready_o
);

endmodule
