module cvt_stlb
  import cvt_pkg::*;
#(
  parameter cvt_cfg_t Cfg = CvtDefaultCfg
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              req_valid_i,
  input  stlb_req_t         req_i,
  output logic              req_ready_o,
  output logic              rsp_valid_o,
  output stlb_rsp_t         rsp_o,
  input  logic [MaxTrk-1:0] kill_i,
  input  logic              fill_valid_i,
  input  stlb_fill_t        fill_i,
  input  logic              fence_mark_i,
  input  fence_cmd_t        fence_cmd_i,
  output logic              fence_done_o
);

endmodule
