module cvt_ram_1r1w #(
    parameter  int unsigned Words = 64,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             clk_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i
);

  logic [Width-1:0] mem[Words];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= wdata_i;
    end
  end

  // a read of the word written in the same cycle is undefined in the macro
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      if (we_i && waddr_i == raddr_i) begin
        rdata_q <= 'x;
      end else begin
        rdata_q <= mem[raddr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Words)
  else $error("cvt_ram_1r1w: read address %0d out of range", raddr_i);

  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Words)
  else $error("cvt_ram_1r1w: write address %0d out of range", waddr_i);

  assert property (@(posedge clk_i) re_i && we_i |-> raddr_i != waddr_i)
  else $error("cvt_ram_1r1w: word %0d read in the cycle it is written", raddr_i);
`endif

endmodule
