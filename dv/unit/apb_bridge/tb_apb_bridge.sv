// APB bridge unit test

module tb_apb_bridge;
  import gft_pkg::*;

  localparam int unsigned UpCycles = 8;
  localparam int unsigned ClkHalf = 24;
  localparam int unsigned MaxLatency = 40;

  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b0;
  logic presetn = 1'b0;
  int unsigned pclk_half = 8;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #(ClkHalf) clk = ~clk;

  // The APB clock starts off the core clock's grid and keeps its edges on even
  // times, so resets driven at odd times never meet an edge.
  initial begin
    #6;
    forever #(pclk_half) pclk = ~pclk;
  end

  // Cycle watchdog
  initial begin
    repeat (3000000) @(posedge clk);
    $fatal(1, "tb_apb_bridge: watchdog expired");
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_apb_bridge: %s at %0t", what, $time);
    end
  endtask

  // Device under test
  logic [15:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic req_valid;
  gft_reg_req_t req;
  logic rsp_valid;
  gft_reg_rsp_t rsp;

  gft_apb_bridge u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .pclk     (pclk),
      .presetn  (presetn),
      .paddr    (paddr),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .req_valid(req_valid),
      .req      (req),
      .rsp_valid(rsp_valid),
      .rsp      (rsp)
  );

  // Core stand-in: logs each request and answers it after a random delay,
  // and like the register block it forgets everything on rst_n.
  typedef struct {
    longint unsigned when;
    gft_reg_req_t    req;
    logic            err;
    logic [31:0]     rdata;
  } exec_t;

  typedef struct {
    longint unsigned due;
    gft_reg_rsp_t    rsp;
  } pending_t;

  exec_t executed[$];
  pending_t pending[$];
  longint unsigned core_cycle = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
      rsp_valid <= 1'b0;
      rsp <= '0;
    end else begin
      core_cycle++;
      rsp_valid <= 1'b0;
      if (req_valid) begin
        exec_t entry;
        pending_t answer;
        entry.when  = $time;
        entry.req   = req;
        entry.err   = ($urandom_range(7) == 0);
        entry.rdata = $urandom;
        executed.push_back(entry);
        answer.due = core_cycle + (($urandom_range(3) == 0) ? MaxLatency : $urandom_range(1, 4)) -
            1;
        answer.rsp.err = entry.err;
        answer.rsp.rdata = entry.rdata;
        pending.push_back(answer);
      end
      if (pending.size() != 0 && pending[0].due <= core_cycle) begin
        rsp_valid <= 1'b1;
        rsp <= pending[0].rsp;
        void'(pending.pop_front());
      end
    end
  end

  // Reset history for the checker
  longint unsigned up_after = 0;
  longint unsigned last_assert = 0;
  longint unsigned core_released = 0;
  longint unsigned apb_released = 0;
  logic any_reset;
  int unsigned hits_in_flight = 0;
  int unsigned late_checked = 0;

  assign any_reset = !rst_n || !presetn;

  // Count answers to aborted accesses, which the bridge must drop
  int unsigned stale_answers = 0;

  // A request may still reach the core up to four cycles after presetn is
  // asserted, because the core half sees presetn through a two-stage
  // synchronizer. It counts for the aborted access.
  localparam int unsigned LateCycles = 4;
  gft_reg_req_t aborted_req;
  logic aborted_valid = 1'b0;
  int unsigned late_requests = 0;

  always @(posedge clk) begin
    if (rst_n && rsp_valid && u_dut.abandoned) stale_answers++;
  end

  always @(negedge rst_n or negedge presetn) last_assert = $time;

  function automatic void note_release();
    longint unsigned released;
    released = (core_released > apb_released) ? core_released : apb_released;
    up_after = released + UpCycles * 2 * ClkHalf + UpCycles * 2 * pclk_half;
  endfunction

  // Match an access against what the core stand-in executed
  task automatic judge(input gft_reg_req_t sent, input longint unsigned started,
                       input longint unsigned finished, input logic err, input logic [31:0] rdata,
                       input int unsigned waits, input logic reset_at_start);
    exec_t mine[$];
    logic  hit;
    hit = (last_assert >= started) || reset_at_start;

    // A reset asserted in the time step of the edge that ends the access may
    // come after the edge, and the access then completes normally
    if (last_assert + 1 == finished && !err) hit = reset_at_start;
    while (executed.size() != 0 && executed[0].when <= finished) begin
      exec_t entry;
      entry = executed.pop_front();
      if (aborted_valid && entry.req == aborted_req &&
          entry.when <= last_assert + LateCycles * 2 * ClkHalf) begin
        // The aborted access's request was already on its way to the core
        aborted_valid = 1'b0;
        late_requests++;
      end else if (entry.when < started) begin
        check(1'b0, $sformatf("request for 0x%04h executed outside any access", entry.req.addr));
      end else begin
        mine.push_back(entry);
      end
    end
    check(mine.size() <= 1, $sformatf("access 0x%04h executed %0d times", sent.addr, mine.size()));
    if (err) check(rdata == '0, "read data not zero with PSLVERR");
    if (reset_at_start) begin
      check(err && mine.size() == 0, "access during reset not refused");
      check(waits == 0, $sformatf("access during reset took %0d wait states", waits));
    end else if (hit) begin
      hits_in_flight++;
      check(err, "access hit by a reset completed without PSLVERR");
      aborted_valid = (mine.size() == 0);
      aborted_req   = sent;
    end
    if (mine.size() == 1) begin
      check(mine[0].req == sent, $sformatf(
            "request 0x%04h/%0b/%08h/%h executed as 0x%04h/%0b/%08h/%h",
            sent.addr,
            sent.write,
            sent.wdata,
            sent.strb,
            mine[0].req.addr,
            mine[0].req.write,
            mine[0].req.wdata,
            mine[0].req.strb
            ));
      if (!hit) begin
        check(err == mine[0].err, "PSLVERR differs from the core response");
        check(rdata == ((sent.write || mine[0].err) ? 32'h0 : mine[0].rdata), $sformatf(
              "read data %08h, core gave %08h", rdata, mine[0].rdata));
      end
    end else if (!hit && !reset_at_start) begin
      check(err, "access lost without PSLVERR");
      check(started < up_after, "access refused after both resets were long released");
    end
  endtask

  // One APB access, entered at a rising edge of pclk and left just after one.
  // Signals change one time unit after the edge.
  task automatic apb_access(input logic write, input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic err);
    gft_reg_req_t sent;
    longint unsigned started;
    int unsigned waits;
    logic [31:0] rdata;
    logic reset_at_start;
    sent.write = write;
    sent.addr  = addr;
    sent.wdata = data;
    sent.strb  = write ? strb : 4'b0000;
    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    started = $time;
    reset_at_start = any_reset;
    @(posedge pclk);
    #1;
    reset_at_start = reset_at_start && any_reset;
    penable = 1'b1;
    waits = 0;
    @(posedge pclk);
    while (!pready) begin
      waits++;
      @(posedge pclk);
    end
    err   = pslverr;
    rdata = prdata;
    #1;
    psel = 1'b0;
    penable = 1'b0;
    judge(sent, started, $time, err, rdata, waits, reset_at_start);
  endtask

  task automatic random_access();
    logic err;
    apb_access($urandom_range(1), 16'($urandom), $urandom, 4'($urandom), err);
  endtask

  // Accesses with random gaps until told to stop
  logic stop_traffic;

  task automatic traffic(input int unsigned count);
    for (int unsigned n = 0; n < count && !stop_traffic; n++) begin
      random_access();
      repeat ($urandom_range(3) == 0 ? $urandom_range(6) : 0) @(posedge pclk);
    end
  endtask

  // Assert one reset or both while an access is in flight, release them on
  // their own clocks, then start an access in the first cycle after
  task automatic reset_episode(input logic core, input logic apb);
    logic err;
    stop_traffic = 1'b0;
    fork
      traffic(100000);
      begin
        wait (psel && penable);
        #(2 * $urandom_range(8 * ClkHalf));
        if (core) rst_n = 1'b0;
        if (apb) presetn = 1'b0;
        #(2 * $urandom_range(10 * ClkHalf) + 1);
        stop_traffic = 1'b1;
      end
    join

    // Accesses during the reset are refused at once
    repeat (3) random_access();

    if (core) begin
      @(posedge clk);
      #1 rst_n = 1'b1;
      core_released = $time;
    end
    if (apb) begin
      @(posedge pclk);
      #1 presetn = 1'b1;
      apb_released = $time;
    end
    note_release();
    late_checked++;
    apb_access($urandom_range(1), 16'($urandom), $urandom, 4'($urandom), err);
    stop_traffic = 1'b0;
    traffic(20 + $urandom_range(20));
  endtask

  // Release presetn on its own clock, wait until the bridge must be idle
  // and up, then start an access, which the checker expects to complete
  task automatic presetn_recover();
    int unsigned cycles;
    logic err;
    repeat ($urandom_range(1, 3)) @(posedge pclk);
    #1 presetn = 1'b1;
    apb_released = $time;
    note_release();

    cycles = 0;
    while (u_dut.busy && cycles < MaxLatency + 2 * UpCycles) begin
      @(posedge clk);
      cycles++;
    end
    check(!u_dut.busy, "bridge still busy after presetn");

    while ($time < up_after) @(posedge pclk);
    late_checked++;
    apb_access($urandom_range(1), 16'($urandom), $urandom, 4'($urandom), err);
  endtask

  // Assert presetn alone at every time step of one access, or after it
  // where the access is shorter than the span
  task automatic presetn_sweep(input int unsigned span);
    for (int unsigned offset = 0; offset < span; offset++) begin
      fork
        random_access();
        begin
          wait (psel);
          #(offset);
          presetn = 1'b0;
        end
      join
      presetn_recover();
    end
  endtask

  // Assert presetn alone one time unit before, at or after the clk edge that
  // ends the cycle of req_new, where the request register samples it
  task automatic presetn_at_request(input int shift);
    longint unsigned edge_time;
    int delay;
    fork
      random_access();
      begin
        wait (u_dut.req_new);
        edge_time = (($time - ClkHalf) / (2 * ClkHalf) + 1) * 2 * ClkHalf + ClkHalf;
        delay = int'(edge_time - $time) + shift;
        #(delay);
        presetn = 1'b0;
      end
    join
    presetn_recover();
  endtask

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    stop_traffic = 1'b0;

    #101;
    rst_n = 1'b1;
    core_released = $time;
    #200;
    @(posedge pclk);
    #1 presetn = 1'b1;
    apb_released = $time;
    note_release();

    for (int phase = 0; phase < 3; phase++) begin
      case (phase)
        0: begin
          pclk_half = 8;
          $display("tb_apb_bridge: pclk faster than clk");
        end
        1: begin
          pclk_half = 70;
          $display("tb_apb_bridge: pclk slower than clk");
        end
        default: begin
          pclk_half = 34;
          $display("tb_apb_bridge: pclk unrelated to clk");
        end
      endcase
      note_release();
      repeat (4) @(posedge pclk);

      // Back-to-back and spaced accesses
      traffic(300);

      $display("tb_apb_bridge: rst_n alone");
      repeat (6) reset_episode(1'b1, 1'b0);
      $display("tb_apb_bridge: presetn alone");
      repeat (6) reset_episode(1'b0, 1'b1);
      $display("tb_apb_bridge: both resets");
      repeat (2) reset_episode(1'b1, 1'b1);

      $display("tb_apb_bridge: presetn at every step of an access");
      presetn_sweep(24 * 2 * ClkHalf);
      $display("tb_apb_bridge: presetn at the edge after req_new");
      for (int shift = -1; shift <= 1; shift++) begin
        repeat (10) presetn_at_request(shift);
      end
    end

    // Nothing may execute after the last access
    repeat (100) @(posedge clk);
    check(executed.size() == 0, "request executed after the last access");
    check(hits_in_flight >= 30, $sformatf("only %0d accesses hit by a reset", hits_in_flight));
    check(stale_answers >= 5, $sformatf("only %0d answers to aborted accesses", stale_answers));
    $display("tb_apb_bridge: %0d accesses hit by a reset, %0d first-cycle accesses",
             hits_in_flight, late_checked);
    $display("tb_apb_bridge: %0d stale answers dropped, %0d requests delivered after a reset",
             stale_answers, late_requests);

    $display("tb_apb_bridge: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_apb_bridge: failed");
    $finish;
  end

endmodule
