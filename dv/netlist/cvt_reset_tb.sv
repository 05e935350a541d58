module cvt_reset_tb
  import cvt_pkg::*;
#(
    parameter int unsigned ResetCycles = 4,
    parameter int unsigned MaxCycles   = 3000,
    parameter int unsigned MemLatency  = 3
);

  localparam logic [PpnW-1:0] RootPpn = 44'h80000;
  localparam logic [PpnW-1:0] GigaPpn = 44'h40000;
  localparam logic [VaW-1:0] GatherBase = 64'h4000_0000;
  localparam int unsigned GatherBeats = 2;
  localparam int unsigned Insns = 3;

  logic      clk = 1'b0;
  logic      rst_n;

  logic      elem_valid;
  elem_req_t elem;
  logic      elem_ready;
  logic      result_valid;
  result_t   result;
  logic      result_ready;
  logic      fault_valid;
  fault_t    fault;
  logic      fault_ready;
  logic      ctx_valid;
  ctx_t      ctx;
  logic      ctx_ready;
  logic      fence_valid;
  fence_t    fence;
  logic      fence_ready;
  logic      fence_ack;
  logic      mem_req_valid;
  mem_req_t  mem_req;
  logic      mem_req_ready;
  logic      mem_rsp_valid;
  mem_rsp_t  mem_rsp;
  logic      mem_rsp_ready;

  cvt_top u_top (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .elem_valid_i   (elem_valid),
      .elem_i         (elem),
      .elem_ready_o   (elem_ready),
      .result_valid_o (result_valid),
      .result_o       (result),
      .result_ready_i (result_ready),
      .fault_valid_o  (fault_valid),
      .fault_o        (fault),
      .fault_ready_i  (fault_ready),
      .ctx_valid_i    (ctx_valid),
      .ctx_i          (ctx),
      .ctx_ready_o    (ctx_ready),
      .fence_valid_i  (fence_valid),
      .fence_i        (fence),
      .fence_ready_o  (fence_ready),
      .fence_ack_o    (fence_ack),
      .mem_req_valid_o(mem_req_valid),
      .mem_req_o      (mem_req),
      .mem_req_ready_i(mem_req_ready),
      .mem_rsp_valid_i(mem_rsp_valid),
      .mem_rsp_i      (mem_rsp),
      .mem_rsp_ready_o(mem_rsp_ready)
  );

  always #5 clk = ~clk;

  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  logic [7:0] controls;
  assign controls = {
    elem_ready,
    result_valid,
    fault_valid,
    ctx_ready,
    fence_ready,
    fence_ack,
    mem_req_valid,
    mem_rsp_ready
  };

  int unsigned records;
  int unsigned groups;
  int unsigned acks;
  int unsigned reads;

  // control outputs, sampled at the falling edge once the rising edge has settled
  always @(negedge clk) begin
    if ($isunknown(controls)) begin
      $error("cycle %0d, reset %b: unknown control output, elem_ready to mem_rsp_ready %b", cycle,
             rst_n, controls);
      $finish;
    end
    if (cycle > MaxCycles) begin
      $error("cycle %0d: the run did not end within %0d cycles", cycle, MaxCycles);
      $finish;
    end
    if (!rst_n && controls != '0) begin
      $error("cycle %0d: valid or ready output high in reset (%b)", cycle, controls);
      $finish;
    end
    if (mem_req_valid && $isunknown({mem_req.tag, mem_req.op})) begin
      $error("cycle %0d: unknown memory request tag or operation", cycle);
      $finish;
    end
    if (fault_valid && $isunknown({fault.tag, fault.outcome})) begin
      $error("cycle %0d: unknown fault record tag or outcome", cycle);
      $finish;
    end
  end

  // memory with a fixed latency, every read a 1 GiB leaf
  walk_tag_t   rsp_tags[$];
  int unsigned rsp_due [$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (mem_req_valid && mem_req_ready) begin
        rsp_tags.push_back(mem_req.tag);
        rsp_due.push_back(cycle + MemLatency);
        reads++;
      end
      if (mem_rsp_valid && mem_rsp_ready) begin
        void'(rsp_tags.pop_front());
        void'(rsp_due.pop_front());
      end
      if (result_valid && result_ready) groups++;
      if (fault_valid && fault_ready) begin
        records++;
        if (fault.outcome != OutcomeComplete) begin
          $error("cycle %0d: instruction %0d ended with outcome %0d", cycle, fault.tag,
                 fault.outcome);
          $finish;
        end
      end
      if (fence_ack) acks++;
    end
  end

  always @(negedge clk) begin
    mem_rsp_valid <= 1'b0;
    mem_rsp <= '0;
    if (rst_n && rsp_tags.size() > 0 && rsp_due[0] <= cycle) begin
      mem_rsp_valid <= 1'b1;
      mem_rsp.tag   <= rsp_tags[0];
      mem_rsp.data  <= pte_t'({GigaPpn, 10'h0}) | pte_t'(8'hc7);
    end
  end

  // drivers
  task automatic step();
    @(posedge clk);
    @(negedge clk);
  endtask

  task automatic idle_inputs();
    elem_valid = 1'b0;
    elem = '0;
    ctx_valid = 1'b0;
    ctx = '0;
    fence_valid = 1'b0;
    fence = '0;
  endtask

  function automatic elem_req_t beat(tag_t tag, logic last, logic [VaW-1:0] base, int first);
    elem_req_t b = '0;
    b.tag  = tag;
    b.size = 2'd3;
    b.last = last;
    for (int lane = 0; lane < NumLanes; lane++) begin
      b.lane[lane].active = 1'b1;
      b.lane[lane].idx = elem_idx_t'(first + lane);
      b.lane[lane].va = base + 64'((first + lane) * 'h1000 + lane * 8);
    end
    return b;
  endfunction

  // ready depends on state alone, so its value at the falling edge holds at the next rising edge
  task automatic send_beat(elem_req_t b);
    elem_valid = 1'b1;
    elem = b;
    while (elem_ready !== 1'b1) step();
    step();
    elem_valid = 1'b0;
    elem = '0;
  endtask

  initial begin
    int unsigned waited;

    // everything unknown while reset is held
    #1 rst_n = 1'b0;
    elem_valid = 1'bx;
    elem = 'x;
    result_ready = 1'bx;
    fault_ready = 1'bx;
    ctx_valid = 1'bx;
    ctx = 'x;
    fence_valid = 1'bx;
    fence = 'x;
    mem_req_ready = 1'bx;
    repeat (ResetCycles) step();

    rst_n = 1'b1;
    idle_inputs();
    result_ready  = 1'b1;
    fault_ready   = 1'b1;
    mem_req_ready = 1'b1;
    #1;
    if ({elem_ready, ctx_ready, fence_ready, mem_rsp_ready} !== 4'b1111) begin
      $error("first cycle after reset: a port is not ready (elem %b ctx %b fence %b mem_rsp %b)",
             elem_ready, ctx_ready, fence_ready, mem_rsp_ready);
      $finish;
    end

    // first cycle: a bare beat under the reset generation and a switch to Sv39
    ctx_valid = 1'b1;
    ctx.mode = SatpSv39;
    ctx.asid = asid_t'(1);
    ctx.root_ppn = RootPpn;
    ctx.priv = PrivS;
    elem_valid = 1'b1;
    elem = beat(tag_t'(0), 1'b1, 64'h1000, 0);
    step();
    idle_inputs();

    // a gather that walks, then one that hits, with the result port stalled now and then
    fork
      forever begin
        @(negedge clk);
        result_ready = (cycle % 3) != 0;
      end
    join_none
    for (int b = 0; b < GatherBeats; b++) begin
      send_beat(beat(tag_t'(1), b == GatherBeats - 1, GatherBase, b * NumLanes));
    end
    send_beat(beat(tag_t'(2), 1'b1, GatherBase, 0));

    waited = 0;
    while (records < Insns && waited < MaxCycles) begin
      step();
      waited++;
    end
    if (records < Insns) begin
      $error("cycle %0d: %0d of %0d fault records after %0d cycles", cycle, records, Insns,
             MaxCycles);
      $finish;
    end

    // flush-all fence
    fence_valid = 1'b1;
    while (fence_ready !== 1'b1) step();
    step();
    fence_valid = 1'b0;
    waited = 0;
    while (acks == 0 && waited < MaxCycles) begin
      step();
      waited++;
    end
    if (acks == 0) begin
      $error("cycle %0d: no fence acknowledge", cycle);
      $finish;
    end

    repeat (8) step();
    $display(
        "PASS reset from unknown values: %0d cycles, %0d groups, %0d records, %0d reads, %0d acks",
        cycle, groups, records, reads, acks);
    $finish;
  end

endmodule
