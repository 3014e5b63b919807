// Gate engine and commit unit test

module tb_gate_engine;
  import gft_pkg::*;

  localparam gft_cfg_t CFG = GftCfgBuild;
  localparam int unsigned Depth = CFG.gcl_depth;
  localparam int unsigned NumEngines = 2;
  localparam longint unsigned NsPerSecond = 64'd1_000_000_000;
  // Resolution rule of the commit unit
  localparam longint unsigned SetupNs = 256;
  localparam longint unsigned PassedLeadNs = 2000;
  // A base 2^34 s or more behind is measured from a reference this much later
  localparam longint unsigned FarLeadNs = 400;
  // How far the model looks for the next close of a class
  localparam longint unsigned SearchNs = 250_000;
  localparam longint unsigned OpenEndedNs = 64'd1 << 30;
  localparam logic [39:0] Incr12p5 = 40'h0C_8000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (2000000) @(posedge clk);
    $fatal(1, "tb_gate_engine: watchdog expired");
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) $display("tb_gate_engine: FAIL %s at %0t", what, $time);
    end
  endtask

  // Time source, with the two-phase step of the time base. The PTP time
  // is the linear time plus an origin, modulo 2^48 s. The origin is a
  // multiple of 2^32 ns, like 2^48 s, so the low 32 bits of the linear time
  // stay those of the PTP time in ns.
  longint unsigned lin;
  longint unsigned frac;
  logic [39:0] incr;
  gft_now_t now;
  gft_step_t step;
  localparam logic [127:0] WrapNs = (128'd1 << 48) * NsPerSecond;
  logic [127:0] origin = '0;
  // Move of the origin at the next apply, for a load that moves the PTP
  // time further than the linear time
  logic [127:0] origin_move = '0;

  function automatic gft_ptp_time_t ptp_of(longint unsigned t);
    gft_ptp_time_t p;
    logic [127:0] at;
    at = (128'(t) + origin) % WrapNs;
    p.sec = 48'(at / NsPerSecond);
    p.ns  = 30'(at % NsPerSecond);
    return p;
  endfunction

  always_comb begin
    now.lin = lin;
    now.ptp = ptp_of(lin);
    now.tick = '0;
    now.tick_pulse = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      longint unsigned sum;
      sum = frac + longint'(incr[31:0]);
      frac <= sum & 64'hffff_ffff;
      lin  <= lin + longint'(incr[39:32]) + (sum >> 32) + (step.apply ? step.delta_ns : 64'd0);
      if (step.apply) origin <= (origin + origin_move) % WrapNs;
    end
  end

  // Engine 0 is a port engine with 8 gates, engine 1 drives 16 stream gates
  logic [NumEngines-1:0] step_ready;
  logic [NumEngines-1:0] wr_valid;
  logic [NumEngines-1:0] wr_ready;
  gft_gcl_write_t wr[NumEngines];
  logic [NumEngines-1:0] rd_valid;
  logic [GclIdxW-1:0] rd_idx[NumEngines];
  logic [NumEngines-1:0] rd_rsp_valid;
  gft_gcl_entry_t rd_entry[NumEngines];
  logic [NumEngines-1:0] swap_valid;
  gft_swap_t swap[NumEngines];
  gft_commit_status_t status[NumEngines];
  gft_gate_status_t gate[NumEngines];

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    gft_gate_engine #(
        .CFG     (CFG),
        .NumGates((e == 0) ? 8 : 16)
    ) u_engine (
        .clk             (clk),
        .rst_n           (rst_n),
        .now             (now),
        .step            (step),
        .step_ready      (step_ready[e]),
        .gcl_wr_valid    (wr_valid[e]),
        .gcl_wr_ready    (wr_ready[e]),
        .gcl_wr          (wr[e]),
        .gcl_rd_valid    (rd_valid[e]),
        .gcl_rd_idx      (rd_idx[e]),
        .gcl_rd_rsp_valid(rd_rsp_valid[e]),
        .gcl_rd_entry    (rd_entry[e]),
        .swap_valid      (swap_valid[e]),
        .swap            (swap[e]),
        .status          (status[e]),
        .gate            (gate[e])
    );
  end

  logic req_valid;
  logic req_ready;
  logic [PortW-1:0] req_engine;
  gft_commit_t req;

  gft_gcl_commit #(
      .CFG       (CFG),
      .NumEngines(NumEngines)
  ) u_commit (
      .clk       (clk),
      .rst_n     (rst_n),
      .now       (now),
      .step      (step),
      .req_valid (req_valid),
      .req_ready (req_ready),
      .req_engine(req_engine),
      .req       (req),
      .swap_valid(swap_valid),
      .swap      (swap)
  );

  // One list as the model holds it
  class GclList;
    longint unsigned cycle;
    int n;
    longint unsigned interval[];
    logic [15:0] gates[];
    gft_gate_op_e ops[];
    longint unsigned starts[];
    int effective;

    // Entries that start at or after the cycle end are skipped
    function void prepare();
      longint unsigned cum;
      starts = new[n];
      cum = 0;
      effective = n;
      for (int j = 0; j < n; j++) begin
        starts[j] = cum;
        cum += interval[j];
        if (cum >= cycle && j < n - 1) begin
          effective = j + 1;
          break;
        end
      end
    endfunction

    function int index_at(longint unsigned offset);
      int lo;
      int hi;
      lo = 0;
      hi = effective - 1;
      while (lo < hi) begin
        int mid;
        mid = (lo + hi + 1) / 2;
        if (starts[mid] <= offset) lo = mid;
        else hi = mid - 1;
      end
      return lo;
    endfunction

    function longint unsigned end_of(int j);
      return (j == effective - 1) ? cycle : starts[j+1];
    endfunction
  endclass

  // Schedule of one engine: the running list and the pending one
  class EngineModel;
    bit active;
    GclList cur;
    longint unsigned cur_start;
    bit pending;
    GclList next_list;
    longint unsigned change;
    bit stretch;
    longint unsigned stretch_from;

    function void periodic(GclList l, longint unsigned start, longint unsigned t,
                           output logic [15:0] g, output gft_gate_op_e op,
                           output longint unsigned from, output longint unsigned to);
      longint unsigned cycle_start;
      int j;
      // Count unsigned both ways, because the time can lie 2^63 ns or more
      // after the start
      if (t >= start) begin
        cycle_start = start + ((t - start) / l.cycle) * l.cycle;
      end else begin
        cycle_start = start - ((start - t + l.cycle - 1) / l.cycle) * l.cycle;
      end
      j = l.index_at(t - cycle_start);
      g = l.gates[j];
      op = l.ops[j];
      from = cycle_start + l.starts[j];
      to = cycle_start + l.end_of(j);
    endfunction

    function void state_at(longint unsigned t, output logic [15:0] g, output gft_gate_op_e op,
                           output longint unsigned from, output longint unsigned to);
      if (pending && t >= change) begin
        periodic(next_list, change, t, g, op, from, to);
        if (from < change) from = change;
      end else if (pending && stretch && t >= stretch_from) begin
        periodic(cur, cur_start, stretch_from - 1, g, op, from, to);
        from = stretch_from;
        to   = change;
      end else if (active) begin
        periodic(cur, cur_start, t, g, op, from, to);
        if (pending && to > change) to = change;
        if (pending && stretch && to > stretch_from) to = stretch_from;
      end else begin
        g = '1;
        op = GateSet;
        from = 0;
        to = pending ? change : t + (64'd1 << 40);
      end
    endfunction

    // A swap arrives: decide between cut and stretch of the old list
    function void arrive(longint unsigned x, longint unsigned ext, GclList l,
                         longint unsigned t_arrival);
      pending = 1'b1;
      change = x;
      next_list = l;
      stretch = 1'b0;
      if (active) begin
        longint unsigned k;
        longint unsigned boundary;
        k = (x - cur_start) / cur.cycle;
        boundary = cur_start + k * cur.cycle;
        if (x != boundary && x - boundary < ext && boundary > t_arrival) begin
          stretch = 1'b1;
          stretch_from = boundary;
        end
      end
    endfunction

    function void swap_done();
      cur = next_list;
      cur_start = change;
      active = 1'b1;
      pending = 1'b0;
      stretch = 1'b0;
    endfunction

    // First close of class c at or after t, or 0 when none within the search
    function longint unsigned next_close(int c, longint unsigned t);
      longint unsigned at;
      logic [15:0] g;
      gft_gate_op_e op;
      longint unsigned from;
      longint unsigned to;
      at = t;
      while (at <= t + SearchNs) begin
        state_at(at, g, op, from, to);
        if (!g[c]) return at;
        at = to;
      end
      return 0;
    endfunction
  endclass

  EngineModel model[NumEngines];
  logic [15:0] admin_gates[NumEngines][];
  longint unsigned admin_interval[NumEngines][];
  gft_gate_op_e admin_op[NumEngines][];
  bit admin_known[NumEngines][];

  // Contents of the operational bank, which becomes the admin bank at a swap
  logic [15:0] oper_gates[NumEngines][];
  longint unsigned oper_interval[NumEngines][];
  gft_gate_op_e oper_op[NumEngines][];
  bit oper_known[NumEngines][];
  int unsigned readbacks = 0;

  function automatic void exchange_banks(int e);
    for (int j = 0; j < Depth; j++) begin
      logic [15:0] g;
      longint unsigned interval;
      gft_gate_op_e op;
      bit known;
      g = admin_gates[e][j];
      interval = admin_interval[e][j];
      op = admin_op[e][j];
      known = admin_known[e][j];
      admin_gates[e][j] = oper_gates[e][j];
      admin_interval[e][j] = oper_interval[e][j];
      admin_op[e][j] = oper_op[e][j];
      admin_known[e][j] = oper_known[e][j];
      oper_gates[e][j] = g;
      oper_interval[e][j] = interval;
      oper_op[e][j] = op;
      oper_known[e][j] = known;
    end
  endfunction

  // Commit waiting for its resolution
  logic commit_open[NumEngines];
  longint unsigned commit_base[NumEngines];
  // A base 2^64 ns or more behind, as signed ns on the linear timeline
  logic commit_far[NumEngines];
  logic signed [127:0] commit_far_base[NumEngines];
  longint unsigned commit_check_time[NumEngines];
  longint unsigned commit_ext[NumEngines];
  GclList commit_list[NumEngines];
  int unsigned swaps_seen[NumEngines];

  // Expected status; a swap carried by a step takes the time of the next
  // cycle, the first on the new timeline
  logic exp_pending[NumEngines];
  logic exp_swapped[NumEngines];
  gft_ptp_time_t exp_swap_time[NumEngines];
  logic swap_time_next[NumEngines];

  // Cached model answers
  logic st_valid[NumEngines];
  longint unsigned st_from[NumEngines];
  longint unsigned st_to[NumEngines];
  logic [15:0] st_gates[NumEngines];
  gft_gate_op_e st_op[NumEngines];
  logic close_valid[NumEngines][8];
  longint unsigned close_from[NumEngines][8];
  longint unsigned close_at[NumEngines][8];

  logic checking = 1'b0;
  logic watch_bound = 1'b0;
  longint unsigned min_lead;
  int unsigned bound_checks = 0;

  // Exact bounds of engine 0 from the cycle after a class opens. A close
  // further ahead than OpenLeadNs only needs a bound that far ahead. In a
  // window shorter than MinWindowNs the bound only has to reach the end of
  // the entry the class opened in.
  localparam longint unsigned OpenLeadNs = 16_800;
  localparam longint unsigned MinWindowNs = 601;
  logic watch_open = 1'b0;
  logic [7:0] open_exempt = '0;
  logic [7:0] was_open = '0;
  longint unsigned open_from[8];
  longint unsigned open_entry_end[8];
  int unsigned open_checks = 0;
  int unsigned short_checks = 0;
  int unsigned probe_errors = 0;
  int unsigned far_cycles = 0;

  // Count the cycles in which engine 0 holds a window that closes far ahead
  always @(negedge clk) begin
    if (watch_open && g_engine[0].u_engine.u_guard.far_q != '0) far_cycles++;
  end


  function automatic void invalidate(int e);
    st_valid[e] = 1'b0;
    for (int c = 0; c < 8; c++) close_valid[e][c] = 1'b0;
  endfunction

  // Check every engine every cycle against the model
  always @(negedge clk) begin
    if (checking) begin
      for (int e = 0; e < NumEngines; e++) begin
        int num_gates;
        longint unsigned t;
        num_gates = (e == 0) ? 8 : 16;
        t = lin;
        if (swap_time_next[e]) begin
          exp_swap_time[e]  = ptp_of(t);
          swap_time_next[e] = 1'b0;
        end

        // The swap takes effect in the first cycle at or after the change, and the
        // status reports it in that same cycle
        if (model[e].pending && t >= model[e].change) begin
          model[e].swap_done();
          exchange_banks(e);
          invalidate(e);
          exp_pending[e]   = 1'b0;
          exp_swapped[e]   = 1'b1;
          exp_swap_time[e] = ptp_of(t);
          swaps_seen[e]++;
        end

        check(status[e].pending == exp_pending[e], $sformatf(
              "engine %0d pending %0b", e, status[e].pending));
        check(status[e].swapped == exp_swapped[e], $sformatf(
              "engine %0d swapped %0b", e, status[e].swapped));
        if (exp_swapped[e]) begin
          check(status[e].swap_time == exp_swap_time[e], $sformatf(
                "engine %0d swap time %0d.%09d, expected %0d.%09d",
                e,
                status[e].swap_time.sec,
                status[e].swap_time.ns,
                exp_swap_time[e].sec,
                exp_swap_time[e].ns
                ));
        end

        // Gate states and hold
        if (!(st_valid[e] && st_from[e] <= t && t < st_to[e])) begin
          model[e].state_at(t, st_gates[e], st_op[e], st_from[e], st_to[e]);
          st_valid[e] = 1'b1;
        end
        check(gate[e].open == (num_gates == 8 ? {8'd0, st_gates[e][7:0]} : st_gates[e]), $sformatf(
              "engine %0d gates %04x, expected %04x at time %0d", e, gate[e].open, st_gates[e], t));
        if (st_op[e] != GateSet) begin
          check(gate[e].hold == (st_op[e] == GateSetHold), $sformatf(
                "engine %0d hold %0b", e, gate[e].hold));
        end

        // Bounds: never past the real close, open-ended without a list
        for (int c = 0; c < 8; c++) begin
          if (st_gates[e][c]) begin
            logic [31:0] bound;
            bound = gate[e].open_until[c];
            if (!model[e].active && !model[e].pending) begin
              check(bound == 32'(t + OpenEndedNs), $sformatf(
                    "engine %0d class %0d open-ended bound", e, c));
            end else begin
              // Search again once the bound passes the searched span, which a
              // class open through an entry of 100 us does
              if (!(close_valid[e][c] && close_from[e][c] <= t &&
                    ((close_at[e][c] != 0 && t < close_at[e][c]) ||
                     (close_at[e][c] == 0 && t + 30_000 < close_from[e][c] + SearchNs &&
                      signed'(bound - 32'(close_from[e][c] + SearchNs)) <= 0)))) begin
                close_at[e][c] = model[e].next_close(c, t);
                close_from[e][c] = t;
                close_valid[e][c] = 1'b1;
              end
              if (close_at[e][c] != 0) begin
                check(signed'(bound - 32'(t)) <= signed'(32'(close_at[e][c] - t)), $sformatf(
                      "engine %0d class %0d bound %0d beyond its close %0d at %0d",
                      e,
                      c,
                      signed'(bound - 32'(t)),
                      close_at[e][c] - t,
                      t
                      ));
              end else begin
                check(signed'(bound - 32'(t)) <= signed'(32'(close_from[e][c] + SearchNs - t)),
                      $sformatf(
                      "engine %0d class %0d bound %0d too far", e, c, signed'(bound - 32'(t))));
              end
              bound_checks++;
              if (e == 0 && !was_open[c]) begin
                open_from[c] = st_from[e];
                open_entry_end[c] = st_to[e];
              end
              if (watch_open && e == 0 && was_open[c] && !open_exempt[c]) begin
                if (close_at[e][c] != 0 && close_at[e][c] - open_from[c] < MinWindowNs) begin
                  check(signed'(bound - 32'(open_entry_end[c])) >= 0, $sformatf(
                        "class %0d bound %0d in a window of %0d ns, its entry ends %0d at %0d",
                        c, signed'(bound - 32'(t)), close_at[e][c] - open_from[c],
                        open_entry_end[c] - t, t));
                  short_checks++;
                end else if (close_at[e][c] != 0 && close_at[e][c] - t <= OpenLeadNs) begin
                  if (bound != 32'(close_at[e][c])) probe_errors++;
                  check(bound == 32'(close_at[e][c]), $sformatf(
                        "class %0d bound %0d after it opened, its close is %0d at %0d",
                        c, signed'(bound - 32'(t)), close_at[e][c] - t, t));
                end else begin
                  if (signed'(bound - 32'(t)) < signed'(32'(OpenLeadNs))) probe_errors++;
                  check(signed'(bound - 32'(t)) >= signed'(32'(OpenLeadNs)), $sformatf(
                        "class %0d bound only %0d ns ahead after it opened at %0d",
                        c, signed'(bound - 32'(t)), t));
                end
                open_checks++;
              end
            end
            if (watch_bound && e == 0 && c == 0) begin
              check(signed'(bound - 32'(t)) >= signed'(32'(min_lead)), $sformatf(
                    "class 0 bound only %0d ns ahead at %0d", signed'(bound - 32'(t)), t));
            end
          end
        end

        if (e == 0) was_open = st_gates[e][7:0];

        // A step past a pending change swaps the lists in the step's cycle
        if (step.apply && model[e].pending && t + step.delta_ns >= model[e].change) begin
          model[e].swap_done();
          exchange_banks(e);
          invalidate(e);
          exp_pending[e] = 1'b0;
          exp_swapped[e] = 1'b1;
          swap_time_next[e] = 1'b1;
          swaps_seen[e]++;
        end

        // A resolved commit
        if (swap_valid[e]) begin
          longint unsigned expected;
          check(commit_open[e], $sformatf("engine %0d swap without a commit", e));
          if (commit_far[e]) begin
            logic signed [127:0] target;
            logic signed [127:0] k;
            target = 128'(commit_check_time[e] + SetupNs + PassedLeadNs);
            if (128'(commit_check_time[e]) - commit_far_base[e] >= (128'd1 << 34) * NsPerSecond) begin
              target = target + FarLeadNs;
            end
            k = (target - commit_far_base[e] + 128'(commit_list[e].cycle) - 1) /
                128'(commit_list[e].cycle);
            expected = 64'(commit_far_base[e] + k * 128'(commit_list[e].cycle));
          end else if (commit_base[e] >= commit_check_time[e] + SetupNs) begin
            expected = commit_base[e];
          end else begin
            longint unsigned target;
            longint unsigned k;
            target = commit_check_time[e] + SetupNs + PassedLeadNs;
            k = (target - commit_base[e] + commit_list[e].cycle - 1) / commit_list[e].cycle;
            expected = commit_base[e] + k * commit_list[e].cycle;
          end
          check(swap[e].change == ptp_of(expected) && swap[e].change_lin == 32'(expected), $sformatf(
                "engine %0d change %0d.%09d (linear %0d), expected %0d", e, swap[e].change.sec,
                swap[e].change.ns, swap[e].change_lin, expected));
          check(swap[e].cycle_ns == 32'(commit_list[e].cycle), "swap cycle");
          check(swap[e].ext_ns == 32'(commit_ext[e]), "swap extension");
          check(32'(swap[e].len) == commit_list[e].n, "swap length");
          model[e].arrive(expected, commit_ext[e], commit_list[e], t);
          invalidate(e);
          commit_open[e] = 1'b0;
          exp_pending[e] = 1'b1;
          exp_swapped[e] = 1'b0;
        end
      end
    end
  end

  // Stimulus helpers

  task automatic write_entry(input int e, input int idx, input logic [15:0] g,
                             input longint unsigned interval, input gft_gate_op_e op);
    @(posedge clk);
    #1;
    wr_valid[e] = 1'b1;
    wr[e].idx = GclIdxW'(idx);
    wr[e].entry.gates = (e == 0) ? {8'd0, g[7:0]} : g;
    wr[e].entry.interval_ns = 32'(interval);
    wr[e].entry.op = op;
    do @(posedge clk); while (!wr_ready[e]);
    #1;
    wr_valid[e] = 1'b0;
    admin_gates[e][idx] = (e == 0) ? {8'd0, g[7:0]} : g;
    admin_interval[e][idx] = interval;
    admin_op[e][idx] = op;
    admin_known[e][idx] = 1'b1;
  endtask

  // Read one admin entry back; the admin bank holds the entries written since
  // the last swap, or the list that the swap replaced, and an entry never
  // written since the reset reads as zero. A read waits for the clear of
  // both banks after the reset.
  task automatic read_back(input int e, input int idx);
    logic [15:0] exp_gates;
    logic [31:0] exp_interval;
    gft_gate_op_e exp_op;
    exp_gates = admin_known[e][idx] ? admin_gates[e][idx] : '0;
    exp_interval = admin_known[e][idx] ? 32'(admin_interval[e][idx]) : '0;
    exp_op = admin_known[e][idx] ? admin_op[e][idx] : GateSet;
    readbacks++;
    @(posedge clk);
    #1;
    rd_valid[e] = 1'b1;
    rd_idx[e]   = GclIdxW'(idx);
    @(posedge clk);
    #1;
    rd_valid[e] = 1'b0;
    for (int n = 0; n < 2 * Depth + 200; n++) begin
      @(negedge clk);
      if (rd_rsp_valid[e]) break;
    end
    check(rd_rsp_valid[e], "admin read answered");
    check(rd_entry[e].gates === MaxGates'(exp_gates) && rd_entry[e].interval_ns === exp_interval &&
              rd_entry[e].op === exp_op, $sformatf(
          "engine %0d admin entry %0d reads %0s %04x %0d, expected %0s %04x %0d",
          e,
          idx,
          rd_entry[e].op.name(),
          rd_entry[e].gates,
          rd_entry[e].interval_ns,
          exp_op.name(),
          exp_gates,
          exp_interval
          ));
  endtask

  // Count the cycles from the reset to the end of the list clear
  task automatic time_clear(input int e);
    int unsigned waited;
    waited = 0;
    while (!wr_ready[e] && waited < 4 * Depth) begin
      @(negedge clk);
      waited++;
    end
    $display("tb_gate_engine: engine %0d ready for list accesses %0d cycles after the reset", e,
             waited);
    check(wr_ready[e] && waited <= 2 * Depth + 2, $sformatf(
          "engine %0d list clear took %0d cycles, the bound is %0d", e, waited, 2 * Depth + 2));
  endtask

  // Write a random list of n entries into the admin bank
  task automatic write_list(input int e, input int n, input longint unsigned min_ns,
                            input longint unsigned max_ns);
    for (int j = 0; j < n; j++) begin
      gft_gate_op_e op;
      op = gft_gate_op_e'($urandom_range(2));
      write_entry(e, j, 16'($urandom), min_ns + $urandom_range(32'(max_ns - min_ns)), op);
    end
  endtask

  // Write a list in which every class opens for 2 us or more and closes for
  // 1.5 us or more, also across the cycle end, so that the walker never
  // passes more than eight closes of a class. With busy set, class 0 changes
  // at every entry instead.
  task automatic write_open_list(input int e, input int n, input longint unsigned shortest,
                                 input longint unsigned longest, input bit busy);
    longint unsigned interval[];
    longint unsigned start[];
    logic [7:0] g[];
    longint unsigned total;
    interval = new[n];
    start = new[n];
    g = new[n];

    // Draw the entries
    total = 0;
    for (int j = 0; j < n; j++) begin
      start[j] = total;
      interval[j] = shortest + $urandom_range(32'(longest - shortest));
      total += interval[j];
    end

    // Place the runs of each class
    for (int c = 0; c < 8; c++) begin
      bit open;
      longint unsigned open_to;
      open = 1'b0;
      open_to = 1000 + $urandom_range(4000);
      for (int j = 0; j < n; j++) begin
        if (busy && c == 0) begin
          open = (j % 2) == 1;
        end else if (open && (start[j] >= open_to || start[j] + 2500 >= total)) begin
          open  = 1'b0;
          open_to = start[j] + 1500 + $urandom_range(3000);
        end else if (!open && start[j] >= open_to && start[j] + 5000 <= total) begin
          open  = 1'b1;
          open_to = start[j] + 2000 + $urandom_range(5000);
        end
        g[j][c] = open;
      end
    end

    for (int j = 0; j < n; j++) write_entry(e, j, {8'd0, g[j]}, interval[j], GateSet);
  endtask

  // Write a list of entries of 100 to 300 ns in which class 0 changes at
  // every entry and class 1 after runs of one to four entries, so that both
  // close 30 to 100 times in the walker's span. The other classes open and
  // close at random points, for 1.5 to 7 us at a time. Kind 1 changes every
  // class after runs of one to three entries of 100 to 120 ns. Kind 2 has
  // class 0 change at 48 entries of 100 ns and then stay open for 15 to
  // 16.5 us, again and again. Kind 3 does the same with every class, on
  // entries of 100 to 120 ns, 40 entries at a time. Kind 4 has classes 0 and
  // 1 change at every entry in bursts of 24 to 60 entries, between open runs
  // of 1.5 to 4.5 us, and every other gate bit open with a chance of 0.6.
  // Kinds 5 and 6 run the scheme of kind 3 on class 1 or class 2, with every
  // class below it changing at every entry.
  task automatic write_dense_list(input int e, input int n, input int kind);
    longint unsigned at;
    logic [7:0] g[];
    longint unsigned interval[];
    longint unsigned change_at[8];
    int run_left[8];
    int burst;
    int burst_left[2];
    longint open_left[2];
    longint unsigned open_to;
    g = new[n];
    interval = new[n];
    for (int c = 0; c < 8; c++) begin
      change_at[c] = $urandom_range(3000);
      run_left[c] = 1;
    end
    burst = 0;
    open_to = 0;
    burst_left = '{30, 10};
    open_left = '{0, 0};
    at = 0;
    for (int j = 0; j < n; j++) begin
      interval[j] = (kind == 1 || kind >= 3 && kind != 4) ? 100 + $urandom_range(20) :
          100 + $urandom_range(200);
      g[j] = (j == 0) ? 8'($urandom) : g[j-1];
      for (int c = 0; c < 8; c++) begin
        if (kind == 4) begin
          if (c < 2 && burst_left[c] > 0) begin
            g[j][c] = (burst_left[c] % 2) == 1;
            burst_left[c]--;
            if (burst_left[c] == 0) open_left[c] = 1500 + $urandom_range(3000);
          end else if (c < 2 && open_left[c] > 0) begin
            g[j][c] = 1'b1;
            open_left[c] = (open_left[c] > interval[j]) ? open_left[c] - interval[j] : 0;
            if (open_left[c] == 0) burst_left[c] = 24 + $urandom_range(36);
          end else begin
            g[j][c] = $urandom_range(9) < 6;
          end
        end else if (kind >= 5 && c < kind - 4) begin
          g[j][c] = (j % 2) == 1;
        end else if (kind == 3 || (kind >= 5 && c == kind - 4)) begin
          if (at >= change_at[c] && run_left[c] < 40) begin
            g[j][c] = (run_left[c] % 2) == 1;
            run_left[c]++;
          end else if (run_left[c] >= 40) begin
            g[j][c] = 1'b1;
            change_at[c] = at + 15_000 + $urandom_range(1500);
            run_left[c] = 1;
          end else begin
            g[j][c] = 1'b1;
          end
        end else if (kind == 1 || c == 1) begin
          run_left[c]--;
          if (run_left[c] == 0) begin
            g[j][c] = !g[j][c];
            run_left[c] = 1 + $urandom_range((kind == 1) ? 2 : 3);
          end
        end else if (c == 0 && kind == 2) begin
          if (at < open_to) begin
            g[j][c] = 1'b1;
          end else if (burst < 48) begin
            interval[j] = 100;
            g[j][c] = (burst % 2) == 1;
            burst++;
          end else begin
            g[j][c] = 1'b1;
            open_to = at + 15_000 + $urandom_range(1500);
            burst = 0;
          end
        end else if (c == 0) begin
          g[j][c] = (j % 2) == 1;
        end else if (at >= change_at[c]) begin
          g[j][c] = !g[j][c];
          change_at[c] = at + (g[j][c] ? 2000 + $urandom_range(5000) : 1500 + $urandom_range(3000));
        end
      end
      at += interval[j];
    end
    for (int j = 0; j < n; j++) write_entry(e, j, {8'd0, g[j]}, interval[j], GateSet);
  endtask

  function automatic GclList admin_list(int e, int n, longint unsigned cycle);
    GclList l;
    l = new;
    l.n = n;
    l.cycle = cycle;
    l.interval = new[n];
    l.gates = new[n];
    l.ops = new[n];
    for (int j = 0; j < n; j++) begin
      l.interval[j] = admin_interval[e][j];
      l.gates[j] = admin_gates[e][j];
      l.ops[j] = admin_op[e][j];
    end
    l.prepare();
    return l;
  endfunction

  function automatic longint unsigned list_sum(int e, int n);
    longint unsigned sum;
    sum = 0;
    for (int j = 0; j < n; j++) sum += admin_interval[e][j];
    return sum;
  endfunction

  // A truncated entry keeps at least 100 ns, the shortest supported entry,
  // so truncating lists cut an entry in half and use entries of 200 ns or more

  // Commit the first n admin entries; wait for the resolution
  task automatic commit(input int e, input int n, input longint unsigned base,
                        input longint unsigned cycle, input longint unsigned ext);
    @(posedge clk);
    #1;
    req_valid = 1'b1;
    req_engine = PortW'(e);
    req.base = ptp_of(base);
    req.cycle_ns = 32'(cycle);
    req.ext_ns = 32'(ext);
    req.len = (GclIdxW + 1)'(n);
    commit_list[e] = admin_list(e, n, cycle);
    commit_base[e] = base;
    commit_far[e] = 1'b0;
    commit_ext[e] = ext;
    do @(posedge clk); while (!req_ready);
    #1;
    req_valid = 1'b0;
    commit_open[e] = 1'b1;
    // The unit takes its reference time in the cycle after it takes the request
    commit_check_time[e] = lin;
    while (commit_open[e]) @(posedge clk);
  endtask

  // Commit with a base the given distance behind the time, 2^64 ns or more
  task automatic commit_behind(input int e, input int n, input logic [127:0] back,
                               input longint unsigned cycle);
    logic [127:0] at;
    @(posedge clk);
    #1;
    at = (128'(lin) + origin + WrapNs - (back % WrapNs)) % WrapNs;
    req_valid = 1'b1;
    req_engine = PortW'(e);
    req.base.sec = 48'(at / NsPerSecond);
    req.base.ns = 30'(at % NsPerSecond);
    req.cycle_ns = 32'(cycle);
    req.ext_ns = '0;
    req.len = (GclIdxW + 1)'(n);
    commit_list[e] = admin_list(e, n, cycle);
    commit_far[e] = 1'b1;
    commit_far_base[e] = signed'(128'(lin)) - signed'(back);
    commit_ext[e] = 0;
    do @(posedge clk); while (!req_ready);
    #1;
    req_valid = 1'b0;
    commit_open[e] = 1'b1;
    commit_check_time[e] = lin;
    while (commit_open[e]) @(posedge clk);
  endtask

  task automatic run_ns(input longint unsigned ns);
    longint unsigned end_time;
    end_time = lin + ns;
    while (lin < end_time) @(posedge clk);
  endtask

  task automatic wait_swap(input int e);
    while (model[e].pending || commit_open[e]) @(posedge clk);
  endtask

  // Step the time, the way the time base does. The step can be held pending
  // for a while after the engines first become ready, as the schedulers do.
  int unsigned step_waited;
  // A far move is the PTP move of a load, which the linear time follows
  // only in its low 32 bits
  task automatic do_step(input longint signed delta, input longint unsigned hold_ns = 0,
                         input logic [127:0] far_move = '0);
    int unsigned waited;
    @(posedge clk);
    #1;
    step.pending  = 1'b1;
    step.delta_ns = 64'(delta);
    // The split follows later, as after the divider of the time base
    repeat (2) @(posedge clk);
    #1;
    step.split = 1'b1;
    step.split_sec = 48'(delta / longint'(NsPerSecond));
    step.split_ns = 31'(delta % longint'(NsPerSecond));
    origin_move = '0;
    if (far_move != '0) begin
      step.split_sec = 48'(far_move / NsPerSecond);
      step.split_ns = 31'(far_move % NsPerSecond);
      origin_move = (far_move + WrapNs - 128'(delta)) % WrapNs;
    end
    repeat (3) @(posedge clk);
    if (hold_ns != 0) begin
      while (!(&step_ready)) @(posedge clk);
      run_ns(hold_ns);
    end
    waited = 0;
    while (!(&step_ready) && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    check(&step_ready, $sformatf("engines ready for a step of %0d (ready %b)", delta, step_ready));
    step_waited = waited;
    // Apply three cycles after the ready, as the time base of the switch
    // does behind its registers
    repeat (2) @(posedge clk);
    #1;
    step.pending = 1'b0;
    step.apply   = 1'b1;
    @(posedge clk);
    #1;
    step.apply = 1'b0;
    step.split = 1'b0;
  endtask

  // Next cycle boundary of the running list at or after t
  function automatic longint unsigned boundary_after(int e, longint unsigned t);
    longint unsigned k;
    k = (t - model[e].cur_start + model[e].cur.cycle - 1) / model[e].cur.cycle;
    return model[e].cur_start + k * model[e].cur.cycle;
  endfunction

  // Remainders left by a truncating cycle end, and change times placed this
  // far from a cycle boundary of the old list
  localparam int unsigned ShortRemainders[9] = '{1, 2, 5, 12, 13, 25, 50, 87, 99};
  localparam longint signed SwapOffsets[6] = '{1, 3, 13, -1, -2, -13};
  localparam longint signed HalfEntrySteps[6] = '{1000, -1000, 50, -50, 1013, -987};
  localparam longint signed FarSteps[2] = '{600_013, 2_000_000};
  localparam longint unsigned PassedSeconds[2] = '{0, 9_999_999_999};
  localparam logic [127:0] FarBack[4] = '{128'd0, 128'd12_345_678_901, 128'd77 << 64,
                                          (128'd1 << 47) * NsPerSecond - (128'd1 << 64) - 128'd3};

  int list_len;
  longint unsigned cycle_ns;
  longint unsigned base;

  initial begin
    for (int e = 0; e < NumEngines; e++) begin
      model[e] = new;
      admin_gates[e] = new[Depth];
      admin_interval[e] = new[Depth];
      admin_op[e] = new[Depth];
      admin_known[e] = new[Depth];
      oper_gates[e] = new[Depth];
      oper_interval[e] = new[Depth];
      oper_op[e] = new[Depth];
      oper_known[e] = new[Depth];
      commit_open[e] = 1'b0;
      commit_far[e] = 1'b0;
      exp_pending[e] = 1'b0;
      exp_swapped[e] = 1'b0;
      exp_swap_time[e] = '0;
      swap_time_next[e] = 1'b0;
      swaps_seen[e] = 0;
      invalidate(e);
      wr_valid[e] = 1'b0;
      wr[e] = '0;
      rd_valid[e] = 1'b0;
      rd_idx[e] = '0;
    end
    lin = 64'd5_000_000_000;
    frac = 0;
    incr = Incr12p5;
    step = '0;
    req_valid = 1'b0;
    req_engine = '0;
    req = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(negedge clk);
    checking = 1'b1;
    list_len = (Depth < 12) ? Depth : 12;

    // No list yet: every gate open with an open-ended bound, and entries of
    // both banks that were never written read as zero
    $display("tb_gate_engine: no list, entries never written read as zero");
    fork
      time_clear(0);
      time_clear(1);
    join
    run_ns(2000);
    for (int e = 0; e < NumEngines; e++) begin
      read_back(e, 0);
      read_back(e, Depth - 1);
    end

    // First lists, a few cycles ahead; sums shorter than the cycle
    $display("tb_gate_engine: first commit, base a few cycles ahead");
    for (int e = 0; e < NumEngines; e++) begin
      write_list(e, list_len, 150, 2000);
      read_back(e, 0);
      read_back(e, list_len - 1);
    end
    cycle_ns = list_sum(0, list_len) + 700;
    commit(0, list_len, lin + 3 * cycle_ns + 777, cycle_ns, 500);
    commit(1, list_len, lin + 20_000, list_sum(1, list_len) + 300, 0);
    wait_swap(0);
    wait_swap(1);
    run_ns(4 * cycle_ns);
    for (int e = 0; e < NumEngines; e++) begin
      read_back(e, 0);
      read_back(e, list_len - 1);
      read_back(e, Depth - 1);
    end

    // Admin writes while the list runs, then a base in the past and a sum
    // longer than the cycle
    $display("tb_gate_engine: admin writes while running, base in the past");
    write_list(0, list_len, 200, 2000);
    read_back(0, list_len / 2);
    cycle_ns = list_sum(0, list_len) - admin_interval[0][list_len-1] / 2;
    commit(0, list_len, lin - 7 * cycle_ns - 333, cycle_ns, 0);
    wait_swap(0);
    run_ns(3 * cycle_ns);
    for (int j = 0; j < list_len; j++) read_back(0, j);
    write_list(1, list_len, 200, 900);
    for (int j = 0; j < list_len; j++) read_back(1, j);
    commit(1, list_len, 1_000_000, list_sum(1, list_len / 2) + admin_interval[1][list_len/2] / 2,
           400);
    wait_swap(1);
    run_ns(3 * cycle_ns);

    // A base 40 clock cycles ahead is used as it stands
    $display("tb_gate_engine: base 500 ns ahead");
    write_list(0, list_len, 150, 2000);
    cycle_ns = list_sum(0, list_len);
    commit(0, list_len, lin + 500, cycle_ns, 300);
    wait_swap(0);
    run_ns(2 * cycle_ns);

    // Commits within one entry of a cycle boundary: just after it (stretch)
    // and just before it (cut)
    $display("tb_gate_engine: commits near the cycle boundary");
    write_list(0, list_len, 150, 1500);
    base = boundary_after(0, lin + 3 * model[0].cur.cycle) + 130;
    commit(0, list_len, base, list_sum(0, list_len) + 200, 1000);
    check(model[0].stretch, "commit just after a boundary stretches the old cycle");
    wait_swap(0);
    run_ns(2 * model[0].cur.cycle);
    write_list(0, list_len, 150, 1500);
    base = boundary_after(0, lin + 3 * model[0].cur.cycle) - 140;
    commit(0, list_len, base, list_sum(0, list_len) + 200, 1000);
    check(!model[0].stretch, "commit just before a boundary cuts the old cycle");
    wait_swap(0);
    run_ns(2 * model[0].cur.cycle);

    // Steps mid-cycle: small and large, forward and backward
    $display("tb_gate_engine: steps");
    do_step(longint'(model[0].cur.cycle / 3));
    run_ns(model[0].cur.cycle);
    do_step(-longint'(model[0].cur.cycle / 2));
    run_ns(model[0].cur.cycle);
    do_step(longint'(model[0].cur.cycle * 5 + 1234));
    run_ns(model[0].cur.cycle);
    do_step(-longint'(model[0].cur.cycle * 3 + 4321));
    run_ns(model[0].cur.cycle);
    do_step(-longint'(77));
    run_ns(model[0].cur.cycle);
    do_step(longint'(3_000_000_123));
    run_ns(model[0].cur.cycle);

    // Steps while a swap is pending: one that stays before the change time,
    // one that jumps past it
    $display("tb_gate_engine: steps with a pending swap");
    write_list(0, list_len, 150, 1500);
    commit(0, list_len, lin + 40_000, list_sum(0, list_len) + 300, 0);
    do_step(-5_000);
    wait_swap(0);
    run_ns(model[0].cur.cycle);
    write_list(0, list_len, 150, 1500);
    commit(0, list_len, lin + 30_000, list_sum(0, list_len) + 300, 0);
    do_step(45_000);
    check(!model[0].pending, "step past the change time swapped the lists");
    run_ns(2 * model[0].cur.cycle);

    // A backward step held pending while the engine swaps, which lands
    // before the change time on the new list's own cycles
    $display("tb_gate_engine: step held pending across a swap");
    write_list(0, list_len, 150, 1500);
    commit(0, list_len, lin + 6_000, list_sum(0, list_len) + 300, 0);
    do_step(-20_000, 12_000);
    check(!model[0].pending && lin < model[0].cur_start, "held step went back before the change");
    run_ns(2 * model[0].cur.cycle);

    // Rate changes around the closes
    $display("tb_gate_engine: rate changes");
    for (int n = 0; n < 6; n++) begin
      incr = (n % 2 == 0) ? 40'h0C_A000_0000 : 40'h0C_6000_0000;
      run_ns(model[0].cur.cycle / 3 + 100);
    end
    incr = Incr12p5;

    // Entries of the shortest supported interval, then cycles that truncate
    // one entry to a remainder of 1 to 99 ns. Every change is checked in the
    // first cycle at or after its time, at three rates.
    $display("tb_gate_engine: 100 ns entries and short truncated remainders");
    for (int e = 0; e < NumEngines; e++) begin
      for (int j = 0; j < list_len; j++) begin
        write_entry(e, j, 16'($urandom), 100, gft_gate_op_e'($urandom_range(2)));
      end
      commit(e, list_len, lin + 20_000 + 37 * e, 100 * list_len, 0);
    end
    wait_swap(0);
    wait_swap(1);
    for (int n = 0; n < 3; n++) begin
      incr = (n == 0) ? Incr12p5 : (n == 1) ? 40'h0C_A000_0000 : 40'h0C_6000_0000;
      run_ns(5 * 100 * list_len);
    end
    incr = Incr12p5;
    foreach (ShortRemainders[r]) begin
      int cut;
      cut = list_len - 2;
      for (int j = 0; j < list_len; j++) begin
        write_entry(0, j, 16'($urandom), 100 + $urandom_range(200), gft_gate_op_e'($urandom_range(2)));
      end
      cycle_ns = list_sum(0, cut) + ShortRemainders[r];
      commit(0, list_len, lin + 20_000, cycle_ns, 0);
      wait_swap(0);
      for (int n = 0; n < 3; n++) begin
        incr = (n == 0) ? Incr12p5 : (n == 1) ? 40'h0C_A000_0000 : 40'h0C_6000_0000;
        run_ns(7 * cycle_ns);
      end
      incr = Incr12p5;
    end

    // Swaps that cut the old list a few ns after an entry starts, or a few ns
    // before its cycle ends
    $display("tb_gate_engine: swaps a few ns after an entry and before a cycle end");
    foreach (SwapOffsets[r]) begin
      write_list(0, list_len, 100, 400);
      base = boundary_after(0, lin + 20_000) + 64'(SwapOffsets[r]);
      commit(0, list_len, base, list_sum(0, list_len) + 3, 0);
      check(!model[0].stretch, "commit a few ns from a boundary cuts the old cycle");
      wait_swap(0);
      run_ns(3 * model[0].cur.cycle);
    end

    // 244 ns entries filling the depth, class 0 always open
    $display("tb_gate_engine: %0d entries of 244 ns with class 0 open", Depth);
    for (int j = 0; j < Depth; j++) begin
      write_entry(0, j, {8'd0, 1'b1, 6'($urandom), 1'b1} ^ ((j % 2) ? 16'h0080 : 16'h0000), 244,
                  gft_gate_op_e'(j % 3));
    end
    cycle_ns = 244 * Depth;
    commit(0, Depth, boundary_after(0, lin + 40_000), cycle_ns, 0);
    wait_swap(0);
    // A class reopened by the swap is rescanned first, so allow 2 us
    run_ns(2000);
    min_lead = 17_000;
    watch_bound = 1'b1;
    for (int j = 0; j < list_len; j++) read_back(0, j);
    run_ns((cycle_ns > 150_000) ? 2 * cycle_ns : 300_000);
    watch_bound = 1'b0;

    // A step while that list runs
    do_step(longint'(cycle_ns / 2 + 61));
    run_ns(20_000);
    do_step(-longint'(cycle_ns + 1001));
    run_ns(20_000);

    // Back to a short list, committed behind the 244 ns list
    write_list(0, list_len, 150, 2000);
    cycle_ns = list_sum(0, list_len) + 999;
    commit(0, list_len, lin - 1, cycle_ns, 100);
    wait_swap(0);
    run_ns(3 * cycle_ns);

    // Steps past change times 500 us ahead on both engines. The swap time is
    // the time of the step's cycle on the new timeline.
    $display("tb_gate_engine: steps of 0.6 and 2 ms past change times 500 us ahead");
    foreach (FarSteps[k]) begin
      longint unsigned landed;
      for (int e = 0; e < NumEngines; e++) begin
        write_list(e, list_len, 150, 2000);
        commit(e, list_len, lin + 500_000, list_sum(e, list_len) + 300, 0);
      end
      do_step(FarSteps[k]);
      @(negedge clk);
      landed = lin;
      for (int e = 0; e < NumEngines; e++) begin
        longint unsigned swap_ns;
        swap_ns = longint'(status[e].swap_time.sec) * NsPerSecond + longint'(status[e].swap_time.ns);
        check(status[e].swapped && !model[e].pending, $sformatf(
              "engine %0d swapped by the step of %0d ns", e, FarSteps[k]));
        check(swap_ns == landed && swap_ns >= model[e].cur_start, $sformatf(
              "engine %0d swap time %0d after the step of %0d ns, expected %0d at or after %0d",
              e,
              swap_ns,
              FarSteps[k],
              landed,
              model[e].cur_start
              ));
      end
      run_ns(3 * model[0].cur.cycle);
    end

    // Reset in mid-run with a commit pending, then write and commit in the
    // first cycles after the reset ends. The lists and what was written
    // before the reset are gone.
    $display("tb_gate_engine: reset in mid-run");
    write_list(0, list_len, 150, 2000);
    commit(0, list_len, lin + 50_000, list_sum(0, list_len), 0);
    run_ns(3000);
    @(posedge clk);
    #1;
    checking = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    for (int e = 0; e < NumEngines; e++) begin
      model[e] = new;
      for (int j = 0; j < Depth; j++) begin
        admin_known[e][j] = 1'b0;
        oper_known[e][j] = 1'b0;
      end
      commit_open[e] = 1'b0;
      exp_pending[e] = 1'b0;
      exp_swapped[e] = 1'b0;
      invalidate(e);
    end
    #1;
    rst_n = 1'b1;
    @(negedge clk);
    checking = 1'b1;
    read_back(0, 0);
    read_back(0, list_len - 1);
    read_back(1, 1);
    write_entry(1, 0, 16'h00f0, 900, GateSetHold);
    write_entry(1, 1, 16'h0f0f, 1100, GateSetRelease);
    commit(1, 2, lin + 1000, 2000, 0);
    wait_swap(1);
    run_ns(10_000);
    check(swaps_seen[1] > 0 && !model[1].pending, "commit right after a reset swapped");

    // First list of an engine with no list, class 0 open in every entry.
    // The gates stay open until the change time and class 0 never closes,
    // so its bound must keep a longest frame plus the pick lead ahead while
    // the swap is pending, across the change time and after it.
    $display("tb_gate_engine: first list after the reset, class 0 bound across the change time");
    begin
      int unsigned swaps_before;
      swaps_before = swaps_seen[0];
      for (int j = 0; j < list_len; j++) begin
        write_entry(0, j, 16'($urandom) | 16'h0001, 150 + $urandom_range(1850),
                    gft_gate_op_e'($urandom_range(2)));
      end
      cycle_ns = list_sum(0, list_len) + 300;
      min_lead = 17_000;
      watch_bound = 1'b1;
      commit(0, list_len, lin + 60_000, cycle_ns, 0);
      check(model[0].pending && !model[0].active, "first list pending with no list running");
      wait_swap(0);
      run_ns(3 * cycle_ns + 20_000);
      watch_bound = 1'b0;
      check(swaps_seen[0] == swaps_before + 1, "first list after the reset swapped in");
    end

    // Commits resolved 20 us ahead with an extension of the new cycle time
    // less 1 ns, class 0 open in every entry of both lists. The first change
    // time falls 2,500 ns into an old cycle, which then holds the end of the
    // cycle before it. The second falls 100 ns before an old cycle end and
    // cuts it. The change time less the extension lies behind the time, and
    // class 0 never closes, so its bound must keep a longest frame and the
    // pick lead ahead across both swaps.
    $display("tb_gate_engine: extension of the cycle time less 1 ns, class 0 open throughout");
    for (int r = 0; r < 2; r++) begin
      longint unsigned interval;
      longint unsigned offset;
      interval = (r == 0) ? 3000 : 2500;
      for (int j = 0; j < list_len; j++) begin
        write_entry(0, j, 16'($urandom) | 16'h0001, interval, gft_gate_op_e'($urandom_range(2)));
      end
      cycle_ns = interval * list_len + 300;
      offset = (r == 0) ? ((model[0].cur.cycle > 2600) ? 2500 : model[0].cur.cycle / 2) :
          model[0].cur.cycle - 100;
      base = boundary_after(0, lin + 30_000) + offset;
      run_ns(base - 20_000 - lin);
      min_lead = 17_000;
      watch_bound = 1'b1;
      commit(0, list_len, base, cycle_ns, cycle_ns - 1);
      check(model[0].stretch == (r == 0), $sformatf("commit %0d ns into an old cycle %s it", offset,
                                                   (r == 0) ? "holds the cycle before" : "cuts"));
      check(signed'(base - (cycle_ns - 1) - lin) < 0, "change time less the extension already passed");
      wait_swap(0);
      run_ns(2 * cycle_ns);
      watch_bound = 1'b0;
    end

    // Steps under lists of 100 ns entries half an entry apart on two
    // engines, and on one engine by half an entry. Each must apply within
    // 2,048 cycles, well inside the time a read may wait for a step.
    $display("tb_gate_engine: steps under 100 ns lists half an entry apart");
    // The other engines run entries of 20 us, which hold no step back
    base = lin + 20_000;
    for (int e = 0; e < NumEngines; e++) begin
      for (int j = 0; j < list_len; j++) begin
        write_entry(e, j, 16'($urandom), (e < 2) ? 100 : 20_000, gft_gate_op_e'($urandom_range(2)));
      end
      commit(e, list_len, base + 64'(50 * e), ((e < 2) ? 100 : 20_000) * list_len, 0);
    end
    for (int e = 0; e < NumEngines; e++) wait_swap(e);
    run_ns(3_000);
    foreach (HalfEntrySteps[k]) begin
      do_step(HalfEntrySteps[k]);
      $display("tb_gate_engine: step of %0d ns ready after %0d cycles", HalfEntrySteps[k], step_waited);
      check(step_waited < 2048, $sformatf("step of %0d ready after %0d cycles", HalfEntrySteps[k],
                                          step_waited));
      run_ns(2_000 + 37 * k);
    end

    // A change time 2^63 ns and 100 us ahead stays pending, also across a
    // step of 5 * 10^18 ns, and a second such step passes it and swaps the
    // lists
    $display("tb_gate_engine: change time 2^63 ns ahead");
    write_entry(0, 0, 16'h00a5, 40_000, GateSet);
    commit(0, 1, lin + (64'd1 << 63) + 64'd100_000, 100_000, 0);
    run_ns(150_000);
    check(status[0].pending && model[0].pending, "change time 2^63 ns ahead still pending");
    do_step(64'sd5_000_000_000_000_000_000);
    run_ns(150_000);
    check(status[0].pending && model[0].pending, "change time 2^63 ns ahead pending after a step");
    do_step(64'sd5_000_000_000_000_000_000);
    @(negedge clk);
    check(!status[0].pending && status[0].swapped, "second step passed the change time 2^63 ns ahead");
    run_ns(250_000);
    check(now.ptp.sec >= 48'd10_000_000_000, $sformatf("time %0d s after the steps", now.ptp.sec));

    // Bases of 0 s and 9,999,999,999 s with the time beyond 10^10 s, so
    // more than 2^63 ns after 0 s. Both have passed and swap within a cycle.
    $display("tb_gate_engine: bases of 0 s and 9,999,999,999 s at 10,000,000,000 s");
    foreach (PassedSeconds[k]) begin
      longint unsigned started;
      write_entry(0, 0, (k == 0) ? 16'h0042 : 16'h0081, 30_000, GateSet);
      started = lin;
      commit(0, 1, PassedSeconds[k] * NsPerSecond, 100_000, 0);
      check(model[0].change <= started + 100_000 + SetupNs + PassedLeadNs + 50, $sformatf(
            "base %0d s advanced to %0d, within a cycle", PassedSeconds[k], model[0].change));
      run_ns(150_000);
      check(status[0].swapped && !status[0].pending, $sformatf(
            "base %0d s swapped within 150 us", PassedSeconds[k]));
    end

    // Wrap of the seconds from 2^48 - 1 s to 0 s while engine 0 runs a
    // list, with a base of 0 s committed on engine 1 at 2^48 - 1 s. The
    // origin moves while no commit is pending, which the engines cannot see
    // but through their swap times, and a step brings the time close to the
    // wrap.
    $display("tb_gate_engine: seconds wrap from 2^48 - 1 s to 0 s under a running list");
    begin
      longint unsigned wrap_at;
      write_list(0, list_len, 150, 2000);
      commit(0, list_len, lin + 10_000, list_sum(0, list_len) + 700, 0);
      wait_swap(0);
      run_ns(1_000);
      wrap_at = ((lin + NsPerSecond) | 64'hffff_ffff) + 64'd1;
      origin = WrapNs - 128'(wrap_at);
      do_step(longint'(wrap_at - lin - 200_000));
      check(now.ptp.sec == 48'hffff_ffff_ffff, $sformatf("time %0d.%09d before the wrap",
                                                         now.ptp.sec, now.ptp.ns));
      write_entry(1, 0, 16'h3c3c, 10_000, GateSetHold);
      write_entry(1, 1, 16'hc3c3, 20_000, GateSetRelease);
      commit(1, 2, wrap_at, 50_000, 0);
      check(model[1].change == wrap_at, "base of 0 s ahead of 2^48 - 1 s used as it stands");
      run_ns(300_000);
      check(now.ptp.sec == 48'd0 && status[1].swapped && status[1].swap_time.sec == 48'd0 &&
            status[1].swap_time.ns < 30'd13, $sformatf(
            "time %0d.%09d, engine 1 swapped at %0d.%09d after the wrap", now.ptp.sec,
            now.ptp.ns, status[1].swap_time.sec, status[1].swap_time.ns));
      do_step(-64'sd150_000);
      run_ns(100_000);
      check(now.ptp.sec == 48'd0, "time after the wrap again");
    end

    // Bases 2^64 ns and more behind the time, which the wider divider
    // places, across the wrap of the seconds
    $display("tb_gate_engine: bases 2^64 ns and more behind the time");
    foreach (FarBack[k]) begin
      write_entry(0, 0, 16'h0018 << k, 20_000, GateSet);
      write_entry(0, 1, 16'h00c0 >> k, 20_000, GateSet);
      commit_behind(0, 2, (128'd1 << 64) + FarBack[k], 100_000 + 64'(k) * 1_111);
      wait_swap(0);
      run_ns(150_000);
    end

    // A load that moves the PTP time 2^47 s less 5 s and 123 ns on under
    // running lists. The linear time moves by the same amount modulo 2^32
    // only, so the model's lists start earlier on the linear timeline by
    // the rest of the move modulo their cycles, which are no powers of two.
    $display("tb_gate_engine: load 2^47 s less 5 s ahead under running lists");
    begin
      logic [127:0] far_move;
      longint unsigned lin_move;
      gft_ptp_time_t from_time;
      for (int e = 0; e < NumEngines; e++) begin
        write_entry(e, 0, 16'h5a5a, 20_000, GateSetHold);
        write_entry(e, 1, 16'ha5a5, 30_000, GateSetRelease);
        commit(e, 2, lin + 20_000 + 64'(e) * 3_000, 70_000 + 64'(e) * 7_777, 0);
      end
      for (int e = 0; e < NumEngines; e++) wait_swap(e);
      run_ns(100_000);
      far_move = (128'd1 << 47) * NsPerSecond - 5 * NsPerSecond + 123;
      lin_move = 64'(far_move[31:0]) + (64'd1 << 32);
      from_time = now.ptp;
      do_step(longint'(lin_move), 0, far_move);
      for (int e = 0; e < NumEngines; e++) begin
        model[e].cur_start -= 64'((far_move - 128'(lin_move)) % 128'(model[e].cur.cycle));
        invalidate(e);
      end
      @(negedge clk);
      check(now.ptp.sec - from_time.sec >= 48'd140_737_488_355_322, $sformatf(
            "time %0d.%09d after the load from %0d.%09d", now.ptp.sec, now.ptp.ns, from_time.sec,
            from_time.ns));
      run_ns(200_000);
    end

    // Classes open behind the walker, then with class 0 changing at every
    // entry of 100 to 400 ns
    $display("tb_gate_engine: bounds of classes as they open, every class then with class 0 busy");
    for (int v = 0; v < 2; v++) begin
      int n;
      if (Depth < 32) begin
        n = Depth;
        write_open_list(0, n, 1000, 4000, v == 1);
      end else if (v == 0) begin
        n = (Depth < 48) ? Depth : 48;
        write_open_list(0, n, 100, 1500, 1'b0);
      end else begin
        n = (Depth < 160) ? Depth : 160;
        write_open_list(0, n, 100, 400, 1'b1);
      end
      cycle_ns = list_sum(0, n);
      commit(0, n, boundary_after(0, lin + 40_000), cycle_ns, 0);
      wait_swap(0);
      run_ns(30_000);
      open_exempt = 8'h00;
      watch_open = 1'b1;
      run_ns(1_000_000);
      watch_open = 1'b0;
      $display("tb_gate_engine: %0d bound checks after an opening, %0d in short windows",
               open_checks, short_checks);
    end
    check(open_checks > 50_000, $sformatf("%0d bound checks after an opening", open_checks));

    // Classes that close more often than their queue holds. Every class is
    // checked in every cycle after it opens, the busy ones included.
    $display("tb_gate_engine: bounds as classes open on lists of 100 to 300 ns entries");
    begin
      int n;
      int len;
      int unsigned checks_before;
      n = (Depth < 160) ? Depth : 160;
      checks_before = open_checks;
      for (int r = 0; r < 6; r++) begin
        int kind;
        kind = (r < 2) ? r : r - 1;
        len = (kind == 2 && Depth >= 320) ? 320 : n;
        $display("tb_gate_engine: busy list %0d of kind %0d, %0d entries", r, kind, len);
        write_dense_list(0, len, kind);
        cycle_ns = list_sum(0, len) + ((r == 2) ? 150 : 0);
        commit(0, len, boundary_after(0, lin + 40_000), cycle_ns, 0);
        wait_swap(0);
        run_ns(30_000);
        open_exempt = 8'h00;
        watch_open = 1'b1;
        run_ns(600_000);
        watch_open = 1'b0;
      end
      $display("tb_gate_engine: %0d bound checks after an opening of the busy lists",
               open_checks - checks_before);
      check(open_checks - checks_before > 50_000, $sformatf(
            "%0d bound checks after an opening of the busy lists", open_checks - checks_before));
    end

    // Windows that close more than 2^15 ns ahead. The walker passes them
    // with the rows still in flight when it takes an entry of 35 us or more.
    $display("tb_gate_engine: long entries between short ones");
    for (int r = 0; r < 2; r++) begin
      int n;
      int unsigned checks_before;
      n = (Depth < 12) ? Depth : 12;
      for (int j = 0; j < n; j++) begin
        write_entry(0, j, 16'($urandom),
                    ((j % 3) == 1) ? 35_000 + $urandom_range(150_000) : 150 + $urandom_range(2500),
                    GateSet);
      end
      cycle_ns = list_sum(0, n);
      commit(0, n, boundary_after(0, lin + 40_000), cycle_ns, 0);
      wait_swap(0);
      run_ns(30_000);
      checks_before = open_checks;
      probe_errors = 0;
      far_cycles = 0;
      open_exempt = 8'h00;
      watch_open = 1'b1;
      run_ns(2 * cycle_ns);
      watch_open = 1'b0;
      $display("tb_gate_engine: long entry list %0d, %0d bound checks after an opening, %0d wrong, %0d cycles with a far window",
               r, open_checks - checks_before, probe_errors, far_cycles);
      check(far_cycles > 100, $sformatf("%0d cycles with a far window in long entry list %0d", far_cycles, r));
    end

    // Long windows between busy classes. Class 1 changes at 40 entries of
    // 100 to 120 ns and then stays open for 15 to 16.5 us, again and again,
    // while class 0 changes at every entry (kind 5). Kind 6 has classes 0 and
    // 1 change at every entry and class 2 take the long windows. The lists
    // need 200 entries or more, which the small build does not hold.
    if (Depth >= 256) begin
      int unsigned checks_before;
      int len;
      len = (Depth < 320) ? Depth : 320;
      $display("tb_gate_engine: long windows next to classes that change at every entry");
      for (int r = 0; r < 4; r++) begin
        int kind;
        kind = 5 + (r % 2);
        $display("tb_gate_engine: probe list %0d of kind %0d, %0d entries", r, kind, len);
        checks_before = open_checks;
        probe_errors = 0;
        write_dense_list(0, len, kind);
        cycle_ns = list_sum(0, len);
        commit(0, len, boundary_after(0, lin + 40_000), cycle_ns, 0);
        wait_swap(0);
        run_ns(30_000);
        open_exempt = 8'h00;
        watch_open = 1'b1;
        run_ns(400_000);
        watch_open = 1'b0;
        $display("tb_gate_engine: probe list %0d, %0d bound checks after an opening, %0d wrong",
                 r, open_checks - checks_before, probe_errors);
        check(open_checks - checks_before > 20_000, $sformatf(
              "%0d bound checks after an opening of probe list %0d", open_checks - checks_before, r));
      end
    end else begin
      $display("tb_gate_engine: long windows next to busy classes not run, the depth of %0d entries is below 256",
               Depth);
    end

    check(bound_checks > 1000, $sformatf("%0d bound checks", bound_checks));
    check(short_checks > 1000, $sformatf("%0d bound checks in short windows", short_checks));
    check(readbacks > 3 * list_len, $sformatf("%0d admin read-backs", readbacks));
    $display("tb_gate_engine: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_gate_engine: failed");
    $finish;
  end

endmodule
