module cvt_ram_1rw #(
    parameter  int unsigned Words = 256,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned MacroWords = 256;
  localparam int unsigned MacroWidth = 128;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned FlopBits = 4096;

  if (Words == MacroWords) begin : g_macro
    logic [Columns*MacroWidth-1:0] wdata;
    logic [Columns*MacroWidth-1:0] rdata;

    assign wdata   = {{(Columns * MacroWidth - Width) {1'b0}}, wdata_i};
    assign rdata_o = rdata[Width-1:0];

    for (genvar c = 0; c < Columns; c++) begin : g_column
      fakeram_256x128 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata[c*MacroWidth+:MacroWidth]),
          .rd_out (rdata[c*MacroWidth+:MacroWidth])
      );
    end
  end else if (Words * Width <= FlopBits) begin : g_flops
    logic [Width-1:0] mem[Words];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem[addr_i];
        end
      end
    end
  end else begin : g_unmapped
    $error("cvt_ram_1rw: no macro for %0d words of %0d bits", Words, Width);
  end

endmodule
