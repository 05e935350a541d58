// the wrappers sample the reset in their assumptions as well as in their models
/* verilator lint_off SYNCASYNCNET */
module cvt_ctx_fence_formal
  import cvt_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 ctx_valid_i,
    input ctx_t                 ctx_i,
    input logic                 fence_valid_i,
    input fence_t               fence_i,
    input logic   [NumTags-1:0] tag_active_i,
    input logic   [NumTags-1:0] tag_gen_i,
    input logic                 stlb_fence_done_i
);

  localparam cvt_cfg_t Cfg = CvtDefaultCfg;

  logic                     ctx_ready;
  logic                     fence_ready;
  logic                     fence_ack;
  gen_ctx_t   [NumGens-1:0] gen_ctx;
  logic                     cur_gen;
  logic       [NumGens-1:0] gen_tlb_ok;
  logic       [NumGens-1:0] gen_fill_ok;
  logic       [NumGens-1:0] gen_release;
  logic                     fence_busy;
  logic                     fence_mark;
  fence_cmd_t               fence_cmd;

  // reset in the first cycle; the formal flow starts this register from its declared value
  /* verilator lint_off PROCASSINIT */
  logic                     started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // requests held until taken
  logic   ctx_wait_q;
  ctx_t   ctx_held_q;
  logic   fence_wait_q;
  fence_t fence_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_wait_q   <= 1'b0;
      fence_wait_q <= 1'b0;
    end else begin
      ctx_wait_q   <= ctx_valid_i && !ctx_ready;
      fence_wait_q <= fence_valid_i && !fence_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    ctx_held_q   <= ctx_i;
    fence_held_q <= fence_i;
  end

  always_comb begin
    if (rst_ni && ctx_wait_q) assume (ctx_valid_i && ctx_i == ctx_held_q);
    if (rst_ni && fence_wait_q) assume (fence_valid_i && fence_i == fence_held_q);
  end

  cvt_ctx_fence #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ctx_valid_i      (ctx_valid_i),
      .ctx_i            (ctx_i),
      .ctx_ready_o      (ctx_ready),
      .fence_valid_i    (fence_valid_i),
      .fence_i          (fence_i),
      .fence_ready_o    (fence_ready),
      .fence_ack_o      (fence_ack),
      .tag_active_i     (tag_active_i),
      .tag_gen_i        (tag_gen_i),
      .gen_ctx_o        (gen_ctx),
      .cur_gen_o        (cur_gen),
      .gen_tlb_ok_o     (gen_tlb_ok),
      .gen_fill_ok_o    (gen_fill_ok),
      .gen_release_o    (gen_release),
      .fence_busy_o     (fence_busy),
      .fence_mark_o     (fence_mark),
      .fence_cmd_o      (fence_cmd),
      .stlb_fence_done_i(stlb_fence_done_i)
  );

  cvt_ctx_fence_props u_props (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ctx_valid_i      (ctx_valid_i),
      .ctx_ready_o      (ctx_ready),
      .fence_valid_i    (fence_valid_i),
      .fence_ready_o    (fence_ready),
      .fence_ack_o      (fence_ack),
      .tag_active_i     (tag_active_i),
      .tag_gen_i        (tag_gen_i),
      .gen_ctx_o        (gen_ctx),
      .cur_gen_o        (cur_gen),
      .fence_busy_o     (fence_busy),
      .fence_mark_o     (fence_mark),
      .stlb_fence_done_i(stlb_fence_done_i)
  );

  // outputs that no property reads
  logic unused;
  assign unused = ^{gen_tlb_ok, gen_fill_ok, gen_release, fence_cmd};

endmodule
