module cvt_lsu_load_unpack
  import cvt_pkg::*;
  import cvt_lsu_pkg::*;
#(
    localparam int unsigned WinBytes = 2 * LineBytes,
    localparam int unsigned WinOffW  = $clog2(WinBytes)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                         step_valid_i,
    input lsu_req_kind_e                step_kind_i,
    input tag_t                         step_slot_i,
    input logic          [         2:0] step_nf_i,
    input logic          [         1:0] step_eew_i,
    input logic          [         1:0] step_emul_i,
    input line_data_t    [         1:0] step_win_i,
    input logic          [WinBytes-1:0] step_win_be_i,
    input logic signed   [   WinOffW:0] step_off_i,
    input grp_off_t                     step_grp_off_i,
    input elem_idx_t                    step_seg_i,
    input logic          [         2:0] step_field_i,
    input lsu_part_t     [MaxParts-1:0] step_part_i,

    output logic     [NumBanks-1:0] buf_wr_en_o,
    output tag_t     [NumBanks-1:0] buf_wr_slot_o,
    output vreg_t    [NumBanks-1:0] buf_wr_data_o,
    output vreg_be_t [NumBanks-1:0] buf_wr_be_o
);

  localparam int unsigned PartW = $clog2(MaxParts);
  localparam int unsigned FieldBytesMax = 8;
  localparam int unsigned SlotNumW = 12;

  typedef logic [7:0] byte_t;

  // a byte with its enable on top
  localparam int unsigned TaggedW = 9;
  typedef logic [TaggedW-1:0] tagged_byte_t;
  typedef logic [LineOffW-1:0] chunk_t;

  // rotate stage

  byte_t    [ WinBytes-1:0] win_bytes;
  byte_t    [LineBytes-1:0] rot_bytes;
  line_be_t                 rot_be;
  byte_t    [LineBytes-1:0] pack_bytes;
  line_be_t                 pack_be;

  // byte rotates, larger shifts first so that unused outputs drop out early
  function automatic logic [WinBytes*TaggedW-1:0] rotate_window(logic [WinBytes*TaggedW-1:0] value,
                                                                logic [WinOffW-1:0] amount);
    tagged_byte_t [WinBytes-1:0] stage;
    tagged_byte_t [WinBytes-1:0] shifted;
    stage = value;
    for (int level = WinOffW - 1; level >= 0; level--) begin
      for (int x = 0; x < WinBytes; x++) begin
        shifted[x] = stage[(x+(1<<level))%WinBytes];
      end
      if (amount[level]) begin
        stage = shifted;
      end
    end
    return stage;
  endfunction

  function automatic logic [LineBytes*TaggedW-1:0] rotate_line(logic [LineBytes*TaggedW-1:0] value,
                                                               logic [LineOffW-1:0] amount);
    tagged_byte_t [LineBytes-1:0] stage;
    tagged_byte_t [LineBytes-1:0] shifted;
    stage = value;
    for (int level = LineOffW - 1; level >= 0; level--) begin
      for (int x = 0; x < LineBytes; x++) begin
        shifted[x] = stage[(x+(1<<level))%LineBytes];
      end
      if (amount[level]) begin
        stage = shifted;
      end
    end
    return stage;
  endfunction

  // window rotate with enables
  tagged_byte_t [WinBytes-1:0] win_in;
  tagged_byte_t [WinBytes-1:0] win_rot;

  always_comb begin
    win_bytes = step_win_i;
    for (int x = 0; x < WinBytes; x++) begin
      win_in[x] = {step_win_be_i[x], win_bytes[x]};
    end
    win_rot = rotate_window(win_in, step_off_i[WinOffW-1:0]);
    for (int x = 0; x < LineBytes; x++) begin
      rot_bytes[x] = win_rot[x][7:0];
      rot_be[x] = win_rot[x][TaggedW-1] && (int'(step_off_i) + x >= 0);
    end
  end

  // element parts, each field brought to its own eight bytes
  byte_t        [ MaxParts-1:0][FieldBytesMax-1:0] part_bytes;
  logic         [ MaxParts-1:0][FieldBytesMax-1:0] part_be;
  logic         [ MaxParts-1:0]                    part_row_valid;
  reg_idx_t     [ MaxParts-1:0]                    part_row;
  chunk_t       [ MaxParts-1:0]                    part_chunk;
  tagged_byte_t [LineBytes-1:0]                    line_in;

  always_comb begin
    for (int x = 0; x < LineBytes; x++) begin
      line_in[x] = {step_win_be_i[x], win_bytes[x]};
    end
  end

  for (genvar n = 0; n < MaxParts; n++) begin : gen_part
    logic signed  [ LineOffW+1:0] start;
    tagged_byte_t [LineBytes-1:0] part_rot;
    logic         [ ElemIdxW+3:0] seg_byte;
    logic         [   LineOffW:0] row;

    assign start = $signed({2'b00, step_part_i[n].off}) - $signed({5'b00000, step_part_i[n].skip});
    assign part_rot = rotate_line(line_in, start[LineOffW-1:0]);

    always_comb begin
      for (int e = 0; e < FieldBytesMax; e++) begin
        part_bytes[n][e] = part_rot[e][7:0];
        part_be[n][e] = part_rot[e][TaggedW-1] && step_part_i[n].valid &&
            e >= int'(step_part_i[n].skip) && e < (1 << step_eew_i) &&
            int'(start) + e < LineBytes;
      end
    end

    // row f x 2^emul + (i x EEW) / 64, chunk i mod (64 / EEW)
    assign seg_byte = (ElemIdxW + 4)'(step_part_i[n].seg) << step_eew_i;
    assign row = ((LineOffW + 1)'(step_part_i[n].field) << step_emul_i) +
        (LineOffW + 1)'(seg_byte >> LineOffW);
    assign part_row[n] = row[RegIdxW-1:0];
    assign part_row_valid[n] = step_part_i[n].valid && row < (LineOffW + 1)'(GroupRegs);
    assign part_chunk[n] = chunk_t'(seg_byte[LineOffW-1:0] >> step_eew_i);
  end

  // parts packed like window fields
  always_comb begin
    for (int x = 0; x < LineBytes; x++) begin
      logic [PartW-1:0] n;
      logic [2:0] e;
      n = PartW'(x >> step_eew_i);
      e = 3'(x) & ((3'd1 << step_eew_i) - 3'd1);
      pack_bytes[x] = part_bytes[n][e];
      pack_be[x] = part_be[n][e];
    end
  end

  // rotate stage registers
  logic                          x_valid_q;
  lsu_req_kind_e                 x_kind_q;
  tag_t                          x_slot_q;
  logic          [          2:0] x_nf_q;
  logic          [          1:0] x_eew_q;
  logic          [          1:0] x_emul_q;
  byte_t         [LineBytes-1:0] x_data_q;
  line_be_t                      x_be_q;
  logic signed   [  RegIdxW+1:0] x_row_lo_q;
  logic          [ LineOffW-1:0] x_split_q;
  chunk_t                        x_chunk0_q;
  logic          [   LineOffW:0] x_row0_q;
  logic          [          2:0] x_field_q;
  logic          [ MaxParts-1:0] x_part_valid_q;
  reg_idx_t      [ MaxParts-1:0] x_part_row_q;
  chunk_t        [ MaxParts-1:0] x_part_chunk_q;

  logic          [ ElemIdxW+3:0] step_seg_byte;

  assign step_seg_byte = (ElemIdxW + 4)'(step_seg_i) << step_eew_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_valid_q <= 1'b0;
    end else begin
      x_valid_q <= step_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_valid_i) begin
      x_kind_q <= step_kind_i;
      x_slot_q <= step_slot_i;
      x_nf_q   <= step_nf_i;
      x_eew_q  <= step_eew_i;
      x_emul_q <= step_emul_i;
      if (step_kind_i == ReqElem) begin
        x_data_q <= pack_bytes;
        x_be_q   <= pack_be;
      end else begin
        x_data_q <= rot_bytes;
        x_be_q   <= rot_be;
      end
      x_row_lo_q <= (RegIdxW + 2)'(step_grp_off_i >>> LineOffW);
      x_split_q <= step_grp_off_i[LineOffW-1:0];
      x_chunk0_q <= chunk_t'(step_seg_byte[LineOffW-1:0] >> step_eew_i);
      x_row0_q <= (LineOffW + 1)'(step_seg_byte >> LineOffW);
      x_field_q <= step_field_i;
      x_part_valid_q <= part_row_valid;
      x_part_row_q <= part_row;
      x_part_chunk_q <= part_chunk;
    end
  end

  // write stage

  // field bytes by row byte class
  byte_t [MaxParts-1:0][FieldBytesMax-1:0] slot_bytes;
  logic  [MaxParts-1:0][FieldBytesMax-1:0] slot_be;

  always_comb begin
    for (int n = 0; n < MaxParts; n++) begin
      for (int b = 0; b < FieldBytesMax; b++) begin
        int unsigned x;
        x = ((n << x_eew_q) + (b & ((1 << x_eew_q) - 1))) % LineBytes;
        slot_bytes[n][b] = x_data_q[x];
        slot_be[n][b] = x_be_q[x];
      end
    end
  end

  vreg_t    [NumBanks-1:0] wr_data;
  vreg_be_t [NumBanks-1:0] wr_be;
  logic     [NumBanks-1:0] wr_bank;

  // banks the step can touch, from its controls alone
  always_comb begin
    for (int r = 0; r < NumBanks; r++) begin
      logic [LineOffW:0] bank_field;
      logic [LineOffW:0] bank_row;
      bank_field = (LineOffW + 1)'(r) >> x_emul_q;
      bank_row   = (LineOffW + 1)'(r) & (((LineOffW + 1)'(1) << x_emul_q) - 1'b1);
      case (x_kind_q)
        ReqLine: begin
          wr_bank[r] = x_row_lo_q == (RegIdxW + 2)'(r) || x_row_lo_q + 1'b1 == (RegIdxW + 2)'(r);
        end
        ReqSeg: begin
          wr_bank[r] = bank_field <= (LineOffW + 1)'(x_nf_q) &&
              (x_row0_q == bank_row || x_row0_q + 1'b1 == bank_row);
        end
        default: begin
          wr_bank[r] = 1'b0;
          for (int n = 0; n < MaxParts; n++) begin
            wr_bank[r] |= x_part_valid_q[n] && x_part_row_q[n] == reg_idx_t'(r);
          end
        end
      endcase
    end
  end

  always_comb begin
    for (int r = 0; r < NumBanks; r++) begin
      logic [LineOffW:0] bank_field;
      logic [LineOffW:0] bank_row;
      bank_field = (LineOffW + 1)'(r) >> x_emul_q;
      bank_row   = (LineOffW + 1)'(r) & (((LineOffW + 1)'(1) << x_emul_q) - 1'b1);
      for (int p = 0; p < LineBytes; p++) begin
        logic [MaxParts-1:0] hit;
        chunk_t chunk;
        chunk_t distance;
        logic wrap;
        logic signed [SlotNumW-1:0] slot_n;
        byte_t data;
        logic be;
        chunk = chunk_t'(p >> x_eew_q);
        distance = (chunk - x_chunk0_q) & chunk_t'((LineBytes >> x_eew_q) - 1);
        wrap = chunk < x_chunk0_q;
        slot_n = $signed(SlotNumW'(distance) * SlotNumW'({1'b0, x_nf_q} + 4'd1)) +
            $signed(SlotNumW'(bank_field)) - $signed(SlotNumW'(x_field_q));
        hit = '0;
        case (x_kind_q)
          ReqSeg: begin
            if (bank_field <= (LineOffW + 1)'(x_nf_q) && slot_n >= 0 &&
                slot_n < SlotNumW'(MaxParts) && x_row0_q + (LineOffW + 1)'(wrap) == bank_row) begin
              hit[slot_n[PartW-1:0]] = 1'b1;
            end
          end
          ReqElem: begin
            for (int n = 0; n < MaxParts; n++) begin
              hit[n] = x_part_valid_q[n] && x_part_row_q[n] == reg_idx_t'(r) &&
                  x_part_chunk_q[n] == chunk;
            end
          end
          default: ;
        endcase
        data = '0;
        be   = 1'b0;
        for (int n = 0; n < MaxParts; n++) begin
          if (hit[n]) begin
            data |= slot_bytes[n][p%FieldBytesMax];
            be |= slot_be[n][p%FieldBytesMax];
          end
        end

        // lines go to two rows split at the group offset
        if (x_kind_q == ReqLine) begin
          data = x_data_q[p];
          be = x_be_q[p] &&
              ((x_row_lo_q == (RegIdxW + 2)'(r) && p >= int'(x_split_q)) ||
               (x_row_lo_q + 1'b1 == (RegIdxW + 2)'(r) && p < int'(x_split_q)));
        end
        wr_data[r][p*8+:8] = data;
        wr_be[r][p] = be;
      end
    end
  end

  // the buffer banks register the write, so the write stage drives them directly
  always_comb begin
    for (int r = 0; r < NumBanks; r++) begin
      buf_wr_en_o[r]   = x_valid_q && wr_bank[r];
      buf_wr_slot_o[r] = x_slot_q;
      buf_wr_data_o[r] = wr_data[r];
      buf_wr_be_o[r]   = wr_be[r];
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET

  assert property (@(posedge clk_i) disable iff (!rst_ni) step_valid_i |-> !$isunknown(
      {step_kind_i, step_slot_i, step_eew_i, step_off_i}
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_valid_i && step_kind_i == ReqElem |-> step_part_i[0].valid);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_valid_i |-> step_kind_i != ReqSeg || step_off_i > -8);

  for (genvar r = 0; r < NumBanks; r++) begin : gen_bank_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        x_valid_q && !wr_bank[r] |-> wr_be[r] == '0);
  end

  // the parts of a gather are distinct fields, so no two share a row chunk
  for (genvar n = 0; n < MaxParts; n++) begin : gen_part_assert
    for (genvar m = n + 1; m < MaxParts; m++) begin : gen_other
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          x_valid_q && x_kind_q == ReqElem && x_part_valid_q[n] && x_part_valid_q[m] |->
          x_part_row_q[n] != x_part_row_q[m] || x_part_chunk_q[n] != x_part_chunk_q[m]);
    end
  end

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
