// SRAM macro of one shape

module gft_sram_macro #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 64,
    parameter  int unsigned Ports = 1,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic                        clk,
    input  logic [Ports-1:0]            men,
    input  logic [Ports-1:0]            wen,
    input  logic [Ports-1:0]            ren,
    input  logic [Ports-1:0][AddrW-1:0] addr,
    input  logic [Ports-1:0][Width-1:0] wdata,
    output logic [Ports-1:0][Width-1:0] rdata
);

  // Connect one port
`define GFT_SRAM_SIDE(SIDE, INDEX) \
        .SIDE``_CLK (clk), \
        .SIDE``_MEN (men[INDEX]), \
        .SIDE``_WEN (wen[INDEX]), \
        .SIDE``_REN (ren[INDEX]), \
        .SIDE``_ADDR(addr[INDEX]), \
        .SIDE``_DIN (wdata[INDEX]), \
        .SIDE``_DLY (1'b1), \
        .SIDE``_DOUT(rdata[INDEX])

  // Enable every bit and hold the test port off
`define GFT_SRAM_TEST_OFF(SIDE) \
        .SIDE``_BM      ('1), \
        .SIDE``_BIST_CLK(1'b0), \
        .SIDE``_BIST_EN (1'b0), \
        .SIDE``_BIST_MEN(1'b0), \
        .SIDE``_BIST_WEN(1'b0), \
        .SIDE``_BIST_REN(1'b0), \
        .SIDE``_BIST_ADDR('0), \
        .SIDE``_BIST_DIN('0), \
        .SIDE``_BIST_BM ('0)

  // Instance of each macro kind
`define GFT_SRAM_1P_BM_BIST(NAME) \
    NAME u_macro ( \
        `GFT_SRAM_SIDE(A, 0), \
        `GFT_SRAM_TEST_OFF(A) \
    );
`define GFT_SRAM_2P(NAME) \
    NAME u_macro ( \
        `GFT_SRAM_SIDE(A, 0), \
        `GFT_SRAM_SIDE(B, 1) \
    );
`define GFT_SRAM_2P_BM_BIST(NAME) \
    NAME u_macro ( \
        `GFT_SRAM_SIDE(A, 0), \
        `GFT_SRAM_TEST_OFF(A), \
        `GFT_SRAM_SIDE(B, 1), \
        `GFT_SRAM_TEST_OFF(B) \
    );

  // Pick the macro of this shape
  if (Ports == 1 && Width == 64 && Depth == 64) begin : g_64x64
    `GFT_SRAM_1P_BM_BIST(RM_IHPSG13_1P_64x64_c2_bm_bist)
  end else if (Ports == 1 && Width == 64 && Depth == 256) begin : g_256x64
    `GFT_SRAM_1P_BM_BIST(RM_IHPSG13_1P_256x64_c2_bm_bist)
  end else if (Ports == 1 && Width == 64 && Depth == 512) begin : g_512x64
    `GFT_SRAM_1P_BM_BIST(RM_IHPSG13_1P_512x64_c2_bm_bist)
  end else if (Ports == 1 && Width == 64 && Depth == 1024) begin : g_1024x64
    `GFT_SRAM_1P_BM_BIST(RM_IHPSG13_1P_1024x64_c2_bm_bist)
  end else if (Ports == 1 && Width == 64 && Depth == 2048) begin : g_2048x64
    `GFT_SRAM_1P_BM_BIST(RM_IHPSG13_1P_2048x64_c2_bm_bist)
  end else if (Ports == 2 && Width == 32 && Depth == 64) begin : g_64x32
    `GFT_SRAM_2P(RM_IHPSG13_2P_64x32_c2)
  end else if (Ports == 2 && Width == 32 && Depth == 256) begin : g_256x32
    `GFT_SRAM_2P_BM_BIST(RM_IHPSG13_2P_256x32_c2_bm_bist)
  end else if (Ports == 2 && Width == 32 && Depth == 512) begin : g_512x32
    `GFT_SRAM_2P_BM_BIST(RM_IHPSG13_2P_512x32_c2_bm_bist)
  end else if (Ports == 2 && Width == 32 && Depth == 1024) begin : g_1024x32
    `GFT_SRAM_2P_BM_BIST(RM_IHPSG13_2P_1024x32_c2_bm_bist)
  end else begin : g_no_macro
    $error("gft_sram_macro: no %0d-port macro of %0d x %0d", Ports, Depth, Width);
  end

`undef GFT_SRAM_SIDE
`undef GFT_SRAM_TEST_OFF
`undef GFT_SRAM_1P_BM_BIST
`undef GFT_SRAM_2P
`undef GFT_SRAM_2P_BM_BIST

`ifndef SYNTHESIS
  // Access rules of each port
  for (genvar port = 0; port < Ports; port++) begin : g_checks
    one_access_a_port :
    assert property (@(posedge clk) !(wen[port] && ren[port]))
    else $error("gft_sram_macro: write and read of port %0d in one cycle", port);

    access_selects_macro :
    assert property (@(posedge clk) (wen[port] || ren[port]) |-> men[port]);
  end
`endif

endmodule
