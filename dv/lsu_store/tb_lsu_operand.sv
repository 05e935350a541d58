module tb_lsu_operand;
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;

  localparam int unsigned Latency = 3;
  localparam int unsigned Timeout = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic                       opreq_valid;
  lsu_opreq_t                 opreq;
  logic                       opreq_ready;
  logic                       opdata_valid;
  lsu_opdata_t                opdata;
  logic                       opdata_ready;
  logic                       alloc_valid;
  tag_t                       alloc_slot;
  logic                       free_valid;
  tag_t                       free_slot;
  lsu_slot_t   [LsuSlots-1:0] slot;
  lsu_instr_t  [LsuSlots-1:0] instr;
  vreg_t       [LsuSlots-1:0] mask;
  tag_mask_t                  mask_valid;
  logic                       idx_valid;
  lsu_index_t                 idx;
  logic                       idx_pop;
  logic                       sd_wr_valid;
  tag_t                       sd_wr_slot;
  reg_idx_t                   sd_wr_row;
  vreg_t                      sd_wr_data;
  rows_t       [LsuSlots-1:0] sd_rows;
  logic                       tval_req_valid;
  tag_t                       tval_req_slot;
  reg_idx_t                   tval_req_vreg;
  logic                       tval_req_ready;
  logic                       tval_rsp_valid;
  vreg_t                      tval_rsp;
  tag_mask_t                  op_busy;

  cvt_lsu_operand u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .opreq_valid_o   (opreq_valid),
      .opreq_o         (opreq),
      .opreq_ready_i   (opreq_ready),
      .opdata_valid_i  (opdata_valid),
      .opdata_i        (opdata),
      .opdata_ready_o  (opdata_ready),
      .alloc_valid_i   (alloc_valid),
      .alloc_slot_i    (alloc_slot),
      .free_valid_i    (free_valid),
      .free_slot_i     (free_slot),
      .slot_i          (slot),
      .slot_instr_i    (instr),
      .mask_o          (mask),
      .mask_valid_o    (mask_valid),
      .idx_valid_o     (idx_valid),
      .idx_o           (idx),
      .idx_pop_i       (idx_pop),
      .sd_wr_valid_o   (sd_wr_valid),
      .sd_wr_slot_o    (sd_wr_slot),
      .sd_wr_row_o     (sd_wr_row),
      .sd_wr_data_o    (sd_wr_data),
      .sd_rows_o       (sd_rows),
      .tval_req_valid_i(tval_req_valid),
      .tval_req_slot_i (tval_req_slot),
      .tval_req_vreg_i (tval_req_vreg),
      .tval_req_ready_o(tval_req_ready),
      .tval_rsp_valid_o(tval_rsp_valid),
      .tval_rsp_o      (tval_rsp),
      .op_busy_o       (op_busy)
  );

  // instruction of each slot, numbered in program order
  int   serial              [LsuSlots];
  int   next_serial = 0;
  tag_t alloc_ptr = '0;
  tag_t free_ptr = '0;
  int   in_flight = 0;
  int   index_popped        [LsuSlots];
  int   retire_rows         [LsuSlots];
  rows_t rows_requested     [LsuSlots];
  bit   mask_requested      [LsuSlots];
  bit   retired_open        [LsuSlots];
  int   open_retires = 0;
  int   errors = 0;
  int   reset_cycle = 0;
  int   cycle = 0;
  int   ready_percent = 100;
  int   pop_percent = 100;
  int   tval_percent = 0;
  int   pops = 0;
  int   first_pop = -1;
  int   last_pop = -1;

  // register contents, unique to instruction, kind and register
  function automatic vreg_t reg_data(int number, lsu_op_kind_e kind, reg_idx_t vreg);
    vreg_t data;
    for (int w = 0; w < VlenBits / 32; w++) begin
      data[w*32+:32] = 32'(number * 7919 + int'(kind) * 104729 + int'(vreg) * 31 + w * 131071) ^
          32'h5a5a_0000;
    end
    return data;
  endfunction

  // register file: data in request order, Latency cycles after the request
  typedef struct {
    int           number;
    tag_t         slot;
    lsu_op_kind_e kind;
    reg_idx_t     vreg;
    int           due;
  } pending_t;

  pending_t   pending_q     [$];
  pending_t   tval_q        [$];
  logic       held_q = 1'b0;
  lsu_opreq_t held_req_q;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (held_q && (!opreq_valid || opreq != held_req_q)) begin
        $error("operand request changed before it was taken");
        errors++;
      end
      if (opreq_valid && !held_q && slot[opreq.tag].killed &&
          !(tval_req_valid && tval_req_ready)) begin
        $error("new operand request of killed slot %0d", opreq.tag);
        errors++;
      end
      if (opreq_valid && !held_q && !slot[opreq.tag].valid) begin
        $error("operand request of slot %0d, which is free", opreq.tag);
        errors++;
      end
      if (opreq_valid && opreq_ready) begin
        pending_t p;
        p.number = serial[opreq.tag];
        p.slot = opreq.tag;
        p.kind = opreq.kind;
        p.vreg = opreq.vreg;
        p.due = cycle + Latency;
        pending_q.push_back(p);
        if (opreq.kind == OpData) begin
          if (rows_requested[opreq.tag][opreq.vreg]) begin
            $error("store data row %0d of slot %0d requested twice", opreq.vreg, opreq.tag);
            errors++;
          end
          rows_requested[opreq.tag][opreq.vreg] = 1'b1;
        end
        if (opreq.kind == OpMask) begin
          if (mask_requested[opreq.tag]) begin
            $error("mask of slot %0d requested twice", opreq.tag);
            errors++;
          end
          mask_requested[opreq.tag] = 1'b1;
        end
      end
      held_q <= opreq_valid && !opreq_ready;
      held_req_q <= opreq;
      if (!opdata_ready && cycle > reset_cycle + 1) begin
        $error("operand data ready low out of reset");
        errors++;
      end
    end
  end

  always @(negedge clk) begin
    opdata_valid <= 1'b0;
    if (rst_n && pending_q.size() != 0 && pending_q[0].due <= cycle) begin
      pending_t p;
      p = pending_q.pop_front();
      opdata_valid <= 1'b1;
      opdata.data  <= reg_data(p.number, p.kind, p.vreg);
    end
    opreq_ready <= $urandom_range(99) < ready_percent;
  end

  // store data rows and masks
  always @(posedge clk) begin
    if (rst_n && sd_wr_valid) begin
      if (!instr[sd_wr_slot].store || slot[sd_wr_slot].killed) begin
        $error("store data written for slot %0d", sd_wr_slot);
        errors++;
      end
      if (sd_rows[sd_wr_slot][sd_wr_row]) begin
        $error("store data row %0d of slot %0d written twice", sd_wr_row, sd_wr_slot);
        errors++;
      end
      if (sd_wr_data !== reg_data(serial[sd_wr_slot], OpData, sd_wr_row)) begin
        $error("wrong store data in row %0d of slot %0d", sd_wr_row, sd_wr_slot);
        errors++;
      end
    end
    for (int s = 0; s < LsuSlots; s++) begin
      if (rst_n && mask_valid[s]) begin
        vreg_t expected;
        expected = instr[s].masked ? reg_data(serial[s], OpMask, '0) : '1;
        if (mask[s] !== expected) begin
          $error("wrong mask in slot %0d", s);
          errors++;
        end
      end
    end
  end

  // address generator: pops index registers in program order
  int agu_serial = 0;

  function automatic logic indexed(tag_t s);
    return instr[s].form == FormIdxUnord || instr[s].form == FormIdxOrd;
  endfunction

  // the oldest live indexed instruction with registers still to come
  function automatic logic agu_slot(output tag_t current);
    tag_t s;
    s = free_ptr;
    for (int n = 0; n < in_flight; n++) begin
      if (slot[s].valid && !slot[s].killed && indexed(
              s
          ) && index_popped[s] < (1 << instr[s].idx_emul)) begin
        current = s;
        return 1'b1;
      end
      s++;
    end
    current = '0;
    return 1'b0;
  endfunction

  always @(negedge clk) begin
    tag_t current;
    logic ours;
    ours = agu_slot(current) && idx.slot == current;
    idx_pop <= 1'b0;
    if (rst_n && idx_valid && ours && $urandom_range(99) < pop_percent) begin
      idx_pop <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && idx_pop) begin
      tag_t s;
      s = idx.slot;
      if (!idx_valid) begin
        $error("index popped while empty");
        errors++;
      end else if (slot[s].killed) begin
        // an entry whose kill is not yet visible at the head can be popped and is dropped
      end else begin
        if (!indexed(
                s
            ) || idx.vreg != reg_idx_t'(index_popped[s]) || idx.data !== reg_data(
                serial[s], OpIndex, idx.vreg
            )) begin
          $error("wrong index register: slot %0d vreg %0d, expected vreg %0d", s, idx.vreg,
                 index_popped[s]);
          errors++;
        end
        if (serial[s] < agu_serial) begin
          $error("index register out of program order");
          errors++;
        end
        agu_serial = serial[s];
        index_popped[s]++;
        pops++;
        if (first_pop < 0) begin
          first_pop = cycle;
        end
        last_pop = cycle;
      end
    end
  end

  // tval refetches and their responses
  logic tval_fire_q = 1'b0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (tval_req_valid && tval_fire_q) begin
        tval_req_valid <= 1'b0;
      end
      if ((!tval_req_valid || tval_fire_q) && ($urandom_range(99) < tval_percent)) begin
        tag_t s;
        s = tag_t'($urandom);
        // the oldest slot may be freed at this edge, so it gets no new request
        if (slot[s].valid && !slot[s].killed && indexed(s) && s != free_ptr) begin
          tval_req_valid <= 1'b1;
          tval_req_slot  <= s;
          tval_req_vreg  <= reg_idx_t'($urandom_range((1 << instr[s].idx_emul) - 1));
        end
      end
    end
  end

  always @(posedge clk) begin
    tval_fire_q <= tval_req_valid && tval_req_ready;
    if (rst_n && tval_req_valid && tval_req_ready) begin
      pending_t p;
      p.number = serial[tval_req_slot];
      p.slot   = tval_req_slot;
      p.vreg   = tval_req_vreg;
      tval_q.push_back(p);
    end
    if (rst_n && tval_rsp_valid) begin
      pending_t p;
      p = tval_q.pop_front();
      if (tval_rsp !== reg_data(p.number, OpIndex, p.vreg)) begin
        $error("wrong tval register");
        errors++;
      end
    end
  end

  // queue: allocation, kill and free in ring order; a slot waits for its tval responses
  function automatic logic tval_pending(tag_t s);
    if (tval_req_valid && tval_req_slot == s) begin
      return 1'b1;
    end
    foreach (tval_q[n]) begin
      if (tval_q[n].slot == s) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic finished(tag_t s);
    int regs;
    regs = (int'(instr[s].nf) + 1) << instr[s].emul;
    if (slot[s].killed) begin
      return 1'b1;
    end
    if (!mask_valid[s]) begin
      return 1'b0;
    end
    if (indexed(s) && index_popped[s] != (1 << instr[s].idx_emul)) begin
      return 1'b0;
    end
    if (instr[s].store && sd_rows[s] != rows_t'((1 << regs) - 1)) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // a store or masked instruction with a mask or row not yet requested
  function automatic logic unrequested(tag_t s);
    int regs;
    regs = (int'(instr[s].nf) + 1) << instr[s].emul;
    if (instr[s].masked && !mask_requested[s]) begin
      return 1'b1;
    end
    return instr[s].store && rows_requested[s] != rows_t'((1 << regs) - 1);
  endfunction

  // The record of a slot is taken once retire_rows of its store data rows are requested, as
  // after a fault or with no active field. A negative count waits for every operand.
  function automatic logic retired(tag_t s);
    return retire_rows[s] >= 0 && $countones(rows_requested[s]) >= retire_rows[s];
  endfunction

  task automatic allocate(lsu_instr_t in, int retire = -1);
    while (in_flight == LsuSlots) begin
      @(negedge clk);
    end
    instr[alloc_ptr] = in;
    slot[alloc_ptr] = '0;
    slot[alloc_ptr].valid = 1'b1;
    serial[alloc_ptr] = next_serial;
    index_popped[alloc_ptr] = 0;
    retire_rows[alloc_ptr] = retire;
    rows_requested[alloc_ptr] = '0;
    mask_requested[alloc_ptr] = 1'b0;
    retired_open[alloc_ptr] = 1'b0;
    next_serial++;
    alloc_valid = 1'b1;
    alloc_slot  = alloc_ptr;
    alloc_ptr++;
    in_flight++;
    @(negedge clk);
    alloc_valid = 1'b0;
  endtask

  always @(negedge clk) begin
    for (int s = 0; s < LsuSlots; s++) begin
      if (rst_n && slot[s].valid && !slot[s].killed && retired(s) && unrequested(s) &&
          !retired_open[s]) begin
        retired_open[s] = 1'b1;
        open_retires++;
      end
    end
    if (rst_n && free_valid) begin
      slot[free_slot] = '0;
      retire_rows[free_slot] = -1;
      free_ptr++;
      in_flight--;
      free_valid = 1'b0;
    end else if (rst_n && in_flight != 0 && slot[free_ptr].valid && (finished(
            free_ptr
        ) || retired(
            free_ptr
        )) && !op_busy[free_ptr] && !(alloc_valid && alloc_slot == free_ptr) && !tval_pending(
            free_ptr
        )) begin
      for (int n = 0; n < pending_q.size(); n++) begin
        if (pending_q[n].slot == free_ptr) begin
          $error("slot %0d freed with operand data outstanding but op_busy low", free_ptr);
          errors++;
        end
      end
      if (!finished(free_ptr)) begin
        $error("slot %0d freed with operands left: mask requested %0d, rows requested %b",
               free_ptr, mask_requested[free_ptr], rows_requested[free_ptr]);
        errors++;
      end
      free_valid = 1'b1;
      free_slot  = free_ptr;
    end
  end

  // kill a slot and every younger one
  task automatic kill(tag_t s);
    tag_t t;
    t = s;
    while (t != alloc_ptr) begin
      if (slot[t].valid) begin
        slot[t].killed = 1'b1;
      end
      t++;
    end
  endtask

  function automatic lsu_instr_t make(lsu_form_e form, logic store, logic masked, int nf, int emul,
                                      int idx_emul);
    lsu_instr_t in;
    in = '0;
    in.form = form;
    in.store = store;
    in.masked = masked;
    in.nf = 3'(nf - 1);
    in.emul = 2'(emul);
    in.idx_emul = 2'(idx_emul);
    in.eew = 2'd3;
    in.idx_eew = 2'd3;
    in.evl = evl_t'(64);
    return in;
  endfunction

  function automatic lsu_instr_t random_instr();
    lsu_form_e form;
    int        nf;
    int        emul;
    form = lsu_form_e'($urandom_range(3));
    nf   = $urandom_range(8, 1);
    emul = 0;
    while ((nf << (emul + 1)) <= 8 && $urandom_range(
        1
    ) == 1) begin
      emul++;
    end
    return make(form, 1'($urandom), 1'($urandom), nf, emul, $urandom_range(3));
  endfunction

  task automatic drain(string name);
    int wait_cycles;
    wait_cycles = 0;
    while (in_flight != 0 && wait_cycles < Timeout) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (wait_cycles >= Timeout) begin
      $error("%s: timed out with %0d instructions in flight", name, in_flight);
      errors++;
    end
    repeat (8) @(negedge clk);
    if (op_busy != '0 || pending_q.size() != 0 || idx_valid) begin
      $error("%s: operand fetch busy after the last instruction", name);
      errors++;
    end
  endtask

  // index registers a cycle since the last check
  task automatic check_rate(string name);
    real rate;
    rate = real'(pops) / real'(last_pop - first_pop + 1);
    $display("index registers, %s: %0d in %0d cycles, %.2f a cycle, %.1f elements of 64 bits",
             name, pops, last_pop - first_pop + 1, rate, rate * 8.0);
    if (rate * 8.0 < 6.0) begin
      $error("index registers below six 64-bit elements a cycle");
      errors++;
    end
    pops = 0;
    first_pop = -1;
  endtask

  // a run that hangs fails
  initial begin
    repeat (100000) @(posedge clk);
    $error("FAIL tb_lsu_operand: no end after 100000 cycles");
    $finish;
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    alloc_valid = 1'b0;
    alloc_slot = '0;
    free_valid = 1'b0;
    free_slot = '0;
    slot = '0;
    instr = '0;
    idx_pop = 1'b0;
    opdata_valid = 1'b0;
    opdata = '0;
    opreq_ready = 1'b0;
    tval_req_valid = 1'b0;
    tval_req_slot = '0;
    tval_req_vreg = '0;

    repeat (3) @(posedge clk);
    if (opreq_valid || opdata_ready || tval_req_ready || idx_valid || sd_wr_valid ||
        mask_valid != '0) begin
      $error("valid or ready output high in reset");
      errors++;
    end
    @(negedge clk);
    rst_n = 1'b1;
    reset_cycle = cycle;
    @(negedge clk);

    // index registers of back-to-back gathers with 64-bit indices
    for (int n = 0; n < 24; n++) begin
      allocate(make(FormIdxUnord, 1'b0, 1'b0, 1, 3, 3));
    end
    drain("index rate");
    check_rate("back-to-back gathers");

    // masks, store data and index registers mixed, with back-pressure and tval refetches
    ready_percent = 60;
    pop_percent   = 50;
    tval_percent  = 20;
    for (int n = 0; n < 200; n++) begin
      allocate(random_instr());
      repeat ($urandom_range(3)) @(negedge clk);
    end
    drain("mixed");

    // kills at random points
    for (int n = 0; n < 200; n++) begin
      allocate(random_instr());
      if ($urandom_range(4) == 0) begin
        repeat ($urandom_range(6)) @(negedge clk);
        kill(tag_t'(alloc_ptr - tag_t'($urandom_range(in_flight, 1))));
      end
    end
    drain("kill");

    // Masked stores whose record is taken at allocation, as on a fault, while their mask and
    // store data rows are not yet requested. The queue frees a retired slot once op_busy is
    // low, so op_busy must stay high until every row is requested and answered.
    ready_percent = 25;
    tval_percent  = 0;
    open_retires  = 0;
    for (int n = 0; n < 60; n++) begin
      allocate(make(FormUnit, 1'b1, 1'b1, 1, 3, 0), (n % 3 != 2) ? 0 : -1);
    end
    drain("early retire");
    $display("early retire: %0d slots retired with operands still to request", open_retires);
    if (open_retires == 0) begin
      $error("early retire: no slot retired with operands still to request");
      errors++;
    end

    // A masked load retired at allocation into an empty queue, with the port refusing every
    // request. op_busy comes from registered state, so in the cycle after the allocation
    // pulse, while the mask request is first offered, only the mask still to request keeps
    // the slot from being freed.
    ready_percent = 0;
    allocate(make(FormUnit, 1'b0, 1'b1, 1, 0, 0), 0);
    if (!op_busy[tag_t'(alloc_ptr - tag_t'(1))]) begin
      $error("mask retire: slot %0d not busy with its mask still to request",
             tag_t'(alloc_ptr - tag_t'(1)));
      errors++;
    end
    ready_percent = 15;
    drain("mask retire");

    // Masked segment stores of NF 4 to 8 at EMUL 1, retired once two rows are requested, as a
    // store with no active field whose empty last beat and record go ahead of its data. The
    // masks of the masked loads between them and of the next store take request slots
    // between the rows.
    ready_percent = 15;
    open_retires  = 0;
    for (int n = 0; n < 60; n++) begin
      if (n % 4 == 3) begin
        allocate(make(FormUnit, 1'b0, 1'b1, 1, 0, 0), 0);
      end else begin
        allocate(make(FormUnit, 1'b1, 1'b1, 4 + n % 5, 0, 0), 2);
      end
    end
    drain("segment store retire");
    $display("segment store retire: %0d slots retired with operands still to request",
             open_retires);
    if (open_retires == 0) begin
      $error("segment store retire: no slot retired with operands still to request");
      errors++;
    end

    if (errors == 0) begin
      $display("PASS tb_lsu_operand");
    end else begin
      $error("FAIL tb_lsu_operand: %0d errors", errors);
    end
    $finish;
  end

endmodule
