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

module RM_IHPSG13_1P_64x64_c2_bm_bist (
    input logic A_CLK,
    input logic A_MEN,
    input logic A_WEN,
    input logic A_REN,
    input logic [5:0] A_ADDR,
    input logic [63:0] A_DIN,
    input logic A_DLY,
    output logic [63:0] A_DOUT,
    input logic [63:0] A_BM,
    input logic A_BIST_CLK,
    input logic A_BIST_EN,
    input logic A_BIST_MEN,
    input logic A_BIST_WEN,
    input logic A_BIST_REN,
    input logic [5:0] A_BIST_ADDR,
    input logic [63:0] A_BIST_DIN,
    input logic [63:0] A_BIST_BM
);

  gft_gls_sram_array #(
      .Depth(64),
      .AddrW(6),
      .Width(64),
      .Ports(1)
  ) u_array (
      .clk (A_CLK),
      .men (A_MEN),
      .wen (A_WEN),
      .ren (A_REN),
      .addr(A_ADDR),
      .din (A_DIN),
      .bm  (A_BM),
      .dout(A_DOUT)
  );

endmodule

module RM_IHPSG13_1P_256x64_c2_bm_bist (
    input logic A_CLK,
    input logic A_MEN,
    input logic A_WEN,
    input logic A_REN,
    input logic [7:0] A_ADDR,
    input logic [63:0] A_DIN,
    input logic A_DLY,
    output logic [63:0] A_DOUT,
    input logic [63:0] A_BM,
    input logic A_BIST_CLK,
    input logic A_BIST_EN,
    input logic A_BIST_MEN,
    input logic A_BIST_WEN,
    input logic A_BIST_REN,
    input logic [7:0] A_BIST_ADDR,
    input logic [63:0] A_BIST_DIN,
    input logic [63:0] A_BIST_BM
);

  gft_gls_sram_array #(
      .Depth(256),
      .AddrW(8),
      .Width(64),
      .Ports(1)
  ) u_array (
      .clk (A_CLK),
      .men (A_MEN),
      .wen (A_WEN),
      .ren (A_REN),
      .addr(A_ADDR),
      .din (A_DIN),
      .bm  (A_BM),
      .dout(A_DOUT)
  );

endmodule

module RM_IHPSG13_1P_512x64_c2_bm_bist (
    input logic A_CLK,
    input logic A_MEN,
    input logic A_WEN,
    input logic A_REN,
    input logic [8:0] A_ADDR,
    input logic [63:0] A_DIN,
    input logic A_DLY,
    output logic [63:0] A_DOUT,
    input logic [63:0] A_BM,
    input logic A_BIST_CLK,
    input logic A_BIST_EN,
    input logic A_BIST_MEN,
    input logic A_BIST_WEN,
    input logic A_BIST_REN,
    input logic [8:0] A_BIST_ADDR,
    input logic [63:0] A_BIST_DIN,
    input logic [63:0] A_BIST_BM
);

  gft_gls_sram_array #(
      .Depth(512),
      .AddrW(9),
      .Width(64),
      .Ports(1)
  ) u_array (
      .clk (A_CLK),
      .men (A_MEN),
      .wen (A_WEN),
      .ren (A_REN),
      .addr(A_ADDR),
      .din (A_DIN),
      .bm  (A_BM),
      .dout(A_DOUT)
  );

endmodule

module RM_IHPSG13_1P_1024x64_c2_bm_bist (
    input logic A_CLK,
    input logic A_MEN,
    input logic A_WEN,
    input logic A_REN,
    input logic [9:0] A_ADDR,
    input logic [63:0] A_DIN,
    input logic A_DLY,
    output logic [63:0] A_DOUT,
    input logic [63:0] A_BM,
    input logic A_BIST_CLK,
    input logic A_BIST_EN,
    input logic A_BIST_MEN,
    input logic A_BIST_WEN,
    input logic A_BIST_REN,
    input logic [9:0] A_BIST_ADDR,
    input logic [63:0] A_BIST_DIN,
    input logic [63:0] A_BIST_BM
);

  gft_gls_sram_array #(
      .Depth(1024),
      .AddrW(10),
      .Width(64),
      .Ports(1)
  ) u_array (
      .clk (A_CLK),
      .men (A_MEN),
      .wen (A_WEN),
      .ren (A_REN),
      .addr(A_ADDR),
      .din (A_DIN),
      .bm  (A_BM),
      .dout(A_DOUT)
  );

