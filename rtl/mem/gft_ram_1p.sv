// Single-port RAM wrapper

module gft_ram_1p #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             req,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  localparam int unsigned FlopBits = 4096;
  localparam int unsigned TileWidth = 64;
  localparam int unsigned MaxTileDepth = 2048;
  localparam int unsigned TileDepth = (Depth <= 64) ? 64 :
                                      (Depth <= 256) ? 256 :
                                      (Depth <= 512) ? 512 :
                                      (Depth <= 1024) ? 1024 : MaxTileDepth;
  localparam int unsigned TileAddrW = $clog2(TileDepth);
  localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

  if (Depth * Width <= FlopBits) begin : g_flops
    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] row_data;

    // Select the read row by a loop, because the depth need not be a power of two
    always_comb begin
      row_data = '0;
      for (int unsigned row = 0; row < Depth; row++) if (32'(addr) == row) row_data = mem[row];
    end

    // Write or read one row
    always_ff @(posedge clk) begin
      if (req && we) begin
        mem[addr] <= wdata;
      end else if (req) begin
        rdata <= row_data;
      end
    end
  end else begin : g_macros
    logic [Rows-1:0][Cols*TileWidth-1:0] row_rdata;
    logic [Cols*TileWidth-1:0] wdata_padded;
    logic [RowW-1:0] row_sel;
    logic [TileAddrW-1:0] tile_addr;

    assign wdata_padded = (Cols * TileWidth)'(wdata);
    assign tile_addr = TileAddrW'(addr);

    if (Rows > 1) begin : g_row_sel
      assign row_sel = addr[AddrW-1:TileAddrW];
    end else begin : g_one_row
      assign row_sel = '0;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar col = 0; col < Cols; col++) begin : g_col
        gft_sram_1p_tile #(
            .Depth(TileDepth),
            .Width(TileWidth)
        ) u_tile (
            .clk  (clk),
            .req  (req && (row_sel == RowW'(row))),
            .we   (we),
            .addr (tile_addr),
            .wdata(wdata_padded[col*TileWidth+:TileWidth]),
            .rdata(row_rdata[row][col*TileWidth+:TileWidth])
        );
      end
    end

    if (Rows > 1) begin : g_row_mux
      logic [RowW-1:0] row_sel_q;

      // Remember the row of the last read
      always_ff @(posedge clk) begin
        if (req && !we) begin
          row_sel_q <= row_sel;
        end
      end

      assign rdata = row_rdata[row_sel_q][Width-1:0];
    end else begin : g_row_single
      assign rdata = row_rdata[0][Width-1:0];
    end
  end

`ifndef SYNTHESIS
  addr_in_range :
  assert property (@(posedge clk) req |-> (32'(addr) < Depth))
  else $error("gft_ram_1p: address %0d out of range", addr);
`endif

endmodule
