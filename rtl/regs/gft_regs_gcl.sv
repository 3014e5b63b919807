// Gate control list registers

module gft_regs_gcl
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type req_t = gft_reg_req_t,
    parameter type rsp_t = gft_reg_rsp_t,
    parameter type gcl_write_t = gft_gcl_write_t,
    parameter type gcl_entry_t = gft_gcl_entry_t,
    parameter type commit_t = gft_commit_t,
    parameter type commit_status_t = gft_commit_status_t,
    parameter type gate_status_t = gft_gate_status_t,
    localparam int unsigned NumEngines = CFG.num_ports + 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            req_valid,
    input  req_t                            req,
    output logic                            rsp_valid,
    output rsp_t                            rsp,
    output logic           [NumEngines-1:0] gcl_wr_valid,
    input  logic           [NumEngines-1:0] gcl_wr_ready,
    output gcl_write_t                      gcl_wr       [NumEngines],
    output logic           [NumEngines-1:0] gcl_rd_valid,
    output logic           [   GclIdxW-1:0] gcl_rd_idx,
    input  logic           [NumEngines-1:0] gcl_rd_rsp_valid,
    input  gcl_entry_t                      gcl_rd_entry [NumEngines],
    output logic                            commit_valid,
    input  logic                            commit_ready,
    output logic           [     PortW-1:0] commit_engine,
    output commit_t                         commit,
    input  commit_status_t                  commit_status[NumEngines],
    // Only the gate bits and the hold are shown
    /* verilator lint_off UNUSEDSIGNAL */
    input  gate_status_t                    gate_status  [NumEngines],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [NumEngines-1:0] swap_event
);

  localparam int unsigned Depth = CFG.gcl_depth;
  localparam int unsigned NsPerSecond = 1_000_000_000;
  localparam int unsigned EngineW = $clog2(NumEngines);

  // Admin parameters of one engine
  typedef struct packed {
    logic [GclIdxW:0] len;
    logic [47:0]      base_sec;
    logic [29:0]      base_ns;
    logic [31:0]      cycle_ns;
    logic [31:0]      ext_ns;
  } params_t;

  localparam int unsigned ParamW = $bits(params_t);
  localparam int unsigned RamAddrW = (NumEngines > 1) ? $clog2(NumEngines) : 1;

  // Addresses
  localparam logic [15:0] AddrSel = 16'h0200;
  localparam logic [15:0] AddrIndex = 16'h0204;
  localparam logic [15:0] AddrGates = 16'h0208;
  localparam logic [15:0] AddrInterval = 16'h020c;
  localparam logic [15:0] AddrWrite = 16'h0210;
  localparam logic [15:0] AddrRead = 16'h0214;
  localparam logic [15:0] EngineBase = 16'h0400;
  localparam logic [15:0] EngineEnd = 16'(32'h0400 + 32'h40 * NumEngines);

  localparam logic [5:0] OffLen = 6'h00;
  localparam logic [5:0] OffBaseSecLo = 6'h04;
  localparam logic [5:0] OffBaseSecHi = 6'h08;
  localparam logic [5:0] OffBaseNs = 6'h0c;
  localparam logic [5:0] OffCycle = 6'h10;
  localparam logic [5:0] OffExt = 6'h14;
  localparam logic [5:0] OffCommit = 6'h18;
  localparam logic [5:0] OffStatus = 6'h1c;
  localparam logic [5:0] OffSwapSecLo = 6'h20;
  localparam logic [5:0] OffSwapSecHi = 6'h24;
  localparam logic [5:0] OffSwapNs = 6'h28;
  localparam logic [5:0] OffGateState = 6'h2c;

  typedef enum logic [2:0] {
    StIdle,
    StDecode,
    StRamWait,
    StRamUse,
    StGclWait,
    StHandWait,
    StGclRead
  } state_e;

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  state_e state;
  logic req_pending;
  req_t req_q;
  logic [31:0] wmask;
  logic [31:0] wbits;

  // Window registers
  logic [EngineW-1:0] sel;
  logic [GclIdxW-1:0] index;
  logic [MaxGates-1:0] gates;
  logic [31:0] interval;
  logic [1:0] write_op;

  // Engine state
  logic [NumEngines-1:0] admin_written;
  logic [NumEngines-1:0] queued;
  logic [NumEngines-1:0] handed;
  logic [NumEngines-1:0] holding;
  logic [NumEngines-1:0] pending;
  logic [NumEngines-1:0] active;
  logic [NumEngines-1:0] swapped_seen;
  logic [NumEngines-1:0] status_pending;
  logic [NumEngines-1:0] status_swapped;
  logic [NumEngines-1:0] lists_clear;
  logic [EngineW-1:0] hand_engine;
  logic [EngineW-1:0] next_hand;

  // Admin rows that software writes, and the rows copied at each commit
  logic admin_req;
  logic admin_we;
  logic snap_req;
  logic snap_we;
  logic [RamAddrW-1:0] ram_addr;
  params_t admin_wdata;
  params_t admin_rdata;
  params_t snap_rdata;
  params_t ram_q;
  params_t old_params;
  params_t new_params;

  gft_ram_1p #(
      .Depth(NumEngines),
      .Width(ParamW)
  ) u_admin (
      .clk  (clk),
      .req  (admin_req),
      .we   (admin_we),
      .addr (ram_addr),
      .wdata(admin_wdata),
      .rdata(admin_rdata)
  );

  gft_ram_1p #(
      .Depth(NumEngines),
      .Width(ParamW)
  ) u_snapshot (
      .clk  (clk),
      .req  (snap_req),
      .we   (snap_we),
      .addr (ram_addr),
      .wdata(old_params),
      .rdata(snap_rdata)
  );

  // Decode the held request
  logic in_window;
  logic in_engine;
  logic [15:0] engine_offset;
  logic [EngineW-1:0] engine;
  logic [5:0] offset;
  logic full_write;
  logic param_reg;
  logic commit_write;

  assign wmask = byte_mask(req_q.strb);
  assign wbits = req_q.wdata & wmask;
  assign full_write = (req_q.strb == 4'b1111);
  assign in_window = (req_q.addr >= AddrSel && req_q.addr <= AddrRead);
  assign in_engine = (req_q.addr >= EngineBase && req_q.addr < EngineEnd);
  assign engine_offset = req_q.addr - EngineBase;
  assign engine = in_engine ? EngineW'(engine_offset >> 6) : '0;
  assign offset = req_q.addr[5:0];
  assign param_reg = in_engine && (offset <= OffExt);

  for (genvar e = 0; e < NumEngines; e++) begin : g_status
    assign status_pending[e] = commit_status[e].pending;
    assign status_swapped[e] = commit_status[e].swapped;
    assign holding[e] = commit_valid && (32'(commit_engine) == e);
  end

  assign pending = queued | holding | handed | status_pending;

  // Select the addressed engine by a loop, because the count of engines is not a power of two
  logic sel_pending;
  logic sel_active;
  logic sel_swapped;
  logic sel_waiting;
  logic sel_written;
  logic sel_clear;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the swap time, the gate bits and the hold are read
  commit_status_t sel_commit;
  gate_status_t sel_gate;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    sel_pending = 1'b0;
    sel_active = 1'b0;
    sel_swapped = 1'b0;
    sel_waiting = 1'b0;
    sel_written = 1'b0;
    sel_clear = 1'b0;
    sel_commit = '0;
    sel_gate = '0;
    for (int unsigned e = 0; e < NumEngines; e++) begin
      if (32'(engine) == e) begin
        sel_pending = pending[e];
        sel_active = active[e];
        sel_swapped = status_swapped[e];
        sel_waiting = queued[e] || holding[e] || handed[e];
        sel_written = admin_written[e];
        sel_clear = lists_clear[e];
        sel_commit = commit_status[e];
        sel_gate = gate_status[e];
      end
    end
  end

  assign commit_write = in_engine && (offset == OffCommit) && req_q.write && full_write &&
      req_q.wdata[0] && !sel_pending;

  // Hold a commit until its engine has cleared its lists after reset
  // An engine keeps gcl_wr_ready low until then and raises it in the first
  // cycle after, because no list can run yet to hold it low.
  logic commit_hold;

  assign commit_hold = in_engine && (offset == OffCommit) && req_q.write && !sel_clear;

  // Select the engine of the list window the same way
  logic window_pending;
  logic window_rd_valid;
  gcl_entry_t window_rd_entry;

  always_comb begin
    window_pending = 1'b0;
    window_rd_valid = 1'b0;
    window_rd_entry = '0;
    for (int unsigned e = 0; e < NumEngines; e++) begin
      if (32'(sel) == e) begin
        window_pending = pending[e];
        window_rd_valid = gcl_rd_rsp_valid[e];
        window_rd_entry = gcl_rd_entry[e];
      end
    end
  end

  // Answer everything that needs no RAM access
  logic [31:0] direct_rdata;
  logic direct_err;
  logic gcl_start;
  logic gcl_read_start;
  logic [31:0] merged;

  always_comb begin
    direct_rdata = 32'h0;
    direct_err = 1'b0;
    gcl_start = 1'b0;
    gcl_read_start = 1'b0;
    unique case (req_q.addr)
      AddrSel: direct_rdata = 32'(sel);
      AddrIndex: direct_rdata = 32'(index);
      AddrGates: direct_rdata = 32'(gates);
      AddrInterval: direct_rdata = interval;
      AddrWrite: direct_rdata = 32'(write_op);
      default: ;
    endcase
    merged = (direct_rdata & ~wmask) | wbits;
    if (in_window) begin
      unique case (req_q.addr)
        AddrSel: direct_err = req_q.write && (32'(merged[4:0]) >= NumEngines);
        AddrIndex: direct_err = req_q.write && (32'(merged[9:0]) >= Depth);
        AddrGates, AddrInterval: ;
        AddrWrite: begin
          direct_err = req_q.write && (!full_write || req_q.wdata[1:0] == 2'd3 || window_pending);
          gcl_start  = req_q.write && !direct_err;
        end
        AddrRead: begin
          direct_err = req_q.write && !full_write;
          gcl_read_start = req_q.write && !direct_err && req_q.wdata[0];
        end
        default: direct_err = 1'b1;
      endcase
    end else if (in_engine) begin
      unique case (offset)
        OffCommit: begin
          direct_rdata = 32'h0;
          direct_err   = req_q.write && (!full_write || (req_q.wdata[0] && sel_pending));
        end
        OffStatus: begin
          direct_rdata = {
            29'd0,
            sel_active || sel_swapped,
            sel_swapped && !sel_waiting,
            sel_pending
          };
          direct_err = req_q.write;
        end
        OffSwapSecLo: begin
          direct_rdata = sel_commit.swap_time.sec[31:0];
          direct_err   = req_q.write;
        end
        OffSwapSecHi: begin
          direct_rdata = {16'd0, sel_commit.swap_time.sec[47:32]};
          direct_err   = req_q.write;
        end
        OffSwapNs: begin
          direct_rdata = {2'd0, sel_commit.swap_time.ns};
          direct_err   = req_q.write;
        end
        OffGateState: begin
          direct_rdata = {15'd0, sel_gate.hold, sel_gate.open};
          direct_err   = req_q.write;
        end
        default: direct_err = !param_reg;
      endcase
    end else begin
      direct_err = 1'b1;
    end
  end

  // Merge a parameter write into the stored row
  logic [31:0] param_rdata;
  logic [31:0] merged_param;
  logic param_err;

  always_comb begin
    old_params  = sel_written ? ram_q : '0;
    new_params  = old_params;
    param_rdata = 32'h0;
    unique case (offset)
      OffLen: param_rdata = 32'(old_params.len);
      OffBaseSecLo: param_rdata = old_params.base_sec[31:0];
      OffBaseSecHi: param_rdata = {16'd0, old_params.base_sec[47:32]};
      OffBaseNs: param_rdata = {2'd0, old_params.base_ns};
      OffCycle: param_rdata = old_params.cycle_ns;
      OffExt: param_rdata = old_params.ext_ns;
      default: ;
    endcase
    merged_param = (param_rdata & ~wmask) | wbits;
    unique case (offset)
      OffLen: new_params.len = merged_param[GclIdxW:0];
      OffBaseSecLo: new_params.base_sec[31:0] = merged_param;
      OffBaseSecHi: new_params.base_sec[47:32] = merged_param[15:0];
      OffBaseNs: new_params.base_ns = merged_param[29:0];
      OffCycle: new_params.cycle_ns = merged_param;
      OffExt: new_params.ext_ns = merged_param;
      default: ;
    endcase
    if (offset == OffCommit) begin
      param_err = (old_params.len == '0) || (32'(old_params.len) > Depth) ||
          (old_params.cycle_ns == '0) || (old_params.ext_ns >= old_params.cycle_ns);
    end else begin
      param_err = req_q.write && (offset == OffBaseNs) && (32'(merged_param[29:0]) >= NsPerSecond);
    end
  end

  // Pick the lowest engine with a queued commit
  always_comb begin
    next_hand = '0;
    for (int e = NumEngines - 1; e >= 0; e--) begin
      if (queued[e]) next_hand = EngineW'(e);
    end
  end

  // Drive the RAMs from the state
  always_comb begin
    admin_req = 1'b0;
    admin_we = 1'b0;
    snap_req = 1'b0;
    snap_we = 1'b0;
    ram_addr = RamAddrW'(engine);
    admin_wdata = new_params;
    unique case (state)
      StIdle: begin
        if (!req_pending && !commit_valid && queued != '0) begin
          snap_req = 1'b1;
          ram_addr = RamAddrW'(next_hand);
        end
      end
      StDecode: begin
        admin_req = (param_reg || commit_write) && !commit_hold;
      end
      StRamUse: begin
        if (offset == OffCommit) begin
          snap_req = !param_err;
          snap_we  = 1'b1;
        end else begin
          admin_req = req_q.write && !param_err;
          admin_we  = 1'b1;
        end
      end
      default: ;
    endcase
  end

  // Step through one access or one commit hand-off
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= StIdle;
      req_pending <= 1'b0;
      rsp_valid <= 1'b0;
      rsp <= '0;
      sel <= '0;
      index <= '0;
      gates <= '0;
      interval <= '0;
      write_op <= '0;
      gcl_wr_valid <= '0;
      gcl_rd_valid <= '0;
      admin_written <= '0;
      queued <= '0;
      handed <= '0;
      active <= '0;
      swapped_seen <= '0;
      lists_clear <= '0;
      hand_engine <= '0;
      commit_valid <= 1'b0;
      commit_engine <= '0;
    end else begin
      rsp_valid <= 1'b0;
      if (req_valid) begin
        req_pending <= 1'b1;
      end

      swapped_seen <= status_swapped;
      lists_clear <= lists_clear | gcl_wr_ready;
      active <= active | status_swapped;
      handed <= handed & ~status_pending & ~swap_event;

      if (commit_valid && commit_ready) begin
        commit_valid <= 1'b0;
        handed[EngineW'(commit_engine)] <= 1'b1;
      end

      unique case (state)
        StIdle: begin
          if (req_pending) begin
            req_pending <= req_valid;
            state <= StDecode;
          end else if (snap_req) begin
            hand_engine <= next_hand;
            state <= StHandWait;
          end
        end

        StDecode: begin
          if (commit_hold) begin
            state <= StDecode;
          end else if (admin_req) begin
            state <= StRamWait;
          end else begin
            rsp_valid <= 1'b1;
            rsp.err <= direct_err;
            rsp.rdata <= (direct_err || req_q.write) ? 32'h0 : direct_rdata;
            state <= StIdle;
            if (req_q.write && !direct_err) begin
              unique case (req_q.addr)
                AddrSel: sel <= merged[EngineW-1:0];
                AddrIndex: index <= merged[GclIdxW-1:0];
                AddrGates: gates <= merged[MaxGates-1:0];
                AddrInterval: interval <= merged;
                AddrWrite: write_op <= req_q.wdata[1:0];
                default: ;
              endcase
            end
            if (gcl_start) begin
              rsp_valid <= 1'b0;
              gcl_wr_valid[sel] <= 1'b1;
              state <= StGclWait;
            end
            if (gcl_read_start) begin
              rsp_valid <= 1'b0;
              gcl_rd_valid[sel] <= 1'b1;
              state <= StGclRead;
            end
          end
        end

        StRamWait: begin
          state <= StRamUse;
        end

        StRamUse: begin
          rsp_valid <= 1'b1;
          rsp.err <= param_err;
          rsp.rdata <= (param_err || req_q.write) ? 32'h0 : param_rdata;
          state <= StIdle;
          if (!param_err && req_q.write) begin
            if (offset == OffCommit) begin
              queued[engine] <= 1'b1;
            end else begin
              admin_written[engine] <= 1'b1;
            end
          end
        end

        StGclWait: begin
          if ((gcl_wr_valid & gcl_wr_ready) != '0) begin
            gcl_wr_valid <= '0;
            index <= (32'(index) == Depth - 1) ? '0 : index + 1'b1;
            rsp_valid <= 1'b1;
            rsp.err <= 1'b0;
            rsp.rdata <= 32'h0;
            state <= StIdle;
          end
        end

        // Load the admin entry into the window, as a write would take it
        StGclRead: begin
          gcl_rd_valid <= '0;
          if (window_rd_valid) begin
            gates <= window_rd_entry.gates;
            interval <= window_rd_entry.interval_ns;
            write_op <= 2'(window_rd_entry.op);
            index <= (32'(index) == Depth - 1) ? '0 : index + 1'b1;
            rsp_valid <= 1'b1;
            rsp.err <= 1'b0;
            rsp.rdata <= 32'h0;
            state <= StIdle;
          end
        end

        StHandWait: begin
          commit_valid <= 1'b1;
          commit_engine <= PortW'(hand_engine);
          queued[hand_engine] <= 1'b0;
          state <= StIdle;
        end

        default: state <= StIdle;
      endcase
    end
  end

  assign swap_event = status_swapped & ~swapped_seen;

  // Keep the request and a copy of each RAM read
  always_ff @(posedge clk) begin
    if (req_valid) begin
      req_q <= req;
    end
    if (state == StRamWait) begin
      ram_q <= admin_rdata;
    end
    if (state == StHandWait) begin
      commit.base.sec <= snap_rdata.base_sec;
      commit.base.ns <= snap_rdata.base_ns;
      commit.cycle_ns <= snap_rdata.cycle_ns;
      commit.ext_ns <= snap_rdata.ext_ns;
      commit.len <= snap_rdata.len;
    end
  end

  assign gcl_rd_idx = index;

  // Admin entry write, the same for every engine
  for (genvar e = 0; e < NumEngines; e++) begin : g_gcl_wr
    always_comb begin
      gcl_wr[e] = '0;
      gcl_wr[e].idx = index;
      gcl_wr[e].entry.op = gft_gate_op_e'(write_op);
      gcl_wr[e].entry.gates = gates;
      gcl_wr[e].entry.interval_ns = interval;
    end
  end

`ifndef SYNTHESIS
  localparam int unsigned GclWaitCycles = 2048;
  logic [11:0] wait_cycles;

  // Count the cycles an admin write waits for its engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_cycles <= '0;
    end else if (state == StGclWait) begin
      wait_cycles <= wait_cycles + 1'b1;
    end else begin
      wait_cycles <= '0;
    end
  end

  gcl_write_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_cycles) <= GclWaitCycles)
  else
    $error(
        "gft_regs_gcl: engine %0d took over %0d cycles to take an admin write", sel, GclWaitCycles
    );

  localparam int unsigned ClearCycles = 2 * Depth + 2;
  logic [11:0] reset_age;

  // Count the cycles since reset, up to the end of every engine's clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_age <= '0;
    end else if (32'(reset_age) <= ClearCycles) begin
      reset_age <= reset_age + 1'b1;
    end
  end

  commit_hold_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == StDecode && commit_hold) |-> 32'(reset_age) <= ClearCycles)
  else $error("gft_regs_gcl: engine %0d still clearing its lists %0d cycles after reset", engine,
              reset_age);

  one_gcl_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gcl_rd_valid));

  read_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (gcl_rd_valid != '0) |=> (gcl_rd_valid == '0));

  one_gcl_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gcl_wr_valid));

  commit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (commit_valid && !commit_ready) |=> (commit_valid && $stable(
      commit_engine
  ) && $stable(
      commit
  )));

  one_commit_per_engine :
  assert property (@(posedge clk) disable iff (!rst_n) (queued & holding) == '0);
`endif

endmodule