endmodule

module RM_IHPSG13_1P_2048x64_c2_bm_bist (
    input logic A_CLK,
    input logic A_MEN,
    input logic A_WEN,
    input logic A_REN,
    input logic [10:0] A_ADDR,
    input logic [63:0] A_DIN,
    input logic A_DLY,
    output logic [63:0] A_DOUT,
    input logic [63:0] A_BM,
    input logic A_BIST_CLK,
    input logic A_BIST_EN,
    input logic A_BIST_MEN,
    input logic A_BIST_WEN,
    input logic A_BIST_REN,
    input logic [10:0] A_BIST_ADDR,
    input logic [63:0] A_BIST_DIN,
    input logic [63:0] A_BIST_BM
);

  gft_gls_sram_array #(
      .Depth(2048),
      .AddrW(11),
      .Width(64),
      .Ports(1)
  ) u_array (
      .clk (A_CLK),
      .men (A_MEN),
      .wen (A_WEN),
      .ren (A_REN),
      .addr(A_ADDR),
      .din (A_DIN),
      .bm  (A_BM),
      .dout(A_DOUT)
  );

endmodule

module RM_IHPSG13_2P_64x32_c2 (
    input logic A_CLK,
    input logic A_MEN,
    input logic A_WEN,
    input logic A_REN,
    input logic [5:0] A_ADDR,
    input logic [31:0] A_DIN,
    input logic A_DLY,
    output logic [31:0] A_DOUT,
    input logic B_CLK,
    input logic B_MEN,
    input logic B_WEN,
    input logic B_REN,
    input logic [5:0] B_ADDR,
    input logic [31:0] B_DIN,
    input logic B_DLY,
    output logic [31:0] B_DOUT
);

  gft_gls_sram_array #(
      .Depth(64),
      .AddrW(6),
      .Width(32),
      .Ports(2)
  ) u_array (
      .clk ({B_CLK, A_CLK}),
      .men ({B_MEN, A_MEN}),
      .wen ({B_WEN, A_WEN}),
      .ren ({B_REN, A_REN}),
      .addr({B_ADDR, A_ADDR}),
      .din ({B_DIN, A_DIN}),
      .bm  ('1),
      .dout({B_DOUT, A_DOUT})
  );

endmodule

module RM_IHPSG13_2P_256x32_c2_bm_bist (
    input logic A_CLK,
    input logic A_MEN,
    input logic A_WEN,
    input logic A_REN,
    input logic [7:0] A_ADDR,
    input logic [31:0] A_DIN,
    input logic A_DLY,
    output logic [31:0] A_DOUT,
    input logic [31:0] A_BM,
    input logic A_BIST_CLK,
    input logic A_BIST_EN,
    input logic A_BIST_MEN,
    input logic A_BIST_WEN,
    input logic A_BIST_REN,
    input logic [7:0] A_BIST_ADDR,
    input logic [31:0] A_BIST_DIN,
    input logic [31:0] A_BIST_BM,
    input logic B_CLK,
    input logic B_MEN,
    input logic B_WEN,
    input logic B_REN,
    input logic [7:0] B_ADDR,
    input logic [31:0] B_DIN,
    input logic B_DLY,
    output logic [31:0] B_DOUT,
    input logic [31:0] B_BM,
    input logic B_BIST_CLK,
    input logic B_BIST_EN,
    input logic B_BIST_MEN,
    input logic B_BIST_WEN,
    input logic B_BIST_REN,
    input logic [7:0] B_BIST_ADDR,
    input logic [31:0] B_BIST_DIN,
    input logic [31:0] B_BIST_BM
);

  gft_gls_sram_array #(
      .Depth(256),
      .AddrW(8),
      .Width(32),
      .Ports(2)
  ) u_array (
      .clk ({B_CLK, A_CLK}),
      .men ({B_MEN, A_MEN}),
      .wen ({B_WEN, A_WEN}),
      .ren ({B_REN, A_REN}),
      .addr({B_ADDR, A_ADDR}),
      .din ({B_DIN, A_DIN}),
      .bm  ({B_BM, A_BM}),
      .dout({B_DOUT, A_DOUT})
  );

