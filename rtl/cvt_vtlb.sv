module cvt_vtlb
  import cvt_pkg::*;
#(
  parameter cvt_cfg_t Cfg = CvtDefaultCfg
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic [NumPorts-1:0]      lk_valid_i,
  input  lookup_t [NumPorts-1:0]   lk_i,
  input  gen_ctx_t [NumGens-1:0]   gen_ctx_i,
  input  logic [NumGens-1:0]       gen_tlb_ok_i,
  output logic [NumPorts-1:0]      rsp_valid_o,
  output vtlb_rsp_t [NumPorts-1:0] rsp_o,
  input  logic                     fill_valid_i,
  input  vtlb_fill_t               fill_i,
  input  logic                     fence_mark_i,
  input  fence_cmd_t               fence_cmd_i
);

endmodule
