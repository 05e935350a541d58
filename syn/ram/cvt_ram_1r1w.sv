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

  localparam int unsigned MacroWords = 64;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned FlopBits = 4096;

  if (Words == MacroWords) begin : g_macro
    logic [Columns*MacroWidth-1:0] wdata;
    logic [Columns*MacroWidth-1:0] rdata;

    assign wdata   = {{(Columns * MacroWidth - Width) {1'b0}}, wdata_i};
    assign rdata_o = rdata[Width-1:0];

    for (genvar c = 0; c < Columns; c++) begin : g_column
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata[c*MacroWidth+:MacroWidth]),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata[c*MacroWidth+:MacroWidth]),
          .wmask_in ('1)
      );
    end
  end else if (Words * Width <= FlopBits) begin : g_flops
    logic [Width-1:0] mem[Words];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_o <= mem[raddr_i];
      end
    end
  end else begin : g_unmapped
    $error("cvt_ram_1r1w: no macro for %0d words of %0d bits", Words, Width);
  end

endmodule
