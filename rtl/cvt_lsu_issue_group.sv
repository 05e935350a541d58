module cvt_lsu_issue_group
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    parameter cvt_lsu_cfg_t Cfg = LsuDefaultCfg,
    parameter type instr_t = cvt_lsu_pkg::lsu_instr_t,
    parameter type result_t = cvt_pkg::result_t
) (
    input logic clk_i,
    input logic rst_ni,

    input instr_t [LsuSlots-1:0] slot_instr_i,

    input  logic    result_valid_i,
    input  result_t result_i,
    output logic    result_ready_o,
    input  logic    direct_i,

    output logic      squash_valid_o,
    output tag_t      squash_slot_o,
    output elem_idx_t squash_k_o,

    output logic      head_valid_o,
    output tag_t      head_slot_o,
    output tag_mask_t busy_o,
    input  evl_t      limit_i,
    input  logic      drop_i,

    output logic      [NumLanes-1:0] lead_valid_o,
    output elem_idx_t [NumLanes-1:0] lead_k_o,
    output logic      [NumLanes-1:0] lead_squash_o,
    output line_t     [NumLanes-1:0] lead_line_o,
    output logic      [NumLanes-1:0] lead_straddle_o,
    output line_t     [NumLanes-1:0] lead_line2_o,

    output logic                    elem_valid_o,
    output logic                    elem_dead_o,
    input  logic                    elem_take_i,
    output lsu_req_t                elem_req_o,
    output logic     [LineOffW-1:0] elem_first_o,
    output logic     [LineOffW-1:0] elem_last_o
);

  localparam int unsigned Lanes = NumLanes;
  localparam int unsigned CountW = 4;

  typedef logic [CountW-1:0] count_t;

  typedef struct packed {
    elem_idx_t           k;
    logic                squash;
    logic [LineOffW-1:0] off;
    logic                split;
    logic                straddle;
    line_t               line1;
    line_t               line2;
    elem_idx_t           seg;
  } lane_t;

  typedef struct packed {
    tag_t              tag;
    logic              store;
    logic              coalesce;
    logic [2:0]        nf;
    logic [1:0]        eew;
    count_t            count;
    logic              half;
    lane_t [Lanes-1:0] lane;
    logic [Lanes-1:0]  link1;
    logic [Lanes-1:0]  link2;
  } group_t;

  // intake: compaction and per-lane precompute
  // an instruction is read a few fields at a time
  // verilator lint_off UNUSEDSIGNAL
  instr_t             in_instr;
  // verilator lint_on UNUSEDSIGNAL
  group_t             in_group;
  lane_t  [Lanes-1:0] in_raw;
  count_t [Lanes-1:0] in_pos;
  count_t             in_running;
  logic               in_fire;

  assign in_instr = slot_instr_i[result_i.tag];

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      in_raw[j].k = result_i.lane[j].idx;
      in_raw[j].squash = result_i.lane[j].squash;
      in_raw[j].off = result_i.lane[j].pa[LineOffW-1:0];
      in_raw[j].split    = (7'(result_i.lane[j].pa[LineOffW-1:0]) + (7'd1 << in_instr.eew))
                         > 7'(LineBytes);
      in_raw[j].straddle = result_i.lane[j].straddle;
      in_raw[j].line1 = result_i.lane[j].pa[PaW-1:LineOffW];
      in_raw[j].line2    = result_i.lane[j].straddle ? result_i.lane[j].pa2[PaW-1:LineOffW] :
          {result_i.lane[j].pa[PaW-1:PgOffW], result_i.lane[j].pa[PgOffW-1:LineOffW] + 6'd1};
      in_raw[j].seg = field_seg(result_i.lane[j].idx, in_instr.nf);
    end

    in_running = '0;
    for (int j = 0; j < Lanes; j++) begin
      in_pos[j]  = in_running;
      in_running = in_running + count_t'(result_i.lane[j].valid);
    end

    in_group          = '0;
    in_group.tag      = result_i.tag;
    in_group.store    = in_instr.store;
    in_group.coalesce = (in_instr.form == FormIdxUnord) && (in_instr.nf == 3'd0);
    in_group.eew      = in_instr.eew;
    in_group.nf       = in_instr.nf;
    in_group.count    = in_running;
    for (int m = 0; m < Lanes; m++) begin
      for (int j = m; j < Lanes; j++) begin
        if (result_i.lane[j].valid && in_pos[j] == count_t'(m)) begin
          in_group.lane[m] = in_raw[j];
        end
      end
    end

    // neighbouring parts in one line. The segment rule is applied when the request is built,
    // which keeps the segment multiply off the line compares.
    for (int m = 0; m + 1 < Lanes; m++) begin
      in_group.link1[m] = !in_group.lane[m].split
                        && (in_group.lane[m].line1 == in_group.lane[m+1].line1);
      in_group.link2[m] = in_group.lane[m].split
                        && (in_group.lane[m].line2 == in_group.lane[m+1].line1);
    end
  end

  // lowest squashed field of the group
  always_comb begin
    squash_valid_o = 1'b0;
    squash_slot_o  = result_i.tag;
    squash_k_o     = '0;
    for (int j = Lanes - 1; j >= 0; j--) begin
      if (result_i.lane[j].valid && result_i.lane[j].squash) begin
        squash_valid_o = in_fire;
        squash_k_o     = result_i.lane[j].idx;
      end
    end
  end

  // head and next group
  logic   head_valid_q;
  group_t head_q;
  logic   next_valid_q;
  group_t next_q;

  logic   running_q;
  logic   in_keep;

  assign result_ready_o = running_q && !next_valid_q;
  assign in_fire        = result_valid_i && result_ready_o;
  assign in_keep        = in_fire && !direct_i;
  assign head_valid_o   = head_valid_q;
  assign head_slot_o    = head_q.tag;

  always_comb begin
    busy_o = '0;
    if (head_valid_q) begin
      busy_o[head_q.tag] = 1'b1;
    end
    if (next_valid_q) begin
      busy_o[next_q.tag] = 1'b1;
    end
  end

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lead_valid_o[l]    = head_valid_q && (head_q.count > count_t'(l));
      lead_k_o[l]        = head_q.lane[l].k;
      lead_squash_o[l]   = head_q.lane[l].squash;
      lead_line_o[l]     = head_q.lane[l].line1;
      lead_straddle_o[l] = head_q.lane[l].straddle;
      lead_line2_o[l]    = head_q.lane[l].line2;
    end
  end

  // element request from the head lanes
  logic   [    Lanes-1:0] chain;
  logic                   chain_run;
  count_t                 taken;
  count_t                 shift;
  logic                   next_half;
  logic                   done_after;
  count_t                 limit_parts;
  logic                   head_coalesce;
  logic   [   LineOffW:0] part_len      [Lanes];
  logic   [LineBytes-1:0] part_bytes    [Lanes];
  logic   [          3:0] field_bytes;

  assign field_bytes = 4'd1 << head_q.eew;
  assign head_coalesce = head_q.coalesce;
  assign limit_parts = head_coalesce ? count_t'(Cfg.coalesce) : count_t'(MaxParts);

  assign elem_dead_o  = head_valid_q && ((head_q.count == '0) || (evl_t'(head_q.lane[0].k) >= limit_i)
                                      || head_q.lane[0].squash);
  assign elem_valid_o = head_valid_q && !elem_dead_o;

  // A field that crosses into the next line is never coalesced behind other fields, so a
  // request never holds the first part of such a field beside parts that may overlap it.
  // The store path can then cut that part by its line offset when the second part faults.
  always_comb begin
    chain_run = elem_valid_o;
    chain[0]  = chain_run;
    for (int m = 1; m < Lanes; m++) begin
      chain_run = chain_run && (count_t'(m) < head_q.count) && (count_t'(m) < limit_parts)
                && (evl_t'(head_q.lane[m].k) < limit_i) && !head_q.lane[m].squash
                && (head_coalesce || head_q.lane[m].seg == head_q.lane[m-1].seg)
                && !(head_coalesce && head_q.lane[m].split)
                && ((m == 1 && head_q.half) ? head_q.link2[0] : head_q.link1[m-1]);
      chain[m] = chain_run;
    end

    taken = '0;
    for (int m = 0; m < Lanes; m++) begin
      taken = taken + count_t'(chain[m]);
    end

    // the last lane stays when only its first part was taken
    if (taken == count_t'(1) && head_q.half) begin
      shift     = count_t'(1);
      next_half = 1'b0;
    end else if (head_q.lane[3'((taken=='0)?'0 : taken-count_t'(1))].split) begin
      shift     = taken - count_t'(1);
      next_half = 1'b1;
    end else begin
      shift     = taken;
      next_half = 1'b0;
    end
    done_after = (shift >= head_q.count);
  end

  always_comb begin
    elem_req_o       = '0;
    elem_req_o.slot  = head_q.tag;
    elem_req_o.store = head_q.store;
    elem_req_o.kind  = ReqElem;
    elem_req_o.line  = head_q.half ? head_q.lane[0].line2 : head_q.lane[0].line1;
    for (int m = 0; m < Lanes; m++) begin
      elem_req_o.part[m].valid = chain[m];
      elem_req_o.part[m].k = head_q.lane[m].k;
      elem_req_o.part[m].seg = head_q.lane[m].seg;
      elem_req_o.part[m].field = 3'(head_q.lane[m].k
                                    - head_q.lane[m].seg * (elem_idx_t'(head_q.nf) + elem_idx_t'(1)));
      elem_req_o.part[m].off = head_q.lane[m].off;
      elem_req_o.part[m].skip = '0;
    end
    if (head_q.half) begin
      elem_req_o.part[0].off  = '0;
      elem_req_o.part[0].skip = 3'(7'(LineBytes) - 7'(head_q.lane[0].off));
    end

    elem_req_o.be = '0;
    for (int m = 0; m < Lanes; m++) begin
      part_len[m] = 7'(LineBytes) - 7'(elem_req_o.part[m].off);
      if (7'(field_bytes) - 7'(elem_req_o.part[m].skip) < part_len[m]) begin
        part_len[m] = 7'(field_bytes) - 7'(elem_req_o.part[m].skip);
      end
      part_bytes[m] = LineBytes'(((65'd1 << part_len[m]) - 65'd1) << elem_req_o.part[m].off);
      if (chain[m]) begin
        elem_req_o.be = elem_req_o.be | part_bytes[m];
      end
    end
  end

  cvt_lsu_issue_ends u_ends (
      .be_i   (elem_req_o.be),
      .first_o(elem_first_o),
      .last_o (elem_last_o)
  );

  // group advance
  group_t head_shifted;
  logic   head_free;

  always_comb begin
    head_shifted       = head_q;
    head_shifted.count = head_q.count - shift;
    head_shifted.half  = next_half;
    for (int j = 0; j < Lanes; j++) begin
      head_shifted.lane[j]  = '0;
      head_shifted.link1[j] = 1'b0;
      head_shifted.link2[j] = 1'b0;
      for (int s = 0; s <= Lanes; s++) begin
        if (shift == count_t'(s) && j + s < Lanes) begin
          head_shifted.lane[j]  = head_q.lane[j+s];
          head_shifted.link1[j] = head_q.link1[j+s];
          head_shifted.link2[j] = head_q.link2[j+s];
        end
      end
    end
  end

  assign head_free = !head_valid_q || drop_i || (elem_take_i && done_after);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q    <= 1'b0;
      head_valid_q <= 1'b0;
      head_q       <= '0;
      next_valid_q <= 1'b0;
      next_q       <= '0;
    end else begin
      running_q <= 1'b1;
      if (head_free) begin
        if (next_valid_q) begin
          head_valid_q <= 1'b1;
          head_q       <= next_q;
          next_valid_q <= in_keep;
          if (in_keep) begin
            next_q <= in_group;
          end
        end else begin
          head_valid_q <= in_keep;
          if (in_keep) begin
            head_q <= in_group;
          end
        end
      end else begin
        if (elem_take_i) begin
          head_q <= head_shifted;
        end
        if (in_keep) begin
          next_valid_q <= 1'b1;
          next_q       <= in_group;
        end
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  // disable iff on the asynchronous reset is not a synchronous use of it
  // verilator lint_off SYNCASYNCNET
  a_result_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   result_valid_i && !result_ready_o |=> result_valid_i && $stable(
      result_i
  ));
  a_direct_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_fire && direct_i |-> !head_valid_q && !next_valid_q);
  a_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) elem_take_i |-> elem_valid_o);
  a_take_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   elem_take_i |-> shift != '0 || next_half != head_q.half);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
