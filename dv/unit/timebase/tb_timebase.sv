// Time base unit test

module tb_timebase;
  import gft_pkg::*;

  localparam longint unsigned NsPerSecond = 64'd1_000_000_000;
  localparam logic [39:0] Incr12p5 = 40'h0C_8000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $fatal(1, "tb_timebase: watchdog expired");
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("tb_timebase: FAIL %s at %0t", what, $time);
    end
  endtask

  gft_tb_ctl_t ctl;
  logic [15:0] tick_div;
  logic step_ready;
  gft_now_t now_lead;
  gft_step_t step_lead;
  gft_now_t now;
  gft_step_t step;
  logic [31:0] slew_left;
  logic pps;

  gft_timebase u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctl       (ctl),
      .tick_div  (tick_div),
      .step_ready(step_ready),
      .now       (now_lead),
      .step      (step_lead),
      .slew_left (slew_left),
      .pps       (pps)
  );

  // The units see the time through one register, and the checks below are
  // made on that view
  gft_time_reg u_time_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .now_in(now_lead),
      .now   (now)
  );

  gft_step_reg u_step_reg (
      .clk    (clk),
      .rst_n  (rst_n),
      .step_in(step_lead),
      .step   (step)
  );

  // Time model, written from the time base rules
  longint unsigned m_sec;
  longint unsigned m_ns;
  longint unsigned m_frac;
  longint unsigned m_lin;
  longint signed m_slew;
  int unsigned m_tick;
  int unsigned m_tick_count;
  logic m_tick_pulse;
  logic m_pps;
  logic model_on = 1'b0;
  // Rate, slew, tick divider and start of the previous cycle, which is what
  // moves the time that the units see in this cycle
  gft_tb_ctl_t ctl_prev;
  logic [15:0] tick_div_prev;
  logic tick_started = 1'b0;
  int unsigned double_carries = 0;

  // Expected step, and for a load the exact move of the PTP time, which can
  // exceed the 64-bit linear count
  logic step_expected = 1'b0;
  longint signed step_delta;
  logic load_expected = 1'b0;
  logic [127:0] load_move;
  // The same move as seconds modulo 2^48 and signed ns
  logic [47:0] split_sec;
  longint signed split_ns;
  int unsigned step_wait;
  logic ready_q = 1'b0;
  int unsigned applies = 0;
  logic saw_pending = 1'b0;

  function automatic longint signed slew_left_model();
    longint signed magnitude;
    magnitude = (m_slew < 0) ? -m_slew : m_slew;
    magnitude = (magnitude + 255) / 256;
    return (m_slew < 0) ? -magnitude : magnitude;
  endfunction

  // Compare every cycle, then advance the model by this cycle's inputs
  always @(negedge clk) begin
    if (model_on) begin
      check(now.ptp.sec == 48'(m_sec), $sformatf("seconds %0d, expected %0d", now.ptp.sec, m_sec));
      check(now.ptp.ns == 30'(m_ns), $sformatf("ns %0d, expected %0d", now.ptp.ns, m_ns));
      check(now.lin == m_lin, $sformatf("linear %0d, expected %0d", now.lin, m_lin));
      check(now.tick == TickW'(m_tick), $sformatf("tick %0d, expected %0d", now.tick, m_tick));
      check(now.tick_pulse == m_tick_pulse, "tick pulse");
      check(pps == m_pps, $sformatf("pps %0b at %0d.%09d", pps, now.ptp.sec, now.ptp.ns));
      check(slew_left == 32'(slew_left_model()), $sformatf(
            "slew left %0d, expected %0d", signed'(slew_left), slew_left_model()));

      // Two phases: pending with the delta, then one apply after ready
      if (step.split) begin
        check(step.pending || step.apply, "split without a step");
        check(step.split_sec == split_sec && longint'(signed'(step.split_ns)) == split_ns, $sformatf(
              "split %0d s %0d ns, expected %0d s %0d ns", step.split_sec, signed'(step.split_ns),
              split_sec, split_ns));
      end
      if (step.pending) begin
        saw_pending = 1'b1;
        check(step_expected, "step pending without a request");
        check(signed'(step.delta_ns) == step_delta, $sformatf(
              "step delta %0d, expected %0d", signed'(step.delta_ns), step_delta));
      end
      if (step.apply) begin
        check(step_expected && saw_pending, "step applied without a pending phase");
        check(ready_q, "step applied before ready");
        check(!step.pending, "pending during apply");
        applies++;
      end

      begin
        longint unsigned incr_now;
        longint unsigned sum;
        longint unsigned whole;
        logic [127:0] full;
        incr_now = longint'(ctl_prev.incr);
        if (m_slew > 0) incr_now = incr_now + (64'd1 << 24);
        if (m_slew < 0) incr_now = incr_now - (64'd1 << 24);
        sum = m_frac + incr_now;
        whole = sum >> 32;
        m_frac = sum & 64'hffff_ffff;
        full = 128'(m_sec) * NsPerSecond + 128'(m_ns) + 128'(whole);
        if (step.apply) begin
          if (m_ns + whole + (longint'(step_delta) % NsPerSecond) >= 2 * NsPerSecond)
            double_carries++;
          full = full + (load_expected ? load_move : 128'(signed'(step_delta)));
          step_expected = 1'b0;
          load_expected = 1'b0;
        end
        // The seconds count modulo 2^48, and the linear time is seconds times
        // 10^9 plus ns modulo 2^64
        if (full[127]) full = full + (128'd1 << 48) * NsPerSecond;
        m_pps = ((full / NsPerSecond) != 128'(m_sec));
        m_sec = 64'(full / NsPerSecond) & 64'h0000_ffff_ffff_ffff;
        m_ns  = 64'(full % NsPerSecond);
        m_lin = 64'(128'(m_sec) * NsPerSecond + 128'(m_ns));
        if (ctl_prev.slew_req) begin
          m_slew = longint'(signed'(ctl_prev.slew_ns)) * 256;
        end else if (m_slew > 0) begin
          m_slew = m_slew - 1;
        end else if (m_slew < 0) begin
          m_slew = m_slew + 1;
        end
        if (!tick_started) begin
          tick_started = 1'b1;
        end else if (tick_div_prev <= 1 || m_tick_count + 1 >= tick_div_prev) begin
          m_tick = (m_tick + 1) % 65536;
          m_tick_count = 0;
          m_tick_pulse = 1'b1;
        end else begin
          m_tick_count++;
          m_tick_pulse = 1'b0;
        end
        ctl_prev = ctl;
        tick_div_prev = tick_div;
      end
    end
  end

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Drive one request for one cycle
  task automatic pulse_step(input longint signed delta_ns);
    @(posedge clk);
    #1;
    ctl.step_req = 1'b1;
    ctl.step_ns = delta_ns;
    step_expected = 1'b1;
    saw_pending = 1'b0;
    step_delta = delta_ns;
    split_sec = 48'(delta_ns / longint'(NsPerSecond));
    split_ns = delta_ns % longint'(NsPerSecond);
    @(posedge clk);
    #1;
    ctl.step_req = 1'b0;
  endtask

  task automatic pulse_load(input longint unsigned sec, input longint unsigned ns);
    @(posedge clk);
    #1;
    ctl.load_req = 1'b1;
    ctl.load_time.sec = 48'(sec);
    ctl.load_time.ns = 30'(ns);
    @(negedge clk);
    // The load is a step from the time of the request cycle
    step_expected = 1'b1;
    load_expected = 1'b1;
    saw_pending = 1'b0;
    step_delta = longint'(sec * NsPerSecond + ns - now.lin);
    load_move = 128'(sec) * NsPerSecond + 128'(ns) -
        (128'(now.ptp.sec) * NsPerSecond + 128'(now.ptp.ns));
    split_sec = 48'(sec) - now.ptp.sec;
    split_ns = longint'(ns) - longint'(now.ptp.ns);
    @(posedge clk);
    #1;
    ctl.load_req = 1'b0;
  endtask

  // Hold ready low for a while, raise it, then wait for the apply
  task automatic finish_step(input int unsigned hold_cycles);
    int unsigned applies_before;
    applies_before = applies;
    step_ready = 1'b0;
    repeat (hold_cycles) @(posedge clk);
    #1;
    step_ready = 1'b1;
    repeat (200) begin
      @(posedge clk);
      if (applies != applies_before) break;
    end
    #1;
    step_ready = 1'b0;
    check(applies == applies_before + 1, "step applied exactly once");
  endtask

  task automatic set_incr(input logic [39:0] incr);
    @(posedge clk);
    #1;
    ctl.incr = incr;
  endtask

  task automatic slew(input int signed ns);
    @(posedge clk);
    #1;
    ctl.slew_req = 1'b1;
    ctl.slew_ns  = ns;
    @(posedge clk);
    #1;
    ctl.slew_req = 1'b0;
  endtask

  // Ready as the time base samples it
  always @(posedge clk) ready_q = step_ready;

  int unsigned cycles = 0;
  always @(posedge clk) if (rst_n) cycles++;

  int unsigned pps_count;
  always @(negedge clk) if (model_on && pps) pps_count++;

  initial begin
    ctl = '0;
    ctl.incr = Incr12p5;
    tick_div = 16'd0;
    step_ready = 1'b0;
    m_sec = 0;
    m_ns = 0;
    m_frac = 0;
    m_lin = 0;
    m_slew = 0;
    m_tick = 0;
    m_tick_count = 0;
    m_tick_pulse = 1'b0;
    m_pps = 1'b0;
    pps_count = 0;
    ctl_prev = ctl;
    tick_div_prev = tick_div;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(negedge clk);
    model_on = 1'b1;

    // Nominal rate: 12.5 ns per cycle
    $display("tb_timebase: nominal rate");
    idle(1000);
    @(negedge clk);
    check(now.lin == (64'(cycles) * 25) / 2, $sformatf(
          "linear time %0d after %0d cycles", now.lin, cycles));

    // Fractional increments accumulate exactly
    $display("tb_timebase: fractional rate");
    set_incr(40'h0C_1234_5678);
    idle(3000);
    set_incr(40'h0C_FFFF_FFFF);
    idle(2000);
    set_incr(40'h0B_0000_0001);
    idle(2000);
    set_incr(Incr12p5);

    // Tick every cycle, then every 5 and every 80 cycles
    $display("tb_timebase: ticks");
    @(posedge clk);
    #1;
    tick_div = 16'd1;
    idle(50);
    #1;
    tick_div = 16'd5;
    idle(100);
    #1;
    tick_div = 16'd80;
    idle(500);

    // Lower the divider from 80 to 3 while the count is well above 2
    $display("tb_timebase: tick divider lowered below the count");
    @(negedge clk);
    while (!now.tick_pulse) @(negedge clk);
    idle(40);
    #1;
    tick_div = 16'd3;
    begin
      int unsigned tick_start;
      @(negedge clk);
      tick_start = now.tick;
      idle(300);
      @(negedge clk);
      check(16'(now.tick - 16'(tick_start)) inside {[16'd99 : 16'd101]}, $sformatf(
            "%0d ticks in 300 cycles after the divider fell to 3", 16'(now.tick - 16'(tick_start))
            ));
    end
    @(posedge clk);
    #1;
    tick_div = 16'd80;
    idle(200);

    // Seconds roll over, with a pulse on each
    $display("tb_timebase: second roll-over");
    pulse_load(41, 999_990_000);
    finish_step(3);
    idle(2000);
    check(now.ptp.sec >= 48'd42, "seconds rolled over");
    check(pps_count >= 2, "pps pulsed at the load and the roll-over");

    // Steps of both signs, below and above one second
    $display("tb_timebase: steps");
    pulse_step(64'sd1000);
    finish_step(10);
    idle(20);
    pulse_step(-64'sd5555);
    finish_step(0);
    idle(20);
    pulse_step(64'sd3_700_000_123);
    finish_step(90);
    idle(20);
    pulse_step(-64'sd2_500_000_001);
    finish_step(7);
    idle(20);
    pulse_step(-64'sd999_999_950);
    finish_step(1);
    idle(20);
    pulse_step(64'sd999_999_990);
    finish_step(2);
    idle(20);

    // Ready held low keeps the step pending
    $display("tb_timebase: ready held low");
    pulse_step(64'sd77);
    idle(150);
    @(negedge clk);
    check(step.pending, "step still pending without ready");
    finish_step(0);

    // Load a large time
    $display("tb_timebase: load");
    pulse_load(64'h0000_1234_5678_9abc, 123_456_789);
    finish_step(5);
    idle(30);

    // Load times of 2^63 ns and more, up to the last second, and back
    $display("tb_timebase: loads beyond the 64-bit linear count");
    pulse_load(64'd1 << 40, 0);
    finish_step(2);
    idle(30);
    @(negedge clk);
    check(now.ptp.sec == 48'h100_0000_0000, $sformatf(
          "seconds %0d after a load of 2^40 s", now.ptp.sec));
    pulse_load(64'd18_446_744_073, 999_990_000);
    finish_step(0);
    idle(2000);
    @(negedge clk);
    check(now.ptp.sec == 48'd18_446_744_074, $sformatf(
          "seconds %0d after a load of 18,446,744,073 s 999,990,000 ns", now.ptp.sec));
    pulse_load(64'h0000_ffff_ffff_ffff, 999_000_000);
    finish_step(1);
    idle(2000);
    @(negedge clk);
    check(now.ptp.sec == 48'hffff_ffff_ffff && now.ptp.ns > 30'd999_000_000, $sformatf(
          "time %0d.%09d in the last second", now.ptp.sec, now.ptp.ns));
    pulse_load(64'h0000_ffff_ffff_fffe, 3);
    finish_step(0);
    pulse_step(-64'sd2_000_000_123);
    finish_step(0);
    pulse_load(6, 999_999_999);
    finish_step(0);
    idle(30);

    // Carry out of the last second: the seconds wrap to 0 and the linear
    // time follows them. Then steps and loads across the wrap both ways.
    $display("tb_timebase: seconds wrap from 2^48 - 1 s to 0 s");
    pulse_load(64'h0000_ffff_ffff_ffff, 999_990_000);
    finish_step(0);
    idle(4);
    pps_count = 0;
    idle(800);
    @(negedge clk);
    check(now.ptp.sec == 48'd0 && now.ptp.ns < 30'd10_000 && pps_count == 1, $sformatf(
          "time %0d.%09d and %0d pps 10 us after a load of 2^48 - 1 s 999,990,000 ns",
          now.ptp.sec, now.ptp.ns, pps_count));
    check(now.lin == 64'(now.ptp.ns), $sformatf("linear time %0d after the wrap", now.lin));
    pulse_step(-64'sd1_000_000_000);
    finish_step(0);
    idle(10);
    @(negedge clk);
    check(now.ptp.sec == 48'hffff_ffff_ffff, $sformatf("seconds %0d after a step back across the wrap",
                                                       now.ptp.sec));
    pulse_step(64'sd2_000_003_000);
    finish_step(1);
    idle(10);
    @(negedge clk);
    check(now.ptp.sec == 48'd1, $sformatf("seconds %0d after a step on across the wrap", now.ptp.sec));
    pulse_load(64'h0000_ffff_ffff_fffe, 999_999_000);
    finish_step(0);
    pulse_load(2, 0);
    finish_step(0);
    pulse_load(64'h0000_ffff_ffff_ffff, 999_999_990);
    // The wrap falls between the request and the apply
    finish_step(3);
    pulse_load(5, 17);
    finish_step(2);
    idle(30);

    // Slew both ways, with a rate change and a replacement on the way
    $display("tb_timebase: slew");
    slew(100);
    idle(12000);
    set_incr(40'h0C_7000_0000);
    idle(14000);
    set_incr(Incr12p5);
    @(negedge clk);
    check(slew_left == 32'd0, "slew of 100 ns done after 25,600 cycles");
    slew(-37);
    idle(5000);
    slew(20);
    idle(200);
    pulse_step(64'sd12345);
    finish_step(3);
    idle(6000);

    // Roll over near the end of a second with a step across it
    $display("tb_timebase: step across a second");
    pulse_load(7, 999_999_500);
    finish_step(0);
    pulse_step(64'sd600);
    finish_step(0);
    idle(200);

    // Apply a step just before a second ends, so the nanoseconds carry twice
    $display("tb_timebase: step with a double carry");
    for (int n = 0; n < 8; n++) begin
      pulse_load(9 + n, 999_990_000 + 3 * n);
      finish_step(0);
      pulse_step(64'sd1_999_999_999);
      do
      @(negedge clk);
      while (!(step.pending && now.ptp.ns >= 30'd999_999_962 && now.ptp.ns < 30'd999_999_975));
      finish_step(0);
      idle(2);
    end
    check(double_carries > 0, $sformatf("%0d steps carried two seconds", double_carries));

    // Reset in mid-step, then a step request in the first cycle after it
    $display("tb_timebase: reset in mid-step");
    pulse_step(64'sd5000);
    idle(10);
    @(posedge clk);
    #1;
    model_on = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    m_sec = 0;
    m_ns = 0;
    m_frac = 0;
    m_lin = 0;
    m_slew = 0;
    m_tick = 0;
    m_tick_count = 0;
    m_tick_pulse = 1'b0;
    m_pps = 1'b0;
    ctl_prev = ctl;
    tick_div_prev = tick_div;
    tick_started = 1'b0;
    step_expected = 1'b0;
    #1;
    rst_n = 1'b1;
    @(negedge clk);
    check(now.lin == 64'd0 && !step.pending && !step.apply, "time and step cleared by the reset");
    model_on = 1'b1;
    ctl.step_req = 1'b1;
    ctl.step_ns = 64'sd2_000_000_007;
    step_expected = 1'b1;
    saw_pending = 1'b0;
    step_delta = 64'sd2_000_000_007;
    split_sec = 48'd2;
    split_ns = 7;
    @(posedge clk);
    #1;
    ctl.step_req = 1'b0;
    finish_step(4);
    idle(100);
    check(now.ptp.sec == 48'd2, "step right after the reset applied");

    $display("tb_timebase: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_timebase: failed");
    $finish;
  end

endmodule
