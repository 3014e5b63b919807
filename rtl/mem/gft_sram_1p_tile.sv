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
  // Tie off the test port and enable every bit
  if (Depth == 64 && Width == 64) begin : g_64x64
    RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (req),
        .A_WEN      (req && we),
        .A_REN      (req && !we),
        .A_ADDR     (addr),
        .A_DIN      (wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (Depth == 256 && Width == 64) begin : g_256x64
    RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (req),
        .A_WEN      (req && we),
        .A_REN      (req && !we),
        .A_ADDR     (addr),
        .A_DIN      (wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (Depth == 512 && Width == 64) begin : g_512x64
    RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (req),
        .A_WEN      (req && we),
        .A_REN      (req && !we),
        .A_ADDR     (addr),
        .A_DIN      (wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (Depth == 1024 && Width == 64) begin : g_1024x64
    RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (req),
        .A_WEN      (req && we),
        .A_REN      (req && !we),
        .A_ADDR     (addr),
        .A_DIN      (wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (Depth == 2048 && Width == 64) begin : g_2048x64
    RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (req),
        .A_WEN      (req && we),
        .A_REN      (req && !we),
        .A_ADDR     (addr),
        .A_DIN      (wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else begin : g_no_macro
    $error("gft_sram_1p_tile: no macro of %0d x %0d", Depth, Width);
  end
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
