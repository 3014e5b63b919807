// SRAM macro stubs for lint and elaboration

// Access pins of one side
`define GFT_SRAM_ACCESS_PINS(SIDE, DEPTH, WIDTH) \
    input logic SIDE``_CLK, \
    input logic SIDE``_MEN, \
    input logic SIDE``_WEN, \
    input logic SIDE``_REN, \
    input logic [$clog2(DEPTH)-1:0] SIDE``_ADDR, \
    input logic [WIDTH-1:0] SIDE``_DIN, \
    input logic SIDE``_DLY, \
    output logic [WIDTH-1:0] SIDE``_DOUT

// Bit mask and self-test pins of one side
`define GFT_SRAM_TEST_PINS(SIDE, DEPTH, WIDTH) \
    input logic [WIDTH-1:0] SIDE``_BM, \
    input logic SIDE``_BIST_CLK, \
    input logic SIDE``_BIST_EN, \
    input logic SIDE``_BIST_MEN, \
    input logic SIDE``_BIST_WEN, \
    input logic SIDE``_BIST_REN, \
    input logic [$clog2(DEPTH)-1:0] SIDE``_BIST_ADDR, \
    input logic [WIDTH-1:0] SIDE``_BIST_DIN, \
    input logic [WIDTH-1:0] SIDE``_BIST_BM

// Leave every macro empty unless a simulation model fills it.
// The gate-level models define GFT_SRAM_MODELS and both bodies, then
// include this file, so that the pins stand here only.
`ifndef GFT_SRAM_MODELS
`define GFT_SRAM_MODEL_1P(DEPTH, WIDTH)
`define GFT_SRAM_MODEL_2P(DEPTH, WIDTH, A_MASK, B_MASK)
`endif

// Single-port macro with bit mask and self-test
`define GFT_SRAM_1P_BM_BIST(NAME, DEPTH, WIDTH) \
(* blackbox *) \
module NAME ( \
    `GFT_SRAM_ACCESS_PINS(A, DEPTH, WIDTH), \
    `GFT_SRAM_TEST_PINS(A, DEPTH, WIDTH) \
); \
  `GFT_SRAM_MODEL_1P(DEPTH, WIDTH) \
endmodule

// Two-port macro without bit mask or self-test
`define GFT_SRAM_2P(NAME, DEPTH, WIDTH) \
(* blackbox *) \
module NAME ( \
    `GFT_SRAM_ACCESS_PINS(A, DEPTH, WIDTH), \
    `GFT_SRAM_ACCESS_PINS(B, DEPTH, WIDTH) \
); \
  `GFT_SRAM_MODEL_2P(DEPTH, WIDTH, {WIDTH{1'b1}}, {WIDTH{1'b1}}) \
endmodule

// Two-port macro with bit mask and self-test
`define GFT_SRAM_2P_BM_BIST(NAME, DEPTH, WIDTH) \
(* blackbox *) \
module NAME ( \
    `GFT_SRAM_ACCESS_PINS(A, DEPTH, WIDTH), \
    `GFT_SRAM_TEST_PINS(A, DEPTH, WIDTH), \
    `GFT_SRAM_ACCESS_PINS(B, DEPTH, WIDTH), \
    `GFT_SRAM_TEST_PINS(B, DEPTH, WIDTH) \
); \
  `GFT_SRAM_MODEL_2P(DEPTH, WIDTH, A_BM, B_BM) \
endmodule

// Macros of the PDK that the tiles use
`GFT_SRAM_1P_BM_BIST(RM_IHPSG13_1P_64x64_c2_bm_bist, 64, 64)
`GFT_SRAM_1P_BM_BIST(RM_IHPSG13_1P_256x64_c2_bm_bist, 256, 64)
`GFT_SRAM_1P_BM_BIST(RM_IHPSG13_1P_512x64_c2_bm_bist, 512, 64)
`GFT_SRAM_1P_BM_BIST(RM_IHPSG13_1P_1024x64_c2_bm_bist, 1024, 64)
`GFT_SRAM_1P_BM_BIST(RM_IHPSG13_1P_2048x64_c2_bm_bist, 2048, 64)
`GFT_SRAM_2P(RM_IHPSG13_2P_64x32_c2, 64, 32)
`GFT_SRAM_2P_BM_BIST(RM_IHPSG13_2P_256x32_c2_bm_bist, 256, 32)
`GFT_SRAM_2P_BM_BIST(RM_IHPSG13_2P_512x32_c2_bm_bist, 512, 32)
`GFT_SRAM_2P_BM_BIST(RM_IHPSG13_2P_1024x32_c2_bm_bist, 1024, 32)

`undef GFT_SRAM_ACCESS_PINS
`undef GFT_SRAM_TEST_PINS
`undef GFT_SRAM_MODEL_1P
`undef GFT_SRAM_MODEL_2P
`undef GFT_SRAM_1P_BM_BIST
`undef GFT_SRAM_2P
`undef GFT_SRAM_2P_BM_BIST
