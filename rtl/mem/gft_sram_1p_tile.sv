// Single-port SRAM tile

module gft_sram_1p_tile #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             req,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

`ifdef GFT_SRAM_MACROS
  gft_sram_macro #(
      .Depth(Depth),
      .Width(Width),
      .Ports(1)
  ) u_macro (
      .clk  (clk),
      .men  (req),
      .wen  (req && we),
      .ren  (req && !we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );
`else
  // Behavioral model: one-cycle read, output held between reads
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (req && we) begin
      mem[addr] <= wdata;
    end else if (req) begin
      rdata <= mem[addr];
    end
  end
`endif

endmodule
