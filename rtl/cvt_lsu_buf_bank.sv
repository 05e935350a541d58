module cvt_lsu_buf_bank #(
    parameter  int unsigned Words = 4,
    parameter  int unsigned Width = 512,
    localparam int unsigned AddrW = $clog2(Words),
    localparam int unsigned Bytes = Width / 8
) (
    input logic clk_i,

    input logic             wa_en_i,
    input logic [AddrW-1:0] wa_addr_i,
    input logic [Width-1:0] wa_data_i,

    input logic             wb_en_i,
    input logic [AddrW-1:0] wb_addr_i,
    input logic [Width-1:0] wb_data_i,
    input logic [Bytes-1:0] wb_be_i,

    input  logic             ra_en_i,
    input  logic [AddrW-1:0] ra_addr_i,
    output logic [Width-1:0] ra_data_o,

    input  logic             rb_en_i,
    input  logic [AddrW-1:0] rb_addr_i,
    output logic [Width-1:0] rb_data_o
);

  logic [Width-1:0] mem       [Words];
  logic [Width-1:0] ra_data_q;
  logic [Width-1:0] rb_data_q;

  // the byte-enable port is applied last, so it wins on a shared word
  always_ff @(posedge clk_i) begin
    if (wa_en_i) begin
      mem[wa_addr_i] <= wa_data_i;
    end
    if (wb_en_i) begin
      for (int b = 0; b < Bytes; b++) begin
        if (wb_be_i[b]) begin
          mem[wb_addr_i][b*8+:8] <= wb_data_i[b*8+:8];
        end
      end
    end
  end

  // reads see the words from before this cycle's writes
  always_ff @(posedge clk_i) begin
    if (ra_en_i) begin
      ra_data_q <= mem[ra_addr_i];
    end
    if (rb_en_i) begin
      rb_data_q <= mem[rb_addr_i];
    end
  end

  assign ra_data_o = ra_data_q;
  assign rb_data_o = rb_data_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) wa_en_i |-> 32'(wa_addr_i) < Words)
  else $error("cvt_lsu_buf_bank: write address %0d out of range", wa_addr_i);

  assert property (@(posedge clk_i) wb_en_i |-> 32'(wb_addr_i) < Words)
  else $error("cvt_lsu_buf_bank: write address %0d out of range", wb_addr_i);

  assert property (@(posedge clk_i) ra_en_i |-> 32'(ra_addr_i) < Words)
  else $error("cvt_lsu_buf_bank: read address %0d out of range", ra_addr_i);

  assert property (@(posedge clk_i) rb_en_i |-> 32'(rb_addr_i) < Words)
  else $error("cvt_lsu_buf_bank: read address %0d out of range", rb_addr_i);

  assert property (@(posedge clk_i) wa_en_i && wb_en_i |-> wa_addr_i != wb_addr_i)
  else $error("cvt_lsu_buf_bank: word %0d written by both ports", wa_addr_i);

  initial assert (Words == 2 ** AddrW && Width % 8 == 0);
`endif

endmodule
