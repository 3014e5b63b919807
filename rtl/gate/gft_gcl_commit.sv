// List commit resolution

module gft_gcl_commit
  import gft_pkg::*;
  import gft_gcl_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter int unsigned NumEngines = CFG.num_ports + 1,
    parameter type now_t = gft_now_t,
    parameter type step_t = gft_step_t,
    parameter type commit_t = gft_commit_t,
    parameter type swap_t = gft_swap_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the time and the step phases are read
    input  now_t                     now,
    input  step_t                    step,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     req_valid,
    output logic                     req_ready,
    input  logic    [     PortW-1:0] req_engine,
    input  commit_t                  req,
    output logic    [NumEngines-1:0] swap_valid,
    output swap_t                    swap      [NumEngines]
);

  // A base counts as ahead when it leaves the engine this long to fetch
  // entry 0 and set up its walker
  localparam logic [31:0] SetupNs = 32'd256;
  // A passed base moves to a cycle boundary at least this far past the
  // resolution, which covers the 64-bit divider
  localparam logic [31:0] PassedLeadNs = 32'd2000;
  // A base 2^34 s or more behind goes to the 80-bit divider, which takes
  // 400 ns longer, so its lead grows by that much, as if the commit were
  // resolved later. That still lies within 1 us of the register access.
  localparam logic [31:0] FarLeadNs = 32'd400;
  localparam logic [31:0] NsPerSecond = 32'd1_000_000_000;
  localparam int unsigned EngineW = (NumEngines > 1) ? $clog2(NumEngines) : 1;
  // The distance of a passed base is seconds times 10^9 plus ns, under 2^77
  // ns, and the low 32 bits of a base ahead are its linear time. Both are
  // summed 16 bits per cycle, each a column of the shifted seconds, so that
  // no carry crosses more than one chunk.
  localparam int unsigned ChunkW = 16;
  localparam int unsigned DistW = 80;
  localparam int unsigned NearW = 64;
  localparam int unsigned Chunks = DistW / ChunkW;
  localparam int unsigned NarrowChunks = 32 / ChunkW;
  localparam int unsigned ColumnW = ChunkW + 4;

  typedef enum logic [2:0] {
    CmIdle,
    CmCheck,
    CmJudge,
    CmConvert,
    CmStart,
    CmDivide,
    CmCarry,
    CmRecheck
  } commit_state_e;

  commit_state_e state;
  commit_t req_q;
  logic [EngineW-1:0] engine_q;
  gft_ptp_time_t ref_time;
  logic [30:0] ref_ns_sum;
  gft_gcl_ns_t ref_lin;
  logic passed;
  logic [2:0] conv_chunk;
  logic [3*ChunkW-1:0] conv_window;
  logic [ColumnW-ChunkW-1:0] conv_carry;
  logic [ColumnW-1:0] conv_column;
  logic [47:0] conv_sec_rest;
  logic [31:0] conv_ns_rest;
  logic [DistW-1:0] distance;
  logic [47:0] passed_sec;
  logic signed [31:0] passed_ns;
  logic [47:0] change_sec;
  logic [32:0] change_ns;
  gft_gcl_ns_t change_lin;
  logic [31:0] round_up;
  swap_t swap_q;
  logic stepping;

  logic far;
  logic far_q;
  logic div_start;
  logic near_busy;
  logic near_done;
  logic far_busy;
  logic far_done;
  logic div_done;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the remainder places the change time
  logic [NearW-1:0] near_quotient;
  logic [DistW-1:0] far_quotient;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] near_remainder;
  logic [31:0] far_remainder;
  logic [31:0] div_remainder;

  assign req_ready = (state == CmIdle);
  assign stepping = step.pending || step.apply;
  assign div_start = (state == CmStart) && !step.apply;

  // Divide the distance of a far base on a wider and slower divider
  assign div_done = far_q ? far_done : near_done;
  assign div_remainder = far_q ? far_remainder : near_remainder;

  gft_seq_divider #(
      .DividendW(NearW),
      .DivisorW (32)
  ) u_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (div_start && !far_q),
      .dividend (distance[NearW-1:0]),
      .divisor  (req_q.cycle_ns),
      .busy     (near_busy),
      .done     (near_done),
      .quotient (near_quotient),
      .remainder(near_remainder)
  );

  gft_seq_divider #(
      .DividendW(DistW),
      .DivisorW (32)
  ) u_divider_far (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (div_start && far_q),
      .dividend (distance),
      .divisor  (req_q.cycle_ns),
      .busy     (far_busy),
      .done     (far_done),
      .quotient (far_quotient),
      .remainder(far_remainder)
  );

  // Take the reference time, the time plus the setup, as a PTP time
  assign ref_ns_sum = {1'b0, now.ptp.ns} + 31'(SetupNs);

  // Measure a passed base back from the reference, with the lead added
  assign passed_sec = ref_time.sec - req_q.base.sec;
  assign far = (passed_sec[47:34] != '0);
  assign passed_ns = signed'({2'b00, ref_time.ns}) - signed'({2'b00, req_q.base.ns}) +
      signed'(PassedLeadNs) + (far ? signed'(FarLeadNs) : 32'sd0);
  assign round_up = (div_remainder == '0) ? 32'd0 : req_q.cycle_ns - div_remainder;

  // Sum one column of seconds times 10^9 plus nanoseconds; the window holds
  // the seconds from 32 bits below the chunk
  always_comb begin
    conv_column = ColumnW'(conv_carry) + ColumnW'(conv_ns_rest[ChunkW-1:0]);
    for (int bit_index = 0; bit_index < 30; bit_index++) begin
      if (NsPerSecond[bit_index]) begin
        conv_column = conv_column + ColumnW'(conv_window[2*ChunkW-bit_index+:ChunkW]);
      end
    end
  end

  // Resolve one commit at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= CmIdle;
      req_q <= '0;
      engine_q <= '0;
      ref_time <= '0;
      ref_lin <= '0;
      passed <= 1'b0;
      far_q <= 1'b0;
      conv_chunk <= '0;
      conv_window <= '0;
      conv_carry <= '0;
      conv_sec_rest <= '0;
      conv_ns_rest <= '0;
      distance <= '0;
      change_sec <= '0;
      change_ns <= '0;
      change_lin <= '0;
      swap_q <= '0;
      swap_valid <= '0;
    end else begin
      swap_valid <= '0;
      case (state)
        CmIdle: begin
          if (req_valid) begin
            req_q <= req;
            engine_q <= EngineW'(req_engine);
            state <= CmCheck;
          end
        end
        // Resolve only on a settled timeline
        CmCheck: begin
          if (!stepping) begin
            ref_time.sec <= now.ptp.sec;
            ref_time.ns <= ref_ns_sum[29:0];
            if (ref_ns_sum >= 31'(NsPerSecond)) begin
              ref_time.sec <= now.ptp.sec + 48'd1;
              ref_time.ns <= 30'(ref_ns_sum - 31'(NsPerSecond));
            end
            ref_lin <= now.lin[31:0] + SetupNs;
            state <= CmJudge;
          end
        end
        // Judge the base on the 48-bit seconds, and convert either the base
        // or the distance of a passed base to ns
        CmJudge: begin
          conv_chunk <= '0;
          conv_carry <= '0;
          distance <= '0;
          if (stepping) begin
            state <= CmCheck;
          end else if (!gcl_ptp_before(req_q.base, ref_time)) begin
            passed <= 1'b0;
            conv_window <= {req_q.base.sec[ChunkW-1:0], (2 * ChunkW)'(0)};
            conv_sec_rest <= 48'(req_q.base.sec[47:ChunkW]);
            conv_ns_rest <= 32'(req_q.base.ns);
            state <= CmConvert;
          end else begin
            passed <= 1'b1;
            far_q <= far;
            conv_window <= {passed_sec[ChunkW-1:0], (2 * ChunkW)'(0)};
            conv_sec_rest <= 48'(passed_sec[47:ChunkW]);
            conv_ns_rest <= passed_ns;
            state <= CmConvert;
          end
        end
        CmConvert: begin
          distance <= {conv_column[ChunkW-1:0], distance[DistW-1:ChunkW]};
          conv_carry <= conv_column[ColumnW-1:ChunkW];
          conv_window <= {conv_sec_rest[ChunkW-1:0], conv_window[3*ChunkW-1:ChunkW]};
          conv_sec_rest <= 48'(conv_sec_rest[47:ChunkW]);
          conv_ns_rest <= {{ChunkW{conv_ns_rest[31]}}, conv_ns_rest[31:ChunkW]};
          conv_chunk <= conv_chunk + 3'd1;
          if (stepping) begin
            state <= CmCheck;
          end else if (!passed && (conv_chunk == 3'(NarrowChunks - 1))) begin
            // Hand a base ahead on as it stands
            swap_q.change <= req_q.base;
            swap_q.change_lin <= {conv_column[ChunkW-1:0], distance[DistW-1-:ChunkW]};
            swap_q.cycle_ns <= req_q.cycle_ns;
            swap_q.ext_ns <= req_q.ext_ns;
            swap_q.len <= req_q.len;
            swap_valid[engine_q] <= 1'b1;
            state <= CmIdle;
          end else if (conv_chunk == 3'(Chunks - 1)) begin
            state <= CmStart;
          end
        end
        CmStart: begin
          state <= step.apply ? CmCheck : CmDivide;
        end
        // Round the reference plus the lead up to the next cycle boundary
        CmDivide: begin
          if (step.apply) begin
            state <= CmCheck;
          end else if (div_done) begin
            change_sec <= ref_time.sec;
            change_ns <= 33'(ref_time.ns) + 33'(PassedLeadNs) + (far_q ? 33'(FarLeadNs) : 33'd0) +
                33'(round_up);
            change_lin <= ref_lin + PassedLeadNs + (far_q ? FarLeadNs : 32'd0) + round_up;
            state <= CmCarry;
          end
        end
        // Carry the ns of the change time into its seconds, a second a cycle
        CmCarry: begin
          if (step.apply) begin
            state <= CmCheck;
          end else if (change_ns >= 33'(NsPerSecond)) begin
            change_ns <= change_ns - 33'(NsPerSecond);
            change_sec <= change_sec + 48'd1;
          end else begin
            state <= CmRecheck;
          end
        end
        CmRecheck: begin
          if (stepping) begin
            state <= CmCheck;
          end else if (signed'(change_lin - now.lin[31:0] - SetupNs) >= 0) begin
            swap_q.change <= '{sec: change_sec, ns: change_ns[29:0]};
            swap_q.change_lin <= change_lin;
            swap_q.cycle_ns <= req_q.cycle_ns;
            swap_q.ext_ns <= req_q.ext_ns;
            swap_q.len <= req_q.len;
            swap_valid[engine_q] <= 1'b1;
            state <= CmIdle;
          end else begin
            change_ns <= change_ns + 33'(req_q.cycle_ns);
            change_lin <= change_lin + req_q.cycle_ns;
            state <= CmCarry;
          end
        end
        default: begin
          state <= CmIdle;
        end
      endcase
    end
  end

  for (genvar e = 0; e < NumEngines; e++) begin : g_swap
    assign swap[e] = swap_q;
  end

`ifndef SYNTHESIS
  engine_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req_valid && req_ready) |-> (32'(req_engine) < NumEngines))
  else $error("gft_gcl_commit: engine %0d out of range", req_engine);

  cycle_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req_valid && req_ready) |-> (req.cycle_ns != '0));

  // The registers refuse a commit whose extension is not below its cycle
  extension_below_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req_valid && req_ready) |-> (req.ext_ns < req.cycle_ns));

  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req_valid && !req_ready) |=> req_valid && $stable(
      req
  ) && $stable(
      req_engine
  ));

  divider_idle_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) div_start |-> !near_busy && !far_busy);

  one_swap_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(swap_valid));

  change_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      (swap_valid != '0) |-> gcl_ptp_before(now.ptp, swap_q.change))
  else $error("gft_gcl_commit: change time already passed at hand-off");

  change_ns_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (swap_valid != '0) |-> (swap_q.change.ns < 30'(NsPerSecond)));
`endif

endmodule
