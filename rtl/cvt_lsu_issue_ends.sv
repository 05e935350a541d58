module cvt_lsu_issue_ends
  import cvt_lsu_pkg::*;
(
    input  line_be_t                be_i,
    output logic     [LineOffW-1:0] first_o,
    output logic     [LineOffW-1:0] last_o
);

  // lowest and highest set bit, each through a one-hot mask and an encoder tree
  line_be_t reversed;
  line_be_t first_hot;
  line_be_t last_hot;

  always_comb begin
    for (int j = 0; j < LineBytes; j++) begin
      reversed[j] = be_i[LineBytes-1-j];
    end
    first_hot = be_i & ~(be_i - line_be_t'(1));
    last_hot  = reversed & ~(reversed - line_be_t'(1));
    first_o   = '0;
    last_o    = '0;
    for (int j = 0; j < LineBytes; j++) begin
      if (first_hot[j]) begin
        first_o = first_o | LineOffW'(j);
      end
      if (last_hot[j]) begin
        last_o = last_o | LineOffW'(LineBytes - 1 - j);
      end
    end
  end

endmodule
