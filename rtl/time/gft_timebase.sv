// PTP time base

module gft_timebase
  import gft_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    // The time base has no build-dependent size; CFG keeps the common form
    parameter gft_cfg_t CFG = GftCfgBuild,
    /* verilator lint_on UNUSEDPARAM */
    parameter type tb_ctl_t = gft_tb_ctl_t,
    parameter type now_t = gft_now_t,
    parameter type step_t = gft_step_t,
    // Increment of TB_INCR_NS and TB_INCR_FRAC after reset
    parameter logic [39:0] StartIncr = 40'h0C_8000_0000
) (
    input  logic           clk,
    input  logic           rst_n,
    input  tb_ctl_t        ctl,
    input  logic    [15:0] tick_div,
    input  logic           step_ready,
    output now_t           now,
    output step_t          step,
    output logic    [31:0] slew_left,
    output logic           pps
);

  localparam logic [31:0] NsPerSecond = 32'd1_000_000_000;
  localparam logic signed [32:0] NsPerSecondS = 33'sd1_000_000_000;
  localparam logic signed [32:0] TwoSecondsS = 33'sd2_000_000_000;
  // 2^48 s in ns modulo 2^64. The linear time drops by this when the seconds
  // wrap to 0, so that it stays seconds times 10^9 plus ns. It is a multiple
  // of 2^57, so the low 57 bits of the linear time run on across the wrap.
  localparam logic [63:0] WrapNs = 64'hCA00_0000_0000_0000;
  // One slew share is 1/256 ns, bit 24 of the 32-bit fraction
  localparam logic [40:0] SlewShare = 41'h0_0100_0000;
  // The load time and the step's difference and magnitude are worked out
  // 16 bits per cycle, so that no carry crosses more than one chunk
  localparam int unsigned ChunkW = 16;
  localparam int unsigned Chunks = 64 / ChunkW;
  localparam int unsigned ColumnW = ChunkW + 4;

  typedef enum logic [2:0] {
    StIdle,
    StLoadSum,
    StLoadDelta,
    StStart,
    StDivide,
    StWait,
    StApply
  } step_state_e;

  step_state_e state;
  logic [47:0] sec;
  logic [29:0] ns;
  logic [31:0] frac;
  gft_lin_ns_t lin;
  logic [TickW-1:0] tick;
  logic tick_pulse;
  logic [15:0] tick_count;
  logic [39:0] slew_mag;
  logic slew_neg;
  logic [63:0] delta;
  logic [63:0] delta_back;
  logic [63:0] delta_plus;
  logic [63:0] delta_minus;
  logic [63:0] load_sec;
  logic [63:0] load_ns;
  logic [63:0] load_from;
  logic loading;
  logic [2:0] chunk;
  logic [1:0] chunk_next;
  logic [3*ChunkW-1:0] conv_window;
  logic [ColumnW-ChunkW-1:0] conv_carry;
  logic [ColumnW-1:0] conv_column;
  logic [ChunkW:0] delta_sum;
  logic [ChunkW:0] back_sum;
  logic [ChunkW:0] load_sec_sum;
  logic delta_borrow;
  logic back_borrow;
  logic load_borrow;
  // Seconds of the step, signed, wide enough for a load of any seconds
  logic [49:0] sec_step_q;
  logic signed [32:0] ns_step_q;
  logic sec_step_zero;
  logic sec_step_one;
  logic sec_step_minus_one;
  logic sec_step_minus_two;
  logic sec_moves;

  logic div_start;
  logic [63:0] div_dividend;
  logic div_busy;
  logic div_done;
  /* verilator lint_off UNUSEDSIGNAL */
  // A 64-bit step holds fewer than 2^35 seconds
  logic [63:0] div_quotient;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] div_remainder;

  logic pps_lead;
  gft_lin_ns_t lin_seen;
  gft_ptp_time_t ptp_seen;

  logic [40:0] incr_now;
  logic [41:0] frac_sum;
  logic signed [9:0] advance;
  logic apply;
  logic delta_neg;
  logic signed [32:0] step_ns_part;
  logic signed [32:0] ns_sum;
  logic signed [2:0] sec_carry;
  logic [29:0] ns_next;
  logic [49:0] sec_step;
  logic [49:0] sec_sum;
  logic [47:0] sec_next;
  logic sec_wrap_up;
  logic sec_wrap_down;
  gft_lin_ns_t lin_moved;
  gft_lin_ns_t lin_next;
  logic tick_move;
  logic [31:0] slew_round;

  // Add the rate increment, with one slew share on top while a slew lasts
  always_comb begin
    incr_now = {1'b0, ctl.incr};
    if (slew_mag != '0) begin
      incr_now = slew_neg ? incr_now - SlewShare : incr_now + SlewShare;
    end
    frac_sum = {10'd0, frac} + {incr_now[40], incr_now};
    advance  = signed'(frac_sum[41:32]);
  end

  // Split the step into seconds and nanoseconds
  assign apply = (state == StApply);
  assign delta_neg = delta[63];
  always_comb begin
    step_ns_part = '0;
    if (apply) begin
      step_ns_part = ns_step_q;
    end
  end

  // Carry the nanoseconds into the seconds
  always_comb begin
    ns_sum = signed'({3'd0, ns}) + 33'(advance) + step_ns_part;
    if (ns_sum < 0) begin
      ns_next   = 30'(ns_sum + NsPerSecondS);
      sec_carry = -3'sd1;
    end else if (ns_sum >= TwoSecondsS) begin
      ns_next   = 30'(ns_sum - TwoSecondsS);
      sec_carry = 3'sd2;
    end else if (ns_sum >= NsPerSecondS) begin
      ns_next   = 30'(ns_sum - NsPerSecondS);
      sec_carry = 3'sd1;
    end else begin
      ns_next   = 30'(ns_sum);
      sec_carry = 3'sd0;
    end
    sec_step = '0;
    if (apply) begin
      sec_step = sec_step_q;
    end
    sec_sum = {2'b00, sec} + {{47{sec_carry[2]}}, sec_carry} + sec_step;
    sec_next = sec_sum[47:0];
    lin_moved = lin + 64'(advance) + (apply ? delta : 64'd0);
  end

  // Wrap the seconds modulo 2^48 and the linear time with them
  assign sec_wrap_up = (sec_sum[49:48] == 2'b01);
  assign sec_wrap_down = sec_sum[49];
  always_comb begin
    lin_next = lin_moved;
    if (sec_wrap_up) begin
      lin_next = lin_moved - WrapNs;
    end else if (sec_wrap_down) begin
      lin_next = lin_moved + WrapNs;
    end
  end

  // Tell from the carry alone whether the seconds move, as the sum is late
  always_comb begin
    if (!apply) begin
      sec_moves = (sec_carry != 3'sd0);
    end else begin
      case (sec_carry)
        -3'sd1:  sec_moves = !sec_step_one;
        3'sd1:   sec_moves = !sec_step_minus_one;
        3'sd2:   sec_moves = !sec_step_minus_two;
        default: sec_moves = !sec_step_zero;
      endcase
    end
  end

  // Advance the time one cycle ahead of the units
  // Every unit takes the time through a register at its input, so the state
  // here holds the time of the next cycle. It leaves reset at the time of
  // the first cycle, one start increment on from 0, and pps is registered
  // once more to stay in line with the time that the units see.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec      <= '0;
      ns       <= 30'(StartIncr[39:32]);
      frac     <= StartIncr[31:0];
      lin      <= 64'(StartIncr[39:32]);
      pps_lead <= 1'b0;
      pps      <= 1'b0;
      lin_seen <= '0;
      ptp_seen <= '0;
    end else begin
      sec      <= sec_next;
      ns       <= ns_next;
      frac     <= frac_sum[31:0];
      lin      <= lin_next;
      pps_lead <= sec_moves;
      pps      <= pps_lead;
      lin_seen <= lin;
      ptp_seen <= '{sec: sec, ns: ns};
    end
  end

  // Count ticks
  // Compare with >= so that a divider lowered below the count ticks at once
  assign tick_move = (tick_div <= 16'd1) || (tick_count >= tick_div - 16'd1);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick <= '0;
      tick_count <= '0;
      tick_pulse <= 1'b0;
    end else begin
      tick_pulse <= tick_move;
      if (tick_move) begin
        tick <= tick + 1'b1;
        tick_count <= '0;
      end else begin
        tick_count <= tick_count + 16'd1;
      end
    end
  end

  // Count down the slew in shares
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_mag <= '0;
      slew_neg <= 1'b0;
    end else if (ctl.slew_req) begin
      slew_neg <= ctl.slew_ns[31];
      slew_mag <= {(ctl.slew_ns[31] ? (~ctl.slew_ns + 32'd1) : ctl.slew_ns), 8'd0};
    end else if (slew_mag != '0) begin
      slew_mag <= slew_mag - 40'd1;
    end
  end

  // Report what is left of the slew, rounded away from zero, a cycle late
  // like the time
  assign slew_round = 32'(({1'b0, slew_mag} + 41'd255) >> 8);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_left <= '0;
    end else begin
      slew_left <= slew_neg ? (~slew_round + 32'd1) : slew_round;
    end
  end

  // Split the step on the divider
  assign div_start = (state == StStart);
  assign div_dividend = delta[63] ? delta_back : delta;

  gft_seq_divider #(
      .DividendW(64),
      .DivisorW (32)
  ) u_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (div_start),
      .dividend (div_dividend),
      .divisor  (NsPerSecond),
      .busy     (div_busy),
      .done     (div_done),
      .quotient (div_quotient),
      .remainder(div_remainder)
  );

  // Sum one column of the load seconds times 10^9 plus nanoseconds; the
  // window holds the seconds from 32 bits below the chunk
  assign chunk_next = 2'(chunk + 3'd1);
  always_comb begin
    conv_column = ColumnW'(conv_carry) + ColumnW'(load_ns[ChunkW*chunk[1:0]+:ChunkW]);
    for (int bit_index = 0; bit_index < 30; bit_index++) begin
      if (NsPerSecond[bit_index]) begin
        conv_column = conv_column + ColumnW'(conv_window[2*ChunkW-bit_index+:ChunkW]);
      end
    end
  end

  // Take the difference both ways, one chunk per cycle
  assign delta_sum = {1'b0, delta_plus[ChunkW*chunk[1:0]+:ChunkW]} -
      {1'b0, delta_minus[ChunkW*chunk[1:0]+:ChunkW]} - (ChunkW + 1)'(delta_borrow);
  assign back_sum = {1'b0, delta_minus[ChunkW*chunk[1:0]+:ChunkW]} -
      {1'b0, delta_plus[ChunkW*chunk[1:0]+:ChunkW]} - (ChunkW + 1)'(back_borrow);

  // Take the seconds of a load from those seen at the request in the same
  // way, because the linear difference wraps at 2^64 ns
  assign load_sec_sum = {1'b0, load_sec[ChunkW*chunk[1:0]+:ChunkW]} -
      {1'b0, load_from[ChunkW*chunk[1:0]+:ChunkW]} - (ChunkW + 1)'(load_borrow);

  // Run a step or a load in two phases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= StIdle;
      delta <= '0;
      delta_back <= '0;
      delta_plus <= '0;
      delta_minus <= '0;
      load_sec <= '0;
      load_ns <= '0;
      load_from <= '0;
      loading <= 1'b0;
      chunk <= '0;
      conv_window <= '0;
      conv_carry <= '0;
      delta_borrow <= 1'b0;
      back_borrow <= 1'b0;
      load_borrow <= 1'b0;
      sec_step_q <= '0;
      ns_step_q <= '0;
      sec_step_zero <= 1'b1;
      sec_step_one <= 1'b0;
      sec_step_minus_one <= 1'b0;
      sec_step_minus_two <= 1'b0;
    end else begin
      case (state)
        StIdle: begin
          chunk <= '0;
          delta_borrow <= 1'b0;
          back_borrow <= 1'b0;
          load_borrow <= 1'b0;
          conv_carry <= '0;
          if (ctl.step_req) begin
            delta_plus <= ctl.step_ns;
            delta_minus <= '0;
            loading <= 1'b0;
            state <= StLoadDelta;
          end else if (ctl.load_req) begin
            load_sec <= 64'(ctl.load_time.sec);
            load_ns <= 64'(ctl.load_time.ns);
            conv_window <= {ctl.load_time.sec[ChunkW-1:0], (2 * ChunkW)'(0)};
            delta_minus <= lin_seen;
            load_from <= 64'(ptp_seen.sec);
            ns_step_q <= signed'({3'd0, ctl.load_time.ns}) - signed'({3'd0, ptp_seen.ns});
            loading <= 1'b1;
            state <= StLoadSum;
          end
        end
        StLoadSum: begin
          delta_plus[ChunkW*chunk[1:0]+:ChunkW] <= conv_column[ChunkW-1:0];
          conv_carry <= conv_column[ColumnW-1:ChunkW];
          conv_window <= {load_sec[ChunkW*chunk_next+:ChunkW], conv_window[3*ChunkW-1:ChunkW]};
          chunk <= chunk + 3'd1;
          if (chunk == 3'(Chunks - 1)) begin
            chunk <= '0;
            state <= StLoadDelta;
          end
        end
        StLoadDelta: begin
          delta[ChunkW*chunk[1:0]+:ChunkW] <= delta_sum[ChunkW-1:0];
          delta_back[ChunkW*chunk[1:0]+:ChunkW] <= back_sum[ChunkW-1:0];
          delta_borrow <= delta_sum[ChunkW];
          back_borrow <= back_sum[ChunkW];
          chunk <= chunk + 3'd1;
          if (loading) begin
            load_sec[ChunkW*chunk[1:0]+:ChunkW] <= load_sec_sum[ChunkW-1:0];
            load_borrow <= load_sec_sum[ChunkW];
          end
          // Skip the divider on a load, whose seconds are known by now. The
          // seconds difference keeps its sign, from the 64-bit subtraction.
          if (chunk == 3'(Chunks - 1)) begin
            state <= loading ? StWait : StStart;
            if (loading) sec_step_q <= {load_sec_sum[1:0], load_sec[47:0]};
          end
        end
        StStart: begin
          state <= StDivide;
        end
        StDivide: begin
          if (div_done) begin
            state <= StWait;
          end
        end
        StWait: begin
          if (step_ready) state <= StApply;
        end
        default: begin
          state <= StIdle;
        end
      endcase

      // Sign the split step once the divider is done
      if (div_done) begin
        sec_step_q <= delta_neg ? (~div_quotient[49:0] + 50'd1) : div_quotient[49:0];
        ns_step_q  <= delta_neg ? -signed'({1'b0, div_remainder}) : signed'({1'b0, div_remainder});
      end

      // Classify the seconds a cycle later, which is still before StApply
      sec_step_zero <= (sec_step_q[47:0] == 48'd0);
      sec_step_one <= (sec_step_q[47:0] == 48'd1);
      sec_step_minus_one <= (sec_step_q[47:0] == '1);
      sec_step_minus_two <= (sec_step_q[47:0] == ~48'd1);
    end
  end

  assign now.ptp.sec = sec;
  assign now.ptp.ns = ns;
  assign now.lin = lin;
  assign now.tick = tick;
  assign now.tick_pulse = tick_pulse;
  assign step.pending = (state == StStart) || (state == StDivide) || (state == StWait);
  assign step.apply = apply;
  assign step.delta_ns = delta;
  assign step.split = (state == StWait) || apply;
  assign step.split_sec = sec_step_q[47:0];
  assign step.split_ns = 31'(ns_step_q);

`ifndef SYNTHESIS
  ns_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) ns < 30'(NsPerSecond))
  else $error("gft_timebase: nanoseconds %0d out of range", ns);

  linear_matches_ptp :
  assert property (@(posedge clk) disable iff (!rst_n) lin == 64'(sec) * 64'(NsPerSecond) + 64'(ns))
  else $error("gft_timebase: linear time %0d disagrees with PTP time", lin);

  apply_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apply |-> $past(step_ready))
  else $error("gft_timebase: step applied before every engine was ready");

  // The state leaves reset one start increment ahead
  start_increment :
  assert property (@(posedge clk) $rose(rst_n) |-> ctl.incr == StartIncr)
  else $error("gft_timebase: increment %h after reset, the start assumes %h", ctl.incr, StartIncr);

  apply_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) apply |=> !apply);

  divider_idle_at_request :
  assert property (@(posedge clk) disable iff (!rst_n) div_start |-> !div_busy);
`endif

endmodule
