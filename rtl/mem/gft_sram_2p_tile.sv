// Two-port SRAM tile, port A writes and port B reads

module gft_sram_2p_tile #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             we,
    input  logic [AddrW-1:0] waddr,
    input  logic [Width-1:0] wdata,
    input  logic             re,
    input  logic [AddrW-1:0] raddr,
    output logic [Width-1:0] rdata
);

`ifdef GFT_SRAM_MACROS
  logic [Width-1:0] unused_a_dout;

  gft_sram_macro #(
      .Depth(Depth),
      .Width(Width),
      .Ports(2)
  ) u_macro (
      .clk  (clk),
      .men  ({re, we}),
      .wen  ({1'b0, we}),
      .ren  ({re, 1'b0}),
      .addr ({raddr, waddr}),
      .wdata({Width'(0), wdata}),
      .rdata({rdata, unused_a_dout})
  );
`else
  // Behavioral model: one-cycle read
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (re) begin
      rdata <= mem[raddr];
    end
  end
`endif

endmodule
