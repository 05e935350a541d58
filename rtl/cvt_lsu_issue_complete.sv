module cvt_lsu_issue_complete
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
(
    input  lsu_req_t                 req_i,
    input  logic      [LineOffW-1:0] first_i,
    input  logic      [LineOffW-1:0] last_i,
    input  logic      [         2:0] nf_i,
    input  logic      [         1:0] eew_i,
    input  logic      [         1:0] emul_i,
    output lsu_req_t                 req_o,
    output elem_idx_t                k_last_o,
    output logic                     multi_o
);

  grp_off_t x_first;
  grp_off_t x_last;
  elem_idx_t k_first;
  elem_idx_t k_last;
  elem_idx_t seg_first;
  elem_idx_t seg_last;
  logic [2:0] skip;
  logic [5:0] row_first;
  logic [5:0] row_last;
  logic [2:0] emul_mask;
  reg_idx_t row;

  // first and last field of a line request
  always_comb begin
    emul_mask = (3'd1 << emul_i) - 3'd1;
    x_first   = req_i.grp_off + grp_off_t'(first_i);
    x_last    = req_i.grp_off + grp_off_t'(last_i);
    k_first   = elem_idx_t'(x_first >>> eew_i);
    k_last    = elem_idx_t'(x_last >>> eew_i);
    skip      = 3'(x_first) & ((3'd1 << eew_i) - 3'd1);
    seg_first = field_seg(k_first, nf_i);
    seg_last  = field_seg(k_last, nf_i);
    row_first = 6'((12'(seg_first) << eew_i) >> LineOffW);
    row_last  = 6'((12'(seg_last) << eew_i) >> LineOffW);
  end

  always_comb begin
    req_o = req_i;
    row   = '0;
    if (req_i.kind == ReqElem) begin
      req_o.first_k     = req_i.part[0].k;
      req_o.first_part2 = req_i.part[0].skip != '0;
      multi_o           = req_i.part[1].valid;
      k_last_o          = req_i.part[0].k;
      req_o.rows        = '0;
      for (int p = 0; p < MaxParts; p++) begin
        if (req_i.part[p].valid) begin
          k_last_o = req_i.part[p].k;
          row = (req_i.part[p].field << emul_i) + 3'((12'(req_i.part[p].seg) << eew_i) >> LineOffW);
          req_o.rows[row] = 1'b1;
        end
      end
    end else begin
      req_o.first_k     = k_first;
      req_o.first_part2 = skip != '0;
      k_last_o          = k_last;
      multi_o           = k_last != k_first;
      req_o.rows        = '0;
      for (int r = 0; r < GroupRegs; r++) begin
        if ((3'(r) >> emul_i) <= nf_i
            && (6'(3'(r) & emul_mask) == row_first || 6'(3'(r) & emul_mask) == row_last)) begin
          req_o.rows[r] = 1'b1;
        end
      end

      // first enabled field of a segment line
      if (req_i.kind == ReqSeg) begin
        req_o.part[0].valid = 1'b1;
        req_o.part[0].off   = first_i;
        req_o.part[0].skip  = skip;
        req_o.part[0].seg   = seg_first;
        req_o.part[0].field = 3'(k_first - seg_first * (elem_idx_t'(nf_i) + elem_idx_t'(1)));
        req_o.part[0].k     = k_first;
      end
    end
  end

endmodule
