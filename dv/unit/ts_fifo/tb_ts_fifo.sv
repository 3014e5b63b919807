// Timestamp FIFO unit test

module tb_ts_fifo;
  import gft_pkg::*;

  localparam int unsigned Depth = GftCfgBuild.ts_fifo_depth;
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (100000) @(posedge clk);
    $fatal(1, "tb_ts_fifo: watchdog expired");
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("tb_ts_fifo: FAIL %s at %0t", what, $time);
    end
  endtask

  logic clear;
  logic push_valid;
  gft_ts_entry_t push;
  logic pop;
  gft_ts_entry_t head;
  logic [CountW-1:0] count;
  logic overflow;

  gft_ts_fifo u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push_valid(push_valid),
      .push      (push),
      .pop       (pop),
      .head      (head),
      .count     (count),
      .overflow  (overflow)
  );

  // Queue model
  gft_ts_entry_t model[$];
  logic overflow_expected = 1'b0;

  always @(negedge clk) begin
    if (rst_n) begin
      check(32'(count) == model.size(), $sformatf("count %0d, expected %0d", count, model.size()));
      if (model.size() > 0) check(head == model[0], "head entry");
      check(overflow == overflow_expected, "overflow pulse");
      overflow_expected = 1'b0;
      // Apply this cycle's requests; a push finding the FIFO full is lost
      // even when a pop leaves in the same cycle. A clear empties the FIFO
      // and drops the cycle's push without an overflow.
      if (clear) begin
        model.delete();
      end else begin
        if (push_valid && model.size() >= Depth) overflow_expected = 1'b1;
        if (pop && model.size() > 0) void'(model.pop_front());
        if (push_valid && !overflow_expected) model.push_back(push);
      end
    end
  end

  function automatic gft_ts_entry_t random_entry();
    gft_ts_entry_t entry;
    entry.time_stamp.sec = {$urandom, $urandom};
    entry.time_stamp.ns = 30'($urandom % 1_000_000_000);
    entry.seq_id = 16'($urandom);
    entry.msg_type = 4'($urandom);
    return entry;
  endfunction

  initial begin
    clear = 1'b0;
    push_valid = 1'b0;
    push = '0;
    pop = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Fill past the depth: the extra pushes are dropped and flagged
    $display("tb_ts_fifo: fill and overflow");
    for (int n = 0; n < Depth + 3; n++) begin
      @(posedge clk);
      #1;
      push_valid = 1'b1;
      push = random_entry();
    end
    @(posedge clk);
    #1;
    push_valid = 1'b0;

    // Drain in order, with pops of an empty FIFO at the end
    $display("tb_ts_fifo: drain");
    for (int n = 0; n < Depth + 2; n++) begin
      @(posedge clk);
      #1;
      pop = 1'b1;
    end
    @(posedge clk);
    #1;
    pop = 1'b0;

    // Fill past the depth, then hold the FIFO clear while pushes keep coming
    $display("tb_ts_fifo: clear");
    for (int n = 0; n < Depth + 2; n++) begin
      @(posedge clk);
      #1;
      push_valid = 1'b1;
      push = random_entry();
    end
    @(posedge clk);
    #1;
    clear = 1'b1;
    repeat (4) begin
      @(posedge clk);
      #1;
      push = random_entry();
      pop = $urandom_range(1);
    end
    clear = 1'b0;
    push_valid = 1'b0;
    pop = 1'b0;
    @(posedge clk);
    #1;
    check(count == '0, "FIFO empty after the clear");

    // The first push after the clear is the head
    push_valid = 1'b1;
    push = random_entry();
    @(posedge clk);
    #1;
    push_valid = 1'b0;
    @(posedge clk);
    #1;
    check(32'(count) == 1, "one entry after the clear");
    pop = 1'b1;
    @(posedge clk);
    #1;
    pop = 1'b0;

    // Random pushes and pops
    $display("tb_ts_fifo: random traffic");
    for (int n = 0; n < 5000; n++) begin
      @(posedge clk);
      #1;
      push_valid = ($urandom_range(2) == 0);
      push = random_entry();
      pop = ($urandom_range(2) == 0);
      clear = ($urandom_range(199) == 0);
    end
    clear = 1'b0;
    @(posedge clk);
    #1;
    push_valid = 1'b0;
    pop = 1'b0;
    repeat (3) @(posedge clk);

    $display("tb_ts_fifo: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_ts_fifo: failed");
    $finish;
  end

endmodule
