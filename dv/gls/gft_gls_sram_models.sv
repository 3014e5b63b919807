// SRAM macro models for gate-level simulation

`timescale 1ns / 1ps

// Memory array with one or two ports
module gft_gls_sram_array #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 64,
    parameter  int unsigned Ports = 1,
    parameter  int unsigned AddrW = $clog2(Depth)
) (
    input  logic [Ports-1:0]            clk,
    input  logic [Ports-1:0]            men,
    input  logic [Ports-1:0]            wen,
    input  logic [Ports-1:0]            ren,
    input  logic [Ports-1:0][AddrW-1:0] addr,
    input  logic [Ports-1:0][Width-1:0] din,
    input  logic [Ports-1:0][Width-1:0] bm,
    output logic [Ports-1:0][Width-1:0] dout
);

  logic [Width-1:0] mem[Depth];

  for (genvar port = 0; port < Ports; port++) begin : g_port
    logic [Width-1:0] written;

    always_comb begin
      written = mem[addr[port]] & ~bm[port] | din[port] & bm[port];
    end

    // Spoil the whole array on an unknown write, and the output on an unknown read
    always @(posedge clk[port]) begin
      if ($isunknown(men[port])) begin
        dout[port] <= 'x;
        if (wen[port] !== 1'b0) begin
          for (int entry = 0; entry < Depth; entry++) mem[entry] <= 'x;
        end
      end else if (men[port]) begin
        if ($isunknown({wen[port], ren[port]})) begin
          dout[port] <= 'x;
        end
        if (wen[port] !== 1'b0 && $isunknown(addr[port])) begin
          for (int entry = 0; entry < Depth; entry++) mem[entry] <= 'x;
        end else if (wen[port] === 1'b1) begin
          mem[addr[port]] <= written;
        end else if (wen[port] !== 1'b0) begin
          mem[addr[port]] <= 'x;
        end
        if (ren[port] === 1'b1) begin
          dout[port] <= wen[port] === 1'b1 ? written : mem[addr[port]];
        end
      end
    end
  end

endmodule

// Fill the macro stubs with the array. The include path starts at the top
// folder of the project, so the simulator must run there.
`define GFT_SRAM_MODELS

`define GFT_SRAM_MODEL_1P(DEPTH, WIDTH) \
  gft_gls_sram_array #( \
      .Depth(DEPTH), \
      .Width(WIDTH), \
      .Ports(1) \
  ) u_array ( \
      .clk (A_CLK), \
      .men (A_MEN), \
      .wen (A_WEN), \
      .ren (A_REN), \
      .addr(A_ADDR), \
      .din (A_DIN), \
      .bm  (A_BM), \
      .dout(A_DOUT) \
  );

`define GFT_SRAM_MODEL_2P(DEPTH, WIDTH, A_MASK, B_MASK) \
  gft_gls_sram_array #( \
      .Depth(DEPTH), \
      .Width(WIDTH), \
      .Ports(2) \
  ) u_array ( \
      .clk ({B_CLK, A_CLK}), \
      .men ({B_MEN, A_MEN}), \
      .wen ({B_WEN, A_WEN}), \
      .ren ({B_REN, A_REN}), \
      .addr({B_ADDR, A_ADDR}), \
      .din ({B_DIN, A_DIN}), \
      .bm  ({B_MASK, A_MASK}), \
      .dout({B_DOUT, A_DOUT}) \
  );

`include "rtl/mem/gft_sram_macro_stubs.sv"

`undef GFT_SRAM_MODELS