endmodule

module RM_IHPSG13_2P_512x32_c2_bm_bist (
    input logic A_CLK,
    input logic A_MEN,
    input logic A_WEN,
    input logic A_REN,
    input logic [8:0] A_ADDR,
    input logic [31:0] A_DIN,
    input logic A_DLY,
    output logic [31:0] A_DOUT,
    input logic [31:0] A_BM,
    input logic A_BIST_CLK,
    input logic A_BIST_EN,
    input logic A_BIST_MEN,
    input logic A_BIST_WEN,
    input logic A_BIST_REN,
    input logic [8:0] A_BIST_ADDR,
    input logic [31:0] A_BIST_DIN,
    input logic [31:0] A_BIST_BM,
    input logic B_CLK,
    input logic B_MEN,
    input logic B_WEN,
    input logic B_REN,
    input logic [8:0] B_ADDR,
    input logic [31:0] B_DIN,
    input logic B_DLY,
    output logic [31:0] B_DOUT,
    input logic [31:0] B_BM,
    input logic B_BIST_CLK,
    input logic B_BIST_EN,
    input logic B_BIST_MEN,
    input logic B_BIST_WEN,
    input logic B_BIST_REN,
    input logic [8:0] B_BIST_ADDR,
    input logic [31:0] B_BIST_DIN,
    input logic [31:0] B_BIST_BM
);

  gft_gls_sram_array #(
      .Depth(512),
      .AddrW(9),
      .Width(32),
      .Ports(2)
  ) u_array (
      .clk ({B_CLK, A_CLK}),
      .men ({B_MEN, A_MEN}),
      .wen ({B_WEN, A_WEN}),
      .ren ({B_REN, A_REN}),
      .addr({B_ADDR, A_ADDR}),
      .din ({B_DIN, A_DIN}),
      .bm  ({B_BM, A_BM}),
      .dout({B_DOUT, A_DOUT})
  );

endmodule

module RM_IHPSG13_2P_1024x32_c2_bm_bist (
    input logic A_CLK,
    input logic A_MEN,
    input logic A_WEN,
    input logic A_REN,
    input logic [9:0] A_ADDR,
    input logic [31:0] A_DIN,
    input logic A_DLY,
    output logic [31:0] A_DOUT,
    input logic [31:0] A_BM,
    input logic A_BIST_CLK,
    input logic A_BIST_EN,
    input logic A_BIST_MEN,
    input logic A_BIST_WEN,
    input logic A_BIST_REN,
    input logic [9:0] A_BIST_ADDR,
    input logic [31:0] A_BIST_DIN,
    input logic [31:0] A_BIST_BM,
    input logic B_CLK,
    input logic B_MEN,
    input logic B_WEN,
    input logic B_REN,
    input logic [9:0] B_ADDR,
    input logic [31:0] B_DIN,
    input logic B_DLY,
    output logic [31:0] B_DOUT,
    input logic [31:0] B_BM,
    input logic B_BIST_CLK,
    input logic B_BIST_EN,
    input logic B_BIST_MEN,
    input logic B_BIST_WEN,
    input logic B_BIST_REN,
    input logic [9:0] B_BIST_ADDR,
    input logic [31:0] B_BIST_DIN,
    input logic [31:0] B_BIST_BM
);

  gft_gls_sram_array #(
      .Depth(1024),
      .AddrW(10),
      .Width(32),
      .Ports(2)
  ) u_array (
      .clk ({B_CLK, A_CLK}),
      .men ({B_MEN, A_MEN}),
      .wen ({B_WEN, A_WEN}),
      .ren ({B_REN, A_REN}),
      .addr({B_ADDR, A_ADDR}),
      .din ({B_DIN, A_DIN}),
      .bm  ({B_BM, A_BM}),
      .dout({B_DOUT, A_DOUT})
  );

endmodule
