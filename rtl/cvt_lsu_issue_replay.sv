module cvt_lsu_issue_replay
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
(
    input  lsu_req_t                 req_i,
    input  logic     [ MaxParts-1:0] parts_i,
    input  line_be_t                 be_i,
    input  logic     [          1:0] eew_i,
    output lsu_req_t                 req_o,
    output logic     [ LineOffW-1:0] first_o,
    output logic     [ LineOffW-1:0] last_o,
    output logic     [PmpCountW-1:0] count_o,
    output logic     [ MaxParts-1:0] parts_o,
    output line_be_t                 be_o
);

  localparam int unsigned PickW = $clog2(MaxParts);

  logic      [LineOffW-1:0] first;
  logic      [  LineOffW:0] count;
  logic      [  LineOffW:0] room;
  logic      [         2:0] skip;
  logic      [   PickW-1:0] pick;
  line_be_t                 bytes;
  lsu_part_t [MaxParts-1:0] part;

  logic      [LineOffW-1:0] be_first;

  // a replay needs the lowest byte only
  // verilator lint_off PINCONNECTEMPTY
  cvt_lsu_issue_ends u_ends (
      .be_i   (be_i),
      .first_o(be_first),
      .last_o ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // next part: the lowest listed part of an element request, or the field part at the
  // lowest byte still to go of a line request
  always_comb begin
    first   = '0;
    pick    = '0;
    skip    = '0;
    part    = req_i.part;
    parts_o = parts_i;
    if (req_i.kind == ReqElem) begin
      for (int p = MaxParts - 1; p >= 0; p--) begin
        if (parts_i[p]) begin
          pick = PickW'(p);
        end
      end
      part          = '0;
      part[0]       = req_i.part[pick];
      first         = req_i.part[pick].off;
      skip          = req_i.part[pick].skip;
      parts_o[pick] = 1'b0;
    end else begin
      first = be_first;
      skip  = (3'(req_i.grp_off) + 3'(first)) & ((3'd1 << eew_i) - 3'd1);
    end
  end

  // its bytes
  always_comb begin
    room  = (LineOffW + 1)'(LineBytes) - (LineOffW + 1)'(first);
    count = (LineOffW + 1)'(4'd1 << eew_i) - (LineOffW + 1)'(skip);
    if (room < count) begin
      count = room;
    end
    bytes      = line_be_t'(((65'd1 << count) - 65'd1) << first);
    first_o    = first;
    last_o     = first + LineOffW'(count - 1'b1);
    count_o    = count;
    be_o       = be_i;
    req_o      = req_i;
    req_o.part = part;
    req_o.be   = bytes;
    if (req_i.kind != ReqElem) begin
      be_o     = be_i & ~bytes;
      req_o.be = bytes & be_i;
    end
  end

endmodule
