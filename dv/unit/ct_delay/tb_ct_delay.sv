// Cut-through delay line unit test

module tb_ct_delay;
  import gft_pkg::*;

  localparam int unsigned DelayW = $clog2(CtMaxDelay + 1);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $fatal(1, "tb_ct_delay: watchdog expired");
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("tb_ct_delay: FAIL %s at %0t", what, $time);
    end
  endtask

  logic [CtCycleW-1:0] cycle;
  logic [7:0] delay;
  logic in_valid;
  gft_word_t in;
  logic out_valid;
  gft_word_t out;
  logic out_slot;
  logic [DelayW-1:0] line_delay;
  logic [CtCycleW-1:0] sof_cycle[2];

  gft_ct_delay u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cycle     (cycle),
      .delay     (delay),
      .in_valid  (in_valid),
      .in        (in),
      .out_valid (out_valid),
      .out       (out),
      .out_slot  (out_slot),
      .line_delay(line_delay),
      .sof_cycle (sof_cycle)
  );

  // Free-running cycle count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= '0;
    else cycle <= cycle + 1'b1;
  end

  // Reference: words due at their entry cycle plus the delay in force
  typedef struct {
    int unsigned due;
    gft_word_t   word;
    logic        slot;
  } expect_t;

  expect_t expected[$];
  int unsigned now_cycle = 0;
  int unsigned model_delay;
  int unsigned quiet = 0;
  logic model_next_slot = 1'b0;
  logic model_slot = 1'b0;
  int unsigned model_sof[2] = '{0, 0};
  int unsigned passed_words = 0;

  function automatic int unsigned clamp(input int unsigned value);
    if (value < CtMinDelay) return CtMinDelay;
    if (value > CtMaxDelay) return CtMaxDelay;
    return value;
  endfunction

  initial model_delay = clamp(GftCfgBuild.ct_delay);

  always @(posedge clk) begin
    if (rst_n) begin
      expect_t item;
      // Output of this cycle, seen before the edge
      if (expected.size() > 0 && expected[0].due == now_cycle) begin
        item = expected.pop_front();
        check(out_valid, $sformatf("word due at cycle %0d missing", now_cycle));
        check(out == item.word, "delayed word");
        check(out_slot == item.slot, "delayed word slot");
        passed_words++;
      end else begin
        check(!out_valid, $sformatf("word out of turn at cycle %0d", now_cycle));
      end
      check(32'(line_delay) == model_delay, $sformatf("delay %0d, expected %0d", line_delay, model_delay));
      check(32'(sof_cycle[0]) == model_sof[0] && 32'(sof_cycle[1]) == model_sof[1], "start cycles");

      // Input of this cycle
      if (in_valid) begin
        if (in.sof) begin
          model_slot = model_next_slot;
          model_next_slot = !model_next_slot;
          model_sof[model_slot] = 32'(cycle);
        end
        item.due = now_cycle + model_delay;
        item.word = in;
        item.slot = model_slot;
        expected.push_back(item);
      end

      // The delay changes only after a whole line of empty cycles
      if (in_valid) quiet = 0;
      else if (quiet < CtMaxDelay) quiet++;
      else model_delay = clamp(delay);
      now_cycle++;
    end
  end

  logic [7:0] ranges[6] = '{8'd0, 8'd1, 8'd2, 8'd64, 8'd65, 8'd255};

  // Send one frame of the given words at the receive pace
  int unsigned pace = 0;

  task automatic send_frame(input int unsigned words, input logic dense);
    for (int n = 0; n < words; n++) begin
      // Words come 25 of every 64 cycles on a line, or every cycle when dense
      do begin
        @(posedge clk);
        #1;
        pace = (pace + 25) % 64;
        in_valid = 1'b0;
      end while (!dense && pace >= 25);
      in_valid = 1'b1;
      in = '0;
      in.sof = (n == 0);
      in.eof = (n == words - 1);
      in.keep = in.eof ? 4'($urandom_range(15, 1)) : 4'hf;
      in.data = $urandom;
      in.bad = in.eof && ($urandom_range(3) == 0);
      in.err = in.bad ? gft_rx_err_e'($urandom_range(6, 1)) : RxOk;
    end
    @(posedge clk);
    #1;
    in_valid = 1'b0;
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  initial begin
    in_valid = 1'b0;
    in = '0;
    delay = 8'(GftCfgBuild.ct_delay);
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    idle(70);

    // Back-to-back frames at line rate with the reset delay
    $display("tb_ct_delay: frames at line rate, delay %0d", model_delay);
    for (int f = 0; f < 40; f++) begin
      send_frame($urandom_range(24, 1), 1'b0);
      idle($urandom_range(6, 3));
    end
    idle(100);

    // A new delay written in mid-frame waits for an empty line
    $display("tb_ct_delay: delay changes under traffic");
    for (int round = 0; round < 12; round++) begin
      fork
        send_frame($urandom_range(40, 10), 1'b0);
        begin
          idle($urandom_range(20, 1));
          delay = 8'($urandom_range(80));
        end
      join
      idle($urandom_range(120, 2));
    end
    idle(100);

    // Range ends, with every cycle valid
    $display("tb_ct_delay: delays at the range ends, dense words");
    foreach (ranges[i]) begin
      delay = ranges[i];
      idle(CtMaxDelay + 3);
      send_frame($urandom_range(70, 30), 1'b1);
      send_frame($urandom_range(10, 1), 1'b0);
      idle(CtMaxDelay + 3);
    end
    idle(100);

    // Words that arrive just before and just after the line takes a new
    // delay, from the shortest delay to the longest and back
    $display("tb_ct_delay: first word 63 to 67 cycles after the last, delay 2 and 64 in turn");
    for (int gap = 61; gap <= 65; gap++) begin
      for (int turn = 0; turn < 2; turn++) begin
        delay = turn == 0 ? 8'd64 : 8'd2;
        send_frame($urandom_range(8, 2), 1'b1);
        idle(gap);
        send_frame($urandom_range(8, 2), 1'b1);
        idle(CtMaxDelay + 3);
      end
    end
    idle(100);

    check(expected.size() == 0, "every word left");
    check(passed_words > 1000, $sformatf("words passed %0d", passed_words));
    $display("tb_ct_delay: %0d words passed the line", passed_words);
    $display("tb_ct_delay: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_ct_delay: failed");
    $finish;
  end

endmodule
