module cvt_elem_frontend
  import cvt_pkg::*;
#(
  parameter cvt_cfg_t Cfg = CvtDefaultCfg,
  parameter type elem_req_t = cvt_pkg::elem_req_t
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   elem_valid_i,
  input  elem_req_t              elem_i,
  output logic                   elem_ready_o,
  input  gen_ctx_t [NumGens-1:0] gen_ctx_i,
  input  logic                   cur_gen_i,
  input  logic                   fence_busy_i,
  output logic [NumTags-1:0]     tag_active_o,
  output logic [NumTags-1:0]     tag_gen_o,
  input  logic [NumTags-1:0]     tag_squash_i,
  input  logic [NumTags-1:0]     tag_done_i,
  output logic                   sb_alloc_valid_o,
  output sb_alloc_t              sb_alloc_o,
  input  logic                   sb_alloc_ready_i,
  input  sb_idx_t                sb_alloc_idx_i,
  output logic [NumPorts-1:0]    lk_valid_o,
  output lookup_t [NumPorts-1:0] lk_o,
  input  logic [NumPorts-1:0]    t2_hit_i,
  input  logic [CreditW-1:0]     credit_ret_i
);

endmodule
