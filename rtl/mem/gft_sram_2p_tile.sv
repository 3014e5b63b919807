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

  if (Depth == 64 && Width == 32) begin : g_64x32
    RM_IHPSG13_2P_64x32_c2 u_macro (
        .A_CLK (clk),
        .A_MEN (we),
        .A_WEN (we),
        .A_REN (1'b0),
        .A_ADDR(waddr),
        .A_DIN (wdata),
        .A_DLY (1'b1),
        .A_DOUT(unused_a_dout),
        .B_CLK (clk),
        .B_MEN (re),
        .B_WEN (1'b0),
        .B_REN (re),
        .B_ADDR(raddr),
        .B_DIN ('0),
        .B_DLY (1'b1),
        .B_DOUT(rdata)
    );
  end else if (Depth == 256 && Width == 32) begin : g_256x32
    RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (we),
        .A_WEN      (we),
        .A_REN      (1'b0),
        .A_ADDR     (waddr),
        .A_DIN      (wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (unused_a_dout),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (clk),
        .B_MEN      (re),
        .B_WEN      (1'b0),
        .B_REN      (re),
        .B_ADDR     (raddr),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (rdata),
        .B_BM       ('0),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end else if (Depth == 512 && Width == 32) begin : g_512x32
    RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (we),
        .A_WEN      (we),
        .A_REN      (1'b0),
        .A_ADDR     (waddr),
        .A_DIN      (wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (unused_a_dout),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (clk),
        .B_MEN      (re),
        .B_WEN      (1'b0),
        .B_REN      (re),
        .B_ADDR     (raddr),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (rdata),
        .B_BM       ('0),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end else if (Depth == 1024 && Width == 32) begin : g_1024x32
    RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (we),
        .A_WEN      (we),
        .A_REN      (1'b0),
        .A_ADDR     (waddr),
        .A_DIN      (wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (unused_a_dout),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (clk),
        .B_MEN      (re),
        .B_WEN      (1'b0),
        .B_REN      (re),
        .B_ADDR     (raddr),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (rdata),
        .B_BM       ('0),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end else begin : g_no_macro
    $error("gft_sram_2p_tile: no macro of %0d x %0d", Depth, Width);
  end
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
