// List commit resolution

module gft_gcl_commit
  import gft_pkg::*;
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
    // Only the linear time and the step phases are read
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
  localparam gft_lin_ns_t SetupNs = 64'd256;
  // A passed base moves to a cycle boundary at least this far past the
  // resolution, which covers the divider
  localparam gft_lin_ns_t PassedLeadNs = 64'd2000;
  localparam gft_lin_ns_t NsPerSecond = 64'd1_000_000_000;
  localparam int unsigned EngineW = (NumEngines > 1) ? $clog2(NumEngines) : 1;
  // The base is converted 16 bits of the result per cycle, each a column sum
  // of the shifted seconds, so that no carry crosses more than one chunk
  localparam int unsigned ChunkW = 16;
  localparam int unsigned Chunks = 64 / ChunkW;
  localparam int unsigned ColumnW = ChunkW + 4;

  typedef enum logic [2:0] {
    CmIdle,
    CmConvert,
    CmCheck,
    CmStart,
    CmDivide,
    CmRecheck
  } commit_state_e;

  commit_state_e state;
  commit_t req_q;
  logic [EngineW-1:0] engine_q;
  gft_lin_ns_t base_lin;
  logic [2:0] conv_chunk;
  logic [3*ChunkW-1:0] conv_window;
  logic [ColumnW-ChunkW-1:0] conv_carry;
  logic [ColumnW-1:0] conv_column;
  logic [1:0] conv_next;
  logic [63:0] base_sec;
  logic [63:0] base_ns;
  logic [63:0] dividend;
  gft_lin_ns_t reference;
  gft_lin_ns_t change;
  gft_lin_ns_t setup_point;
  swap_t swap_q;
  logic stepping;

  logic div_start;
  logic div_busy;
  logic div_done;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the remainder places the change time
  logic [63:0] div_quotient;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] div_remainder;

  assign req_ready = (state == CmIdle);
  assign setup_point = now.lin + SetupNs;
  assign stepping = step.pending || step.apply;
  assign div_start = (state == CmStart) && !step.apply;

  gft_seq_divider #(
      .DividendW(64),
      .DivisorW (32)
  ) u_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (div_start),
      .dividend (dividend),
      .divisor  (req_q.cycle_ns),
      .busy     (div_busy),
      .done     (div_done),
      .quotient (div_quotient),
      .remainder(div_remainder)
  );

  // Sum one column of seconds times 10^9 plus nanoseconds; the window holds
  // the seconds from 32 bits below the chunk
  assign base_sec  = 64'(req_q.base.sec);
  assign conv_next = 2'(conv_chunk + 3'd1);
  assign base_ns   = 64'(req_q.base.ns);
  always_comb begin
    conv_column = ColumnW'(conv_carry) + ColumnW'(base_ns[ChunkW*conv_chunk[1:0]+:ChunkW]);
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
      base_lin <= '0;
      conv_chunk <= '0;
      conv_window <= '0;
      conv_carry <= '0;
      dividend <= '0;
      reference <= '0;
      change <= '0;
      swap_q <= '0;
      swap_valid <= '0;
    end else begin
      swap_valid <= '0;
      case (state)
        CmIdle: begin
          if (req_valid) begin
            req_q <= req;
            engine_q <= EngineW'(req_engine);
            conv_chunk <= '0;
            conv_window <= {req.base.sec[ChunkW-1:0], (2 * ChunkW)'(0)};
            conv_carry <= '0;
            state <= CmConvert;
          end
        end
        CmConvert: begin
          base_lin[ChunkW*conv_chunk[1:0]+:ChunkW] <= conv_column[ChunkW-1:0];
          conv_carry <= conv_column[ColumnW-1:ChunkW];
          conv_window <= {base_sec[ChunkW*conv_next+:ChunkW], conv_window[3*ChunkW-1:ChunkW]};
          conv_chunk <= conv_chunk + 3'd1;
          if (conv_chunk == 3'(Chunks - 1)) begin
            state <= CmCheck;
          end
        end
        CmCheck: begin
          // Resolve only on a settled timeline
          if (!stepping) begin
            if (signed'(base_lin - setup_point) >= 0) begin
              swap_q.change <= base_lin;
              swap_q.cycle_ns <= req_q.cycle_ns;
              swap_q.ext_ns <= req_q.ext_ns;
              swap_q.len <= req_q.len;
              swap_valid[engine_q] <= 1'b1;
              state <= CmIdle;
            end else begin
              reference <= setup_point + PassedLeadNs;
              dividend <= setup_point + PassedLeadNs - base_lin;
              state <= CmStart;
            end
          end
        end
        CmStart: begin
          state <= step.apply ? CmCheck : CmDivide;
        end
        CmDivide: begin
          if (step.apply) begin
            state <= CmCheck;
          end else if (div_done) begin
            change <= reference + ((div_remainder == '0) ? 64'd0 :
                64'(req_q.cycle_ns - div_remainder));
            state <= CmRecheck;
          end
        end
        CmRecheck: begin
          if (stepping) begin
            state <= CmCheck;
          end else if (signed'(change - setup_point) >= 0) begin
            swap_q.change <= change;
            swap_q.cycle_ns <= req_q.cycle_ns;
            swap_q.ext_ns <= req_q.ext_ns;
            swap_q.len <= req_q.len;
            swap_valid[engine_q] <= 1'b1;
            state <= CmIdle;
          end else begin
            change <= change + 64'(req_q.cycle_ns);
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
  assert property (@(posedge clk) disable iff (!rst_n) div_start |-> !div_busy);

  one_swap_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(swap_valid));

  change_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      (swap_valid != '0) |-> (signed'(swap_q.change - now.lin) > 0))
  else $error("gft_gcl_commit: change time already passed at hand-off");
`endif

endmodule
