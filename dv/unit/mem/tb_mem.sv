// Wrapper unit test

module tb_mem;
  import gft_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "tb_mem: watchdog expired");
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_mem: %s", what);
    end
  endtask

  // Single-port RAMs: flops and a macro tiling of two rows
  localparam int unsigned SmallDepth = 64;
  localparam int unsigned SmallWidth = 40;
  localparam int unsigned BigDepth = 4096;
  localparam int unsigned BigWidth = 100;

  logic sp_req;
  logic sp_we;
  logic [11:0] sp_addr;
  logic [BigWidth-1:0] sp_wdata;
  logic [SmallWidth-1:0] small_rdata;
  logic [BigWidth-1:0] big_rdata;

  gft_ram_1p #(
      .Depth(SmallDepth),
      .Width(SmallWidth)
  ) u_small (
      .clk  (clk),
      .req  (sp_req),
      .we   (sp_we),
      .addr (sp_addr[5:0]),
      .wdata(sp_wdata[SmallWidth-1:0]),
      .rdata(small_rdata)
  );

  gft_ram_1p #(
      .Depth(BigDepth),
      .Width(BigWidth)
  ) u_big (
      .clk  (clk),
      .req  (sp_req),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .rdata(big_rdata)
  );

  // Two-port RAM with a macro tiling of two rows
  localparam int unsigned TpDepth = 2048;
  localparam int unsigned TpWidth = 40;

  logic tp_we;
  logic [10:0] tp_waddr;
  logic [TpWidth-1:0] tp_wdata;
  logic tp_re;
  logic [10:0] tp_raddr;
  logic [TpWidth-1:0] tp_rdata;

  gft_ram_2p #(
      .Depth(TpDepth),
      .Width(TpWidth)
  ) u_two_port (
      .clk  (clk),
      .we   (tp_we),
      .waddr(tp_waddr),
      .wdata(tp_wdata),
      .re   (tp_re),
      .raddr(tp_raddr),
      .rdata(tp_rdata)
  );

  // FIFO of depth 3 with random stalls
  typedef logic [15:0] item_t;
  logic f_in_valid;
  logic f_in_ready;
  item_t f_in_data;
  logic f_out_valid;
  logic f_out_ready;
  item_t f_out_data;
  logic [1:0] f_count;

  gft_fifo #(
      .T(item_t),
      .Depth(3)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (f_in_valid),
      .in_ready (f_in_ready),
      .in_data  (f_in_data),
      .out_valid(f_out_valid),
      .out_ready(f_out_ready),
      .out_data (f_out_data),
      .count    (f_count)
  );

  // Synchronizer
  logic sync_d;
  logic sync_q;

  gft_sync #(
      .Width (1),
      .Stages(2)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (sync_d),
      .q    (sync_q)
  );

  logic [BigWidth-1:0] big_model[BigDepth];
  logic [TpWidth-1:0] tp_model[TpDepth];
  logic [SmallWidth-1:0] small_model[SmallDepth];

  initial begin
    sp_req = 1'b0;
    sp_we = 1'b0;
    sp_addr = '0;
    sp_wdata = '0;
    tp_we = 1'b0;
    tp_re = 1'b0;
    tp_waddr = '0;
    tp_raddr = '0;
    tp_wdata = '0;
    f_in_valid = 1'b0;
    f_in_data = '0;
    f_out_ready = 1'b0;
    sync_d = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Fill every row of the single-port RAMs
    $display("tb_mem: single-port fill");
    for (int unsigned a = 0; a < BigDepth; a++) begin
      @(negedge clk);
      sp_req = 1'b1;
      sp_we = 1'b1;
      sp_addr = 12'(a);
      sp_wdata = {$urandom, $urandom, $urandom, $urandom};
      big_model[a] = sp_wdata;
      small_model[a%SmallDepth] = sp_wdata[SmallWidth-1:0];
    end

    // Read back in random order
    $display("tb_mem: single-port read back");
    for (int unsigned n = 0; n < 3000; n++) begin
      int unsigned a;
      a = $urandom_range(BigDepth - 1);
      @(negedge clk);
      sp_req  = 1'b1;
      sp_we   = 1'b0;
      sp_addr = 12'(a);
      @(negedge clk);
      sp_req = 1'b0;
      check(big_rdata == big_model[a], $sformatf("big row %0d", a));
      check(small_rdata == small_model[a%SmallDepth], $sformatf("small row %0d", a % SmallDepth));
      // Held between reads
      @(negedge clk);
      check(big_rdata == big_model[a], $sformatf("big row %0d held", a));
    end
    @(negedge clk);
    sp_req = 1'b0;

    // Two-port: writes and reads of other rows in the same cycle
    $display("tb_mem: two-port");
    for (int unsigned a = 0; a < TpDepth; a++) begin
      @(negedge clk);
      tp_we = 1'b1;
      tp_waddr = 11'(a);
      tp_wdata = TpWidth'({$urandom, $urandom});
      tp_model[a] = tp_wdata;
    end
    for (int unsigned n = 0; n < 3000; n++) begin
      int unsigned ra;
      int unsigned wa;
      ra = $urandom_range(TpDepth - 1);
      wa = (ra + 1 + $urandom_range(TpDepth - 2)) % TpDepth;
      @(negedge clk);
      tp_re = 1'b1;
      tp_raddr = 11'(ra);
      tp_we = 1'b1;
      tp_waddr = 11'(wa);
      tp_wdata = TpWidth'({$urandom, $urandom});
      @(negedge clk);
      tp_re = 1'b0;
      tp_we = 1'b0;
      check(tp_rdata == tp_model[ra], $sformatf("two-port row %0d", ra));
      tp_model[wa] = tp_wdata;
    end

    // FIFO order under random stalls on both sides
    $display("tb_mem: fifo");
    fork
      begin
        for (int unsigned n = 0; n < 2000; n++) begin
          @(negedge clk);
          f_in_valid = 1'b1;
          f_in_data  = 16'(n);
          do @(posedge clk); while (!f_in_ready);
          @(negedge clk);
          f_in_valid = 1'b0;
          repeat ($urandom_range(2)) @(negedge clk);
        end
      end
      begin
        for (int unsigned n = 0; n < 2000; n++) begin
          @(negedge clk);
          f_out_ready = ($urandom_range(3) != 0);
          while (!(f_out_valid && f_out_ready)) begin
            @(negedge clk);
            f_out_ready = ($urandom_range(3) != 0);
          end
          check(f_out_data == 16'(n), $sformatf("fifo item %0d read %0d", n, f_out_data));
          @(posedge clk);
          @(negedge clk);
          f_out_ready = 1'b0;
        end
      end
    join
    check(f_count == 0, "fifo empty at the end");

    // Synchronizer: two cycles of delay
    $display("tb_mem: sync");
    @(negedge clk);
    sync_d = 1'b1;
    @(negedge clk);
    check(sync_q == 1'b0, "sync after one edge");
    @(negedge clk);
    check(sync_q == 1'b1, "sync after two edges");

    $display("tb_mem: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_mem: failed");
    $finish;
  end

endmodule
