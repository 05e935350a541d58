module cvt_elem_frontend
  import cvt_pkg::*;
#(
    parameter cvt_cfg_t Cfg = CvtDefaultCfg,
    parameter type elem_req_t = cvt_pkg::elem_req_t
) (
    input  logic                     clk_i,
    // rst_ni also gates elem_ready_o
    // verilator lint_off SYNCASYNCNET
    input  logic                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                     elem_valid_i,
    input  elem_req_t                elem_i,
    output logic                     elem_ready_o,
    input  gen_ctx_t  [ NumGens-1:0] gen_ctx_i,
    input  logic                     cur_gen_i,
    input  logic                     fence_busy_i,
    output logic      [ NumTags-1:0] tag_active_o,
    output logic      [ NumTags-1:0] tag_gen_o,
    input  logic      [ NumTags-1:0] tag_squash_i,
    input  logic      [ NumTags-1:0] tag_done_i,
    input  logic                     trap_window_i,
    output logic                     sb_alloc_valid_o,
    output sb_alloc_t                sb_alloc_o,
    input  logic                     sb_alloc_ready_i,
    input  sb_idx_t                  sb_alloc_idx_i,
    output logic      [NumPorts-1:0] lk_valid_o,
    output lookup_t   [NumPorts-1:0] lk_o,
    input  logic      [NumPorts-1:0] t2_hit_i,
    input  logic      [ CreditW-1:0] credit_ret_i
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Parts = 2 * Lanes;
  localparam int unsigned Pages = (Cfg.lookup_ports < NumSlots) ? Cfg.lookup_ports : NumSlots;
  localparam int unsigned CountW = $clog2(Parts + 1);
  localparam int unsigned CreditSumW = CreditW + 2;
  localparam int unsigned PortCountW = $clog2(NumPorts + 1);
  localparam int unsigned SizeW = 2;
  localparam int unsigned Sv39SignBit = 38;
  localparam int unsigned Sv48SignBit = 47;

  localparam logic [SizeW-1:0] Size2Bytes = 2'd1;
  localparam logic [SizeW-1:0] Size4Bytes = 2'd2;
  localparam logic [SizeW-1:0] Size8Bytes = 2'd3;

  typedef logic [CountW-1:0] count_t;
  typedef logic [CreditSumW-1:0] credit_sum_t;

  typedef struct packed {
    tag_t                   tag;
    logic                   gen;
    logic                   store;
    logic                   fof;
    logic [SizeW-1:0]       size;
    logic                   first;
    logic                   last;
    elem_lane_t [Lanes-1:0] lane;
  } beat_t;

  // the page after each lane's first page, and its canonical checks
  typedef struct packed {
    pgnum_t page;
    logic   above_pa;
    logic   sv39_ok;
    logic   sv48_ok;
  } next_page_t;

  typedef struct packed {
    logic      active;
    va_t       va;
    elem_idx_t idx;
    res_kind_e early;
    logic      straddle;
    pgnum_t    page2;
    logic      fault2;
  } split_lane_t;

  typedef struct packed {
    tag_t                    tag;
    logic                    gen;
    logic                    store;
    logic                    fof;
    logic [SizeW-1:0]        size;
    logic                    first;
    logic                    last;
    logic                    bare;
    logic                    user;
    split_lane_t [Lanes-1:0] lane;
  } split_t;

  // instruction tags
  logic        [   NumTags-1:0]            tag_active_q;
  logic        [   NumTags-1:0]            tag_gen_q;
  logic        [   NumTags-1:0]            tag_alloc_q;
  logic        [   NumTags-1:0]            tag_flush_q;
  logic                                    open_q;

  // element port and E0
  beat_t                                   in_beat;
  logic                                    in_fire;
  logic                                    skid_valid_q;
  beat_t                                   skid_q;
  logic                                    e0_valid_q;
  beat_t                                   e0_q;
  beat_t                                   e0_load;
  next_page_t  [     Lanes-1:0]            e0_next;
  next_page_t  [     Lanes-1:0]            e0_next_q;
  logic                                    e0_free;
  logic                                    e0_move;

  // E1
  split_t                                  split;
  logic        [     Parts-1:0]            split_part_valid;
  logic        [     Parts-1:0][Parts-1:0] split_same;

  // E2
  logic                                    e1_valid_q;
  split_t                                  e1_q;
  logic        [     Parts-1:0]            e1_part_valid_q;
  logic        [     Parts-1:0][Parts-1:0] e1_same_q;
  logic        [     Lanes-1:0]            e1_remain_q;
  logic                                    e1_started_q;
  logic                                    e1_done;

  logic                                    flush;
  logic                                    squash;
  logic        [     Parts-1:0]            part_run;
  logic        [     Parts-1:0]            part_new;
  count_t      [     Parts-1:0]            part_count;
  slot_t       [     Parts-1:0]            new_slot;
  slot_t       [     Parts-1:0]            part_slot;
  pgnum_t      [     Parts-1:0]            part_page;
  logic        [     Parts-1:0]            part_fault;
  logic        [     Lanes-1:0]            lane_fit;
  logic        [     Lanes-1:0]            lane_take;
  logic                                    beat_done;

  logic        [  NumSlots-1:0]            slot_fit;
  logic        [  NumSlots-1:0]            slot_used;
  logic        [  NumSlots-1:0]            slot_init;
  logic        [  NumSlots-1:0]            slot_lookup;
  pgnum_t      [  NumSlots-1:0]            slot_page;
  logic        [  NumSlots-1:0]            slot_fault;

  // credits
  logic        [   CreditW-1:0]            credit_q;
  logic        [PortCountW-1:0]            credit_fit;
  logic        [PortCountW-1:0]            credit_need;
  logic        [PortCountW-1:0]            credit_hits;
  logic                                    credit_ok;
  credit_sum_t                             credit_sum;
  logic                                    alloc_fire;

  // lookups
  logic        [  NumPorts-1:0]            lk_valid_q;
  lookup_t     [  NumPorts-1:0]            lk_q;

  // element port
  assign elem_ready_o = rst_ni && !skid_valid_q && !fence_busy_i;
  assign in_fire = elem_valid_i && elem_ready_o;

  // a first beat binds to the generation current in its accept cycle
  always_comb begin
    in_beat.tag   = elem_i.tag;
    in_beat.gen   = open_q ? tag_gen_q[elem_i.tag] : cur_gen_i;
    in_beat.store = elem_i.store;
    in_beat.fof   = elem_i.fof;
    in_beat.size  = elem_i.size;
    in_beat.first = !open_q;
    in_beat.last  = elem_i.last;
    for (int l = 0; l < Lanes; l++) begin
      in_beat.lane[l].active = elem_i.lane[l].active;
      in_beat.lane[l].va = elem_i.lane[l].va;
      in_beat.lane[l].idx = elem_i.lane[l].idx;
    end
  end

  // tag table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_active_q <= '0;
      tag_gen_q <= '0;
      open_q <= 1'b0;
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        if (in_fire && in_beat.first && elem_i.tag == tag_t'(t)) begin
          tag_active_q[t] <= 1'b1;
          tag_gen_q[t] <= cur_gen_i;
        end else if (tag_done_i[t]) begin
          tag_active_q[t] <= 1'b0;
        end
      end
      if (in_fire) begin
        open_q <= !elem_i.last;
      end
    end
  end

  assign tag_active_o = tag_active_q;
  assign tag_gen_o = tag_gen_q;

  // trap flush marks
  // The fault unit learns of an instruction only at its first allocation, so
  // a tag that meets a trap window before then is marked here and all of its
  // entries are allocated flushed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_alloc_q <= '0;
      tag_flush_q <= '0;
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        if (in_fire && in_beat.first && elem_i.tag == tag_t'(t)) begin
          tag_alloc_q[t] <= 1'b0;
          tag_flush_q[t] <= trap_window_i;
        end else begin
          if (alloc_fire && e1_q.tag == tag_t'(t)) begin
            tag_alloc_q[t] <= 1'b1;
          end
          if (tag_done_i[t]) begin
            tag_flush_q[t] <= 1'b0;
          end else if (trap_window_i && tag_active_q[t] && !tag_alloc_q[t]) begin
            tag_flush_q[t] <= 1'b1;
          end
        end
      end
    end
  end

  // E0 register and skid
  // elem_ready_o depends on the skid alone, which keeps it off the E2 stall path,
  // and a beat that arrives while E0 is held parks in the skid
  assign e0_free = !e0_valid_q || e0_move;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e0_valid_q   <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (e0_free) begin
        e0_valid_q <= skid_valid_q || in_fire;
      end
      if (skid_valid_q) begin
        skid_valid_q <= !e0_free;
      end else begin
        skid_valid_q <= in_fire && !e0_free;
      end
    end
  end

  // The second page is incremented ahead of the E0 register to keep the carry
  // chain off the E1 compares.
  assign e0_load = skid_valid_q ? skid_q : in_beat;

  always_comb begin
    logic [VaW-1:PgOffW] next;
    for (int l = 0; l < Lanes; l++) begin
      next = e0_load.lane[l].va[VaW-1:PgOffW] + 1'b1;
      e0_next[l].page = next[PaW-1:PgOffW];
      e0_next[l].above_pa = |next[VaW-1:PaW];
      e0_next[l].sv39_ok = &next[VaW-1:Sv39SignBit] || !(|next[VaW-1:Sv39SignBit]);
      e0_next[l].sv48_ok = &next[VaW-1:Sv48SignBit] || !(|next[VaW-1:Sv48SignBit]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (e0_free && (skid_valid_q || in_fire)) begin
      e0_q      <= e0_load;
      e0_next_q <= e0_next;
    end
    if (in_fire && !e0_free) begin
      skid_q <= in_beat;
    end
  end

  // E1 checks, split and compares
  always_comb begin
    satp_mode_e mode;
    priv_e      priv;
    logic       sv48;
    va_t        va;
    logic       canonical;
    logic       next_canonical;
    pgnum_t     page           [Parts];

    mode = gen_ctx_i[e0_q.gen].mode;
    priv = gen_ctx_i[e0_q.gen].priv;
    sv48 = Cfg.sv48 && mode == SatpSv48;

    split.tag = e0_q.tag;
    split.gen = e0_q.gen;
    split.store = e0_q.store;
    split.fof = e0_q.fof;
    split.size = e0_q.size;
    split.first = e0_q.first;
    split.last = e0_q.last;
    split.bare = mode == SatpBare || priv == PrivM;
    split.user = priv == PrivU;

    for (int l = 0; l < Lanes; l++) begin
      va = e0_q.lane[l].va;

      if (sv48) begin
        canonical = &va[VaW-1:Sv48SignBit] || !(|va[VaW-1:Sv48SignBit]);
        next_canonical = e0_next_q[l].sv48_ok;
      end else begin
        canonical = &va[VaW-1:Sv39SignBit] || !(|va[VaW-1:Sv39SignBit]);
        next_canonical = e0_next_q[l].sv39_ok;
      end

      split.lane[l].active = e0_q.lane[l].active;
      split.lane[l].va = va;
      split.lane[l].idx = e0_q.lane[l].idx;

      if (!e0_q.lane[l].active) begin
        split.lane[l].early = ResOk;
      end else if (split.bare) begin
        split.lane[l].early = (|va[VaW-1:PaW]) ? ResAccessFault : ResOk;
      end else begin
        split.lane[l].early = canonical ? ResOk : ResPageFault;
      end

      unique case (e0_q.size)
        Size2Bytes: split.lane[l].straddle = &va[PgOffW-1:0];
        Size4Bytes: split.lane[l].straddle = &va[PgOffW-1:2] && (|va[1:0]);
        Size8Bytes: split.lane[l].straddle = &va[PgOffW-1:3] && (|va[2:0]);
        default:    split.lane[l].straddle = 1'b0;
      endcase

      split.lane[l].page2 = e0_next_q[l].page;
      split.lane[l].fault2 = split.bare ? e0_next_q[l].above_pa : !next_canonical;

      split_part_valid[2*l] = e0_q.lane[l].active && split.lane[l].early == ResOk;
      split_part_valid[2*l+1] = split_part_valid[2*l] && split.lane[l].straddle;
      page[2*l] = va[PaW-1:PgOffW];
      page[2*l+1] = split.lane[l].page2;
    end

    // a faulting second part never shares a slot with a good page of the same number
    split_same = '0;
    for (int k = 1; k < Parts; k++) begin
      for (int j = 0; j < k; j++) begin
        if (j != k - 1 || k % 2 == 0) begin
          split_same[k][j] = split_part_valid[k] && split_part_valid[j] && page[k] == page[j] &&
              (k % 2 == 1 && split.lane[k/2].fault2) == (j % 2 == 1 && split.lane[j/2].fault2);
        end
      end
    end
  end

  assign e0_move = e0_valid_q && (!e1_valid_q || e1_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q      <= 1'b0;
      e1_part_valid_q <= '0;
      e1_remain_q     <= '0;
      e1_started_q    <= 1'b0;
    end else begin
      if (!e1_valid_q || e1_done) begin
        e1_valid_q <= e0_valid_q;
      end
      if (e0_move) begin
        e1_part_valid_q <= split_part_valid;
        e1_remain_q     <= '1;
        e1_started_q    <= 1'b0;
      end else if (alloc_fire) begin
        e1_remain_q  <= e1_remain_q & ~lane_take;
        e1_started_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (e0_move) begin
      e1_q <= split;
      e1_same_q <= split_same;
    end
  end

  // E2 lane cut at the fifth page
  always_comb begin
    flush  = tag_flush_q[e1_q.tag] || (trap_window_i && e1_q.first && !e1_started_q);
    squash = tag_squash_i[e1_q.tag] || flush;

    for (int k = 0; k < Parts; k++) begin
      part_run[k]   = e1_part_valid_q[k] && e1_remain_q[k/2];
      part_page[k]  = (k % 2 == 0) ? e1_q.lane[k/2].va[PaW-1:PgOffW] : e1_q.lane[k/2].page2;
      part_fault[k] = (k % 2 == 1) && e1_q.lane[k/2].fault2;
    end

    for (int k = 0; k < Parts; k++) begin
      part_new[k] = part_run[k] && !(|(e1_same_q[k] & part_run));
    end

    for (int k = 0; k < Parts; k++) begin
      part_count[k] = '0;
      for (int j = 0; j <= k; j++) begin
        part_count[k] = part_count[k] + count_t'(part_new[j]);
      end
      new_slot[k] = slot_t'(part_count[k] - count_t'(1));
    end

    // squash is applied last to keep it off the page count path
    for (int l = 0; l < Lanes; l++) begin
      lane_fit[l]  = part_count[2*l+1] <= count_t'(Pages);
      lane_take[l] = e1_remain_q[l] && (squash || lane_fit[l]);
    end
    beat_done = squash || (e1_remain_q & ~lane_fit) == '0;

    // part slots
    for (int k = 0; k < Parts; k++) begin
      part_slot[k] = '0;
      if (part_new[k]) begin
        part_slot[k] = new_slot[k];
      end else begin
        for (int j = 0; j < k; j++) begin
          if (part_new[j] && e1_same_q[k][j]) begin
            part_slot[k] = part_slot[k] | new_slot[j];
          end
        end
      end
    end

    for (int s = 0; s < NumSlots; s++) begin
      slot_fit[s]   = 1'b0;
      slot_page[s]  = '0;
      slot_fault[s] = 1'b0;
      if (s < Pages) begin
        for (int k = 0; k < Parts; k++) begin
          if (part_new[k] && lane_fit[k/2] && new_slot[k] == slot_t'(s)) begin
            slot_fit[s]   = 1'b1;
            slot_page[s]  = slot_page[s] | part_page[k];
            slot_fault[s] = slot_fault[s] | part_fault[k];
          end
        end
      end
      slot_used[s]   = slot_fit[s] && !squash;
      slot_init[s]   = slot_used[s] && (e1_q.bare || slot_fault[s]);
      slot_lookup[s] = slot_used[s] && !slot_init[s];
    end
  end

  // credits
  always_comb begin
    credit_fit  = '0;
    credit_hits = '0;
    for (int p = 0; p < NumPorts; p++) begin
      credit_fit  = credit_fit + PortCountW'(slot_fit[p] && !e1_q.bare && !slot_fault[p]);
      credit_hits = credit_hits + PortCountW'(t2_hit_i[p]);
    end
    credit_need = squash ? '0 : credit_fit;
    credit_ok = squash || credit_sum_t'(credit_fit) <= credit_sum_t'(credit_q);
    credit_sum = credit_sum_t'(credit_q) + credit_sum_t'(credit_hits) +
        credit_sum_t'(credit_ret_i) - (alloc_fire ? credit_sum_t'(credit_need) : '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(Cfg.trk_entries);
    end else begin
      credit_q <= credit_sum[CreditW-1:0];
    end
  end

  // scoreboard allocation
  assign sb_alloc_valid_o = e1_valid_q && credit_ok;
  assign alloc_fire = sb_alloc_valid_o && sb_alloc_ready_i;
  assign e1_done = alloc_fire && beat_done;

  always_comb begin
    sb_alloc_o = '0;
    sb_alloc_o.tag = e1_q.tag;
    sb_alloc_o.gen = e1_q.gen;
    sb_alloc_o.store = e1_q.store;
    sb_alloc_o.fof = e1_q.fof;
    sb_alloc_o.size = e1_q.size;
    sb_alloc_o.first = e1_q.first && !e1_started_q;
    sb_alloc_o.last = e1_q.last && beat_done;
    sb_alloc_o.squash_all = squash;
    sb_alloc_o.flush = flush;

    for (int l = 0; l < Lanes; l++) begin
      sb_alloc_o.lane[l].active = e1_q.lane[l].active && lane_take[l];
      sb_alloc_o.lane[l].va = e1_q.lane[l].va;
      sb_alloc_o.lane[l].idx = e1_q.lane[l].idx;
      sb_alloc_o.lane[l].part2 = e1_part_valid_q[2*l+1];
      sb_alloc_o.lane[l].slot1 = part_slot[2*l];
      sb_alloc_o.lane[l].slot2 = part_slot[2*l+1];
      sb_alloc_o.lane[l].early = e1_q.lane[l].early;
    end

    // bare pages and faulting second parts
    sb_alloc_o.slot_used = slot_used;
    sb_alloc_o.slot_init = slot_init;
    for (int s = 0; s < NumSlots; s++) begin
      if (slot_fault[s]) begin
        sb_alloc_o.slot_res[s].kind = e1_q.bare ? ResAccessFault : ResPageFault;
      end else if (e1_q.bare) begin
        sb_alloc_o.slot_res[s].kind = ResOk;
        sb_alloc_o.slot_res[s].bare = 1'b1;
        sb_alloc_o.slot_res[s].x.ppn = ppn_t'(slot_page[s]);
        sb_alloc_o.slot_res[s].x.psize = PgSize4K;
        sb_alloc_o.slot_res[s].x.r = 1'b1;
        sb_alloc_o.slot_res[s].x.w = 1'b1;
        sb_alloc_o.slot_res[s].x.x = 1'b1;
        sb_alloc_o.slot_res[s].x.u = e1_q.user;
        sb_alloc_o.slot_res[s].x.a = 1'b1;
        sb_alloc_o.slot_res[s].x.d = 1'b1;
      end
    end
  end

  // lookups
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_valid_q <= '0;
    end else begin
      lk_valid_q <= alloc_fire ? slot_lookup : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_fire) begin
      for (int s = 0; s < NumPorts; s++) begin
        lk_q[s].vpn <= slot_page[s][VpnW-1:0];
        lk_q[s].gen <= e1_q.gen;
        lk_q[s].store <= e1_q.store;
        lk_q[s].sb <= sb_alloc_idx_i;
        lk_q[s].slot <= slot_t'(s);
      end
    end
  end

  assign lk_valid_o = lk_valid_q;
  assign lk_o = lk_q;

  // unused inputs
  logic unused_bits;
  always_comb begin
    unused_bits = 1'b0;
    for (int g = 0; g < NumGens; g++) begin
      unused_bits = unused_bits ^ (^gen_ctx_i[g].asid) ^ (^gen_ctx_i[g].root_ppn) ^
          gen_ctx_i[g].sum ^ gen_ctx_i[g].mxr;
    end
    for (int s = 0; s < NumSlots; s++) begin
      unused_bits = unused_bits ^ (^slot_page[s][PgNumW-1:VpnW]);
    end
    unused_bits = unused_bits ^ (^credit_sum[CreditSumW-1:CreditW]);
  end

  // build checks
  if (Lanes < 1 || Lanes > NumLanes) begin : g_lanes_check
    $error("lane count out of range");
  end
  if (Pages < 2) begin : g_pages_check
    $error("a straddling element needs two lookup ports");
  end

`ifndef SYNTHESIS

  // address generator order
  logic      stall_q;
  elem_req_t stall_elem_q;
  tag_t      open_tag_q;
  logic      seen_q;
  elem_idx_t last_idx_q;
  logic      beat_any;
  logic      beat_sorted;
  elem_idx_t beat_low;
  elem_idx_t beat_high;
  int        credit_next;
  int        alloc_pages;
  logic      alloc_slots_ok;

  always_comb begin
    beat_any = 1'b0;
    beat_sorted = 1'b1;
    beat_low = '0;
    beat_high = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (elem_i.lane[l].active) begin
        if (!beat_any) begin
          beat_low = elem_i.lane[l].idx;
        end else if (elem_i.lane[l].idx <= beat_high) begin
          beat_sorted = 1'b0;
        end
        beat_any  = 1'b1;
        beat_high = elem_i.lane[l].idx;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= elem_valid_i && !elem_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    stall_elem_q <= elem_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_tag_q <= '0;
      seen_q <= 1'b0;
      last_idx_q <= '0;
    end else if (in_fire) begin
      open_tag_q <= elem_i.tag;
      if (in_beat.first) begin
        seen_q <= beat_any;
      end else if (beat_any) begin
        seen_q <= 1'b1;
      end
      if (beat_any) begin
        last_idx_q <= beat_high;
      end
    end
  end

  // credit and slot checks
  always_comb begin
    credit_next = int'(credit_q) + int'(credit_hits) + int'(credit_ret_i);
    if (alloc_fire) begin
      credit_next = credit_next - int'(credit_need);
    end
    alloc_pages = 0;
    alloc_slots_ok = 1'b1;
    for (int k = 0; k < Parts; k++) begin
      if (part_new[k] && lane_take[k/2]) begin
        alloc_pages++;
      end
      if (part_run[k] && lane_take[k/2] && !slot_used[part_slot[k]]) begin
        alloc_slots_ok = 1'b0;
      end
    end
  end

  elem_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stall_q |-> elem_valid_i && elem_i == stall_elem_q);

  elem_lane_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_fire |-> beat_sorted);

  elem_beat_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_fire && open_q && seen_q && beat_any |-> beat_low > last_idx_q);

  elem_contiguous_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_fire && open_q |-> elem_i.tag == open_tag_q);

  elem_tag_reuse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_fire && !open_q |-> !tag_active_q[elem_i.tag]);

  credit_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_next >= 0 && credit_next <= int'(Cfg.trk_entries));

  alloc_pages_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_fire && !squash |-> alloc_pages <= int'(Pages) && alloc_slots_ok);

  alloc_progress_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    e1_valid_q |-> (lane_take & e1_remain_q) != '0 || e1_remain_q == '0);

  reset_ready_a :
  assert property (@(posedge clk_i) !rst_ni |-> !elem_ready_o && !sb_alloc_valid_o && lk_valid_o == '0);

`endif

endmodule
