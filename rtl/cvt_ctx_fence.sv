module cvt_ctx_fence
  import cvt_pkg::*;
#(
  parameter cvt_cfg_t Cfg = CvtDefaultCfg,
  parameter type ctx_t = cvt_pkg::ctx_t,
  parameter type fence_t = cvt_pkg::fence_t
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   ctx_valid_i,
  input  ctx_t                   ctx_i,
  output logic                   ctx_ready_o,
  input  logic                   fence_valid_i,
  input  fence_t                 fence_i,
  output logic                   fence_ready_o,
  output logic                   fence_ack_o,
  input  logic [NumTags-1:0]     tag_active_i,
  input  logic [NumTags-1:0]     tag_gen_i,
  output gen_ctx_t [NumGens-1:0] gen_ctx_o,
  output logic                   cur_gen_o,
  output logic [NumGens-1:0]     gen_tlb_ok_o,
  output logic [NumGens-1:0]     gen_fill_ok_o,
  output logic [NumGens-1:0]     gen_release_o,
  output logic                   fence_busy_o,
  output logic                   fence_mark_o,
  output fence_cmd_t             fence_cmd_o,
  input  logic                   stlb_fence_done_i
);

endmodule
