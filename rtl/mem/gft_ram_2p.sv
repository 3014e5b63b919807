// Two-port RAM wrapper, one write port and one read port

module gft_ram_2p #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             we,
    input  logic [AddrW-1:0] waddr,
    input  logic [Width-1:0] wdata,
    input  logic             re,
    input  logic [AddrW-1:0] raddr,
    output logic [Width-1:0] rdata
);

  localparam int unsigned FlopBits = 4096;
  localparam int unsigned TileWidth = 32;
  localparam int unsigned MaxTileDepth = 1024;
  localparam int unsigned TileDepth = (Depth <= 64) ? 64 :
                                      (Depth <= 256) ? 256 :
                                      (Depth <= 512) ? 512 : MaxTileDepth;
  localparam int unsigned TileAddrW = $clog2(TileDepth);
  localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

  if (Depth * Width <= FlopBits) begin : g_flops
    logic [Width-1:0] mem[Depth];

    // Write port
    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    // Read port
    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end
  end else begin : g_macros
    logic [Rows-1:0][Cols*TileWidth-1:0] row_rdata;
    logic [Cols*TileWidth-1:0] wdata_padded;
    logic [RowW-1:0] wrow;
    logic [RowW-1:0] rrow;

    assign wdata_padded = (Cols * TileWidth)'(wdata);

    if (Rows > 1) begin : g_row_sel
      assign wrow = waddr[AddrW-1:TileAddrW];
      assign rrow = raddr[AddrW-1:TileAddrW];
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar col = 0; col < Cols; col++) begin : g_col
        gft_sram_2p_tile #(
            .Depth(TileDepth),
            .Width(TileWidth)
        ) u_tile (
            .clk  (clk),
            .we   (we && (wrow == RowW'(row))),
            .waddr(TileAddrW'(waddr)),
            .wdata(wdata_padded[col*TileWidth+:TileWidth]),
            .re   (re && (rrow == RowW'(row))),
            .raddr(TileAddrW'(raddr)),
            .rdata(row_rdata[row][col*TileWidth+:TileWidth])
        );
      end
    end

    if (Rows > 1) begin : g_row_mux
      logic [RowW-1:0] rrow_q;

      // Remember the row of the last read
      always_ff @(posedge clk) begin
        if (re) begin
          rrow_q <= rrow;
        end
      end

      assign rdata = row_rdata[rrow_q][Width-1:0];
    end else begin : g_row_single
      assign rdata = row_rdata[0][Width-1:0];
    end
  end

`ifndef SYNTHESIS
  // The macros do not define a read of the row being written, so callers
  // bypass such reads and keep re low.
  no_read_during_write :
  assert property (@(posedge clk) (we && re) |-> (waddr != raddr))
  else $error("gft_ram_2p: read and write of address %0d in one cycle", raddr);

  write_in_range :
  assert property (@(posedge clk) we |-> (32'(waddr) < Depth));

  read_in_range :
  assert property (@(posedge clk) re |-> (32'(raddr) < Depth));
`endif

endmodule
