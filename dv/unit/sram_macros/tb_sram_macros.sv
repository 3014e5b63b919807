// SRAM tiles on the macro models

`timescale 1ns / 1ps

module tb_sram_macros;

  localparam int unsigned OnePortShapes = 5;
  localparam int unsigned TwoPortShapes = 4;
  localparam int unsigned OnePortWidth = 64;
  localparam int unsigned TwoPortWidth = 32;
  localparam int unsigned OnePortDepths[OnePortShapes] = '{64, 256, 512, 1024, 2048};
  localparam int unsigned TwoPortDepths[TwoPortShapes] = '{64, 256, 512, 1024};
  localparam int unsigned RandomCycles = 4000;

  logic clk = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned shapes_done = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (100000) @(posedge clk);
    $fatal(1, "tb_sram_macros: watchdog expired");
  end

  function automatic void check(input logic ok, input string what);
    checks++;
    if (ok !== 1'b1) begin
      errors++;
      $error("tb_sram_macros: %s", what);
    end
  endfunction

  // Single-port tiles: fill, read back, then random requests
  for (genvar shape = 0; shape < OnePortShapes; shape++) begin : g_one_port
    localparam int unsigned Depth = OnePortDepths[shape];
    localparam int unsigned AddrW = $clog2(Depth);

    logic req = 1'b0;
    logic we = 1'b0;
    logic [AddrW-1:0] addr = '0;
    logic [OnePortWidth-1:0] wdata = '0;
    logic [OnePortWidth-1:0] rdata;
    logic [OnePortWidth-1:0] model[Depth];

    gft_sram_1p_tile #(
        .Depth(Depth),
        .Width(OnePortWidth)
    ) u_tile (
        .clk  (clk),
        .req  (req),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    initial begin
      logic [OnePortWidth-1:0] held;

      // Write every row
      for (int unsigned row = 0; row < Depth; row++) begin
        @(negedge clk);
        req = 1'b1;
        we = 1'b1;
        addr = AddrW'(row);
        wdata = {$urandom, $urandom};
        model[row] = wdata;
      end

      // Read every row back
      for (int unsigned row = 0; row < Depth; row++) begin
        @(negedge clk);
        req = 1'b1;
        we = 1'b0;
        addr = AddrW'(row);
        @(negedge clk);
        req = 1'b0;
        check(rdata === model[row], $sformatf("1p %0d row %0d read %h, wrote %h", Depth, row,
                                               rdata, model[row]));
      end
      held = rdata;

      // Mix reads, writes and idle cycles, checking that the output holds
      for (int unsigned cycle = 0; cycle < RandomCycles; cycle++) begin
        logic [AddrW-1:0] row;
        logic read;
        row = AddrW'($urandom_range(Depth - 1));
        read = 1'b0;
        @(negedge clk);
        req = ($urandom_range(3) != 0);
        we = $urandom_range(1);
        addr = row;
        wdata = {$urandom, $urandom};
        if (req && we) begin
          model[row] = wdata;
        end else if (req) begin
          read = 1'b1;
        end
        @(negedge clk);
        req = 1'b0;
        if (read) begin
          check(rdata === model[row], $sformatf("1p %0d row %0d read %h, expected %h", Depth,
                                                 row, rdata, model[row]));
          held = rdata;
        end else begin
          check(rdata === held, $sformatf("1p %0d output %h not held at %h", Depth, rdata,
                                           held));
        end
      end
      $display("tb_sram_macros: single-port %0d x %0d done", Depth, OnePortWidth);
      shapes_done++;
    end
  end

  // Two-port tiles: fill, read back, then random writes beside reads
  for (genvar shape = 0; shape < TwoPortShapes; shape++) begin : g_two_port
    localparam int unsigned Depth = TwoPortDepths[shape];
    localparam int unsigned AddrW = $clog2(Depth);

    logic we = 1'b0;
    logic [AddrW-1:0] waddr = '0;
    logic [TwoPortWidth-1:0] wdata = '0;
    logic re = 1'b0;
    logic [AddrW-1:0] raddr = '0;
    logic [TwoPortWidth-1:0] rdata;
    logic [TwoPortWidth-1:0] model[Depth];

    gft_sram_2p_tile #(
        .Depth(Depth),
        .Width(TwoPortWidth)
    ) u_tile (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );

    initial begin
      logic [TwoPortWidth-1:0] held;

      // Write every row
      for (int unsigned row = 0; row < Depth; row++) begin
        @(negedge clk);
        we = 1'b1;
        waddr = AddrW'(row);
        wdata = $urandom;
        model[row] = wdata;
      end
      @(negedge clk);
      we = 1'b0;

      // Read every row back
      for (int unsigned row = 0; row < Depth; row++) begin
        @(negedge clk);
        re = 1'b1;
        raddr = AddrW'(row);
        @(negedge clk);
        re = 1'b0;
        check(rdata === model[row], $sformatf("2p %0d row %0d read %h, wrote %h", Depth, row,
                                               rdata, model[row]));
      end
      held = rdata;

      // Write and read other rows in the same cycles, and check the output holds
      for (int unsigned cycle = 0; cycle < RandomCycles; cycle++) begin
        logic [TwoPortWidth-1:0] expected;
        @(negedge clk);
        we = $urandom_range(1);
        re = $urandom_range(1);
        waddr = AddrW'($urandom_range(Depth - 1));
        raddr = AddrW'($urandom_range(Depth - 1));
        if (we && re && raddr == waddr) begin
          raddr = raddr + 1'b1;
        end
        wdata = $urandom;
        expected = re ? model[raddr] : held;
        if (we) begin
          model[waddr] = wdata;
        end
        @(negedge clk);
        check(rdata === expected, $sformatf("2p %0d output %h, expected %h", Depth, rdata,
                                             expected));
        held = rdata;
        we = 1'b0;
        re = 1'b0;
      end
      $display("tb_sram_macros: two-port %0d x %0d done", Depth, TwoPortWidth);
      shapes_done++;
    end
  end

  // Report once every shape has finished
  initial begin
    $display("tb_sram_macros: %0d single-port and %0d two-port shapes", OnePortShapes,
             TwoPortShapes);
    wait (shapes_done == OnePortShapes + TwoPortShapes);
    @(negedge clk);
    $display("tb_sram_macros: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) begin
      $fatal(1, "tb_sram_macros: failures");
    end
    $finish;
  end

endmodule
