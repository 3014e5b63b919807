// Stream meters

module gft_psfp_meter
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type charge_t = gft_meter_charge_t,
    localparam int unsigned NumCtx = gft_num_ctx(CFG),
    localparam int unsigned Rows = CFG.num_streams,
    localparam int unsigned RowAddrW = $clog2(Rows)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    output logic                               init_done,
    // Header color, answered PsfpLatency cycles later
    input  logic                               color_valid,
    input  logic          [    RowAddrW-1:0]   color_stream,
    output logic                               color_used,
    output logic                               color_green,
    output logic                               color_yellow,
    // Row write from the table command
    input  logic                               cfg_valid,
    input  logic          [    RowAddrW-1:0]   cfg_stream,
    input  logic                               cfg_used,
    input  logic          [              31:0] cfg_cir,
    input  logic          [              23:0] cfg_cbs,
    input  logic          [              23:0] cfg_eir,
    input  logic          [              23:0] cfg_ebs,
    // Charges at frame ends, one per cycle at most
    input  logic          [      NumCtx-1:0]   charge_valid,
    output logic          [      NumCtx-1:0]   charge_ready,
    input  charge_t       [      NumCtx-1:0]   charge
);

  localparam int unsigned TimeW = 12;
  localparam int unsigned LevelW = 38;
  localparam int unsigned HalfW = 16;
  localparam int unsigned PartW = TimeW + HalfW;
  localparam int unsigned LowW = PartW + 2;
  localparam int unsigned TopW = 30;
  localparam int unsigned UnitsW = 32;
  localparam int unsigned CyclesPerUs = 80;
  localparam int unsigned SweepGap = 64;
  localparam int unsigned CtxIdxW = $clog2(NumCtx);

  typedef logic signed [LevelW-1:0] level_t;
  typedef logic signed [TopW-1:0] top_t;
  typedef logic signed [UnitsW-1:0] units_t;
  typedef logic signed [24:0] bytes_diff_t;

  typedef struct packed {
    logic        used;
    logic [31:0] cir;
    logic [23:0] cbs;
    logic [23:0] eir;
    logic [23:0] ebs;
  } cfg_t;

  typedef struct packed {
    cfg_t             cfg;
    level_t           committed;
    level_t           excess;
    logic [TimeW-1:0] time_us;
  } state_t;

  localparam int unsigned StateW = $bits(state_t);

  typedef enum logic [1:0] {
    OpSweep,
    OpCharge,
    OpInit
  } op_kind_e;

  typedef struct packed {
    logic               valid;
    op_kind_e           kind;
    logic [RowAddrW-1:0] stream;
    logic               yellow;
    logic [LenW-1:0]    len;
    logic [TimeW-1:0]   time_us;
    cfg_t               cfg;
  } op_t;

  // A level plus a fill less a charge, in two halves: bits 15:0 summed with
  // the low product, the rest left for the next stage
  typedef struct packed {
    logic signed [LowW-1:0]          low;
    logic [PartW-1:0]                high;
    logic signed [LevelW-HalfW-1:0] level_high;
    logic [7:0]                      charge_high;
  } split_t;

  // Start a level sum: both products of the elapsed time and the low half
  function automatic split_t split_fill(input level_t level, input logic [TimeW-1:0] elapsed,
                                        input logic [31:0] rate, input logic [LenW-1:0] bytes);
    split_t part;
    logic [23:0] charge_mb;
    logic [PartW-1:0] low_product;
    charge_mb = 24'(bytes) * 24'd8000;
    low_product = PartW'(elapsed) * PartW'(rate[15:0]);
    part.high = PartW'(elapsed) * PartW'(rate[31:16]);
    part.low = LowW'(level[HalfW-1:0]) + LowW'(low_product) - LowW'(charge_mb[HalfW-1:0]);
    part.level_high = level[LevelW-1:HalfW];
    part.charge_high = charge_mb[23:HalfW];
    return part;
  endfunction

  // Finish a level sum: bits 45:16, with bits 15:0 in part.low
  function automatic top_t split_top(input split_t part);
    return top_t'(part.level_high) + top_t'({1'b0, part.high}) - top_t'({1'b0, part.charge_high})
           + top_t'(part.low >>> HalfW);
  endfunction

  // Clear every row after reset
  logic [RowAddrW:0] clear_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_count <= '0;
    end else if (!init_done) begin
      clear_count <= clear_count + 1'b1;
    end
  end

  assign init_done = clear_count[RowAddrW];

  // Count microseconds
  logic [6:0] prescale;
  logic [TimeW-1:0] time_us;
  logic [TimeW-1:0] time_us_next;

  assign time_us_next = (32'(prescale) == CyclesPerUs - 1) ? time_us + 1'b1 : time_us;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale <= '0;
      time_us  <= '0;
    end else begin
      prescale <= (32'(prescale) == CyclesPerUs - 1) ? '0 : prescale + 1'b1;
      time_us  <= time_us_next;
    end
  end

  // State RAM, one row per stream
  logic ram_we;
  logic [RowAddrW-1:0] ram_waddr;
  state_t ram_wdata;
  logic ram_re;
  logic [RowAddrW-1:0] ram_raddr;
  state_t ram_rdata;

  gft_ram_2p #(
      .Depth(Rows),
      .Width(StateW)
  ) u_state (
      .clk  (clk),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // Ask for a refresh sweep step every SweepGap cycles
  logic [5:0] sweep_timer;
  logic sweep_due;
  logic [RowAddrW-1:0] sweep_row;
  logic sweep_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_timer <= '0;
      sweep_due   <= 1'b0;
      sweep_row   <= '0;
    end else begin
      sweep_timer <= sweep_timer + 1'b1;
      if (sweep_take) begin
        sweep_due <= 1'b0;
        sweep_row <= (32'(sweep_row) == Rows - 1) ? '0 : sweep_row + 1'b1;
      end else if (32'(sweep_timer) == SweepGap - 1) begin
        sweep_due <= 1'b1;
      end
    end
  end

  // Pick one charge round-robin
  logic [CtxIdxW-1:0] rr_next;
  logic charge_any;
  logic [CtxIdxW-1:0] charge_pick;
  logic [2*NumCtx-1:0] charge_twice;
  logic [NumCtx-1:0] charge_turned;
  charge_t picked_charge;

  // Rotate the requests so that bit 0 is the context after the last winner
  assign charge_twice = {charge_valid, charge_valid};
  assign charge_turned = NumCtx'(charge_twice >> rr_next);

  always_comb begin
    charge_any  = 1'b0;
    charge_pick = '0;
    for (int offset = NumCtx - 1; offset >= 0; offset--) begin
      int unsigned ctx;
      ctx = 32'(rr_next) + 32'(offset);
      if (ctx >= NumCtx) ctx = ctx - NumCtx;
      if (charge_turned[offset]) begin
        charge_any  = 1'b1;
        charge_pick = CtxIdxW'(ctx);
      end
    end
  end

  // Select the picked_charge charge
  always_comb begin
    picked_charge = '0;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (32'(charge_pick) == ctx) picked_charge = charge[ctx];
    end
  end

  // Pipeline registers of the read-modify-write, written back from op4
  op_t op1;
  op_t op2;
  op_t op3;
  // The length and color are spent by stage 2
  /* verilator lint_off UNUSEDSIGNAL */
  op_t op4;
  /* verilator lint_on UNUSEDSIGNAL */

  // Hold back a charge or sweep step while an operation on its row is in
  // the pipeline, so every read finds the row written and no level is
  // passed between stages
  logic [RowAddrW-1:0] charge_row;
  logic charge_busy;
  logic sweep_busy;

  logic [3:0] stage_valid;
  logic [3:0][RowAddrW-1:0] stage_row;

  function automatic logic row_in_flight(input logic [RowAddrW-1:0] row, input logic [3:0] valid,
                                         input logic [3:0][RowAddrW-1:0] rows);
    logic found;
    found = 1'b0;
    for (int stage = 0; stage < 4; stage++) begin
      if (valid[stage] && rows[stage] == row) found = 1'b1;
    end
    return found;
  endfunction

  assign stage_valid = {op4.valid, op3.valid, op2.valid, op1.valid};
  assign stage_row   = {op4.stream, op3.stream, op2.stream, op1.stream};
  assign charge_row  = RowAddrW'(picked_charge.stream);
  assign charge_busy = row_in_flight(charge_row, stage_valid, stage_row);
  assign sweep_busy  = row_in_flight(sweep_row, stage_valid, stage_row);

  // Choose the operation entering the pipeline: a row write, a charge, a
  // sweep step. Headers own the read port in their cycle.
  op_t op_in;
  logic charge_take;

  always_comb begin
    op_in = '0;
    op_in.time_us = time_us;
    charge_take = 1'b0;
    sweep_take = 1'b0;
    if (!init_done) begin
      op_in.valid  = 1'b1;
      op_in.kind   = OpInit;
      op_in.stream = clear_count[RowAddrW-1:0];
    end else if (cfg_valid) begin
      op_in.valid = 1'b1;
      op_in.kind = OpInit;
      op_in.stream = cfg_stream;
      op_in.cfg = '{used: cfg_used, cir: cfg_cir, cbs: cfg_cbs, eir: cfg_eir, ebs: cfg_ebs};
    end else if (!color_valid && charge_any && !charge_busy) begin
      op_in.valid  = 1'b1;
      op_in.kind   = OpCharge;
      op_in.stream = charge_row;
      op_in.yellow = picked_charge.yellow;
      op_in.len    = picked_charge.len;
      charge_take  = 1'b1;
    end else if (!color_valid && !charge_any && sweep_due && !sweep_busy) begin
      op_in.valid = 1'b1;
      op_in.kind = OpSweep;
      op_in.stream = sweep_row;
      sweep_take = 1'b1;
    end
  end

  always_comb begin
    charge_ready = '0;
    if (charge_take) charge_ready[charge_pick] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_next <= '0;
    end else if (charge_take) begin
      rr_next <= (32'(charge_pick) == NumCtx - 1) ? '0 : charge_pick + 1'b1;
    end
  end

  // Read port: a header or the charge or sweep step that may enter. The
  // pins do not wait for the row compare, so a held-back charge reads in
  // vain and a sweep step waits behind it. A header that reads the row
  // being written takes its value from the write instead, and one that
  // reads a row write a stage ahead of its write takes the new row, to keep
  // a row write seen by headers three cycles after it.
  logic op_reads;
  logic [RowAddrW-1:0] read_row;
  logic read_hits_write;
  logic read_hits_init;

  assign op_reads = init_done && !cfg_valid && (charge_any || sweep_due);
  assign read_row = color_valid ? color_stream : charge_any ? charge_row : sweep_row;
  assign read_hits_write = ram_we && (ram_waddr == read_row);
  assign read_hits_init = op3.valid && (op3.kind == OpInit) && (op3.stream == read_row);
  assign ram_re = (color_valid || op_reads) && !read_hits_write && !read_hits_init;
  assign ram_raddr = read_row;

  // Stage 1: elapsed time since the stored update
  logic [TimeW-1:0] elapsed2;
  level_t committed2;
  level_t excess2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op1 <= '0;
      op2 <= '0;
      op3 <= '0;
      op4 <= '0;
    end else begin
      op1 <= op_in;
      op2 <= op1;
      if (op1.kind != OpInit) op2.cfg <= ram_rdata.cfg;
      op3 <= op2;
      op4 <= op3;
    end
  end

  always_ff @(posedge clk) begin
    elapsed2   <= op1.time_us - ram_rdata.time_us;
    committed2 <= ram_rdata.committed;
    excess2    <= ram_rdata.excess;
  end

  // Stage 2: products of the elapsed time, the charge taken from its bucket
  logic [LenW-1:0] charge_committed2;
  logic [LenW-1:0] charge_excess2;
  split_t split_committed3;
  split_t split_excess3;
  bytes_diff_t room_committed3;
  bytes_diff_t room_excess3;

  always_comb begin
    charge_committed2 = '0;
    charge_excess2 = '0;
    if (op2.kind == OpCharge) begin
      if (op2.yellow) charge_excess2 = op2.len;
      else charge_committed2 = op2.len;
    end
  end

  always_ff @(posedge clk) begin
    split_committed3 <= split_fill(committed2, elapsed2, op2.cfg.cir, charge_committed2);
    split_excess3 <= split_fill(excess2, elapsed2, 32'(op2.cfg.eir), charge_excess2);
    room_committed3 <= bytes_diff_t'({1'b0, op2.cfg.cbs}) - bytes_diff_t'(charge_committed2);
    room_excess3 <= bytes_diff_t'({1'b0, op2.cfg.ebs}) - bytes_diff_t'(charge_excess2);
  end

  // Stage 3: the upper bits of each sum, and the limit less the charge in
  // units of 64 millibits (8,000 = 125 x 64)
  top_t top_committed4;
  top_t top_excess4;
  logic [HalfW-1:0] low_committed4;
  logic [HalfW-1:0] low_excess4;
  units_t cap_committed3;
  units_t cap_excess3;
  units_t cap_committed4;
  units_t cap_excess4;

  assign cap_committed3 = units_t'(room_committed3) * units_t'(125);
  assign cap_excess3 = units_t'(room_excess3) * units_t'(125);

  always_ff @(posedge clk) begin
    top_committed4 <= split_top(split_committed3);
    top_excess4 <= split_top(split_excess3);
    low_committed4 <= split_committed3.low[HalfW-1:0];
    low_excess4 <= split_excess3.low[HalfW-1:0];
    cap_committed4 <= cap_committed3;
    cap_excess4 <= cap_excess3;
  end

  // Stage 4: limit the filled and charged level and write the row back.
  // Filling up to the limit and then charging equals charging and then
  // limiting to the limit less the charge.
  function automatic level_t capped(input top_t top, input logic [HalfW-1:0] low,
                                    input units_t cap);
    top_t cap_top;
    logic [HalfW-1:0] cap_low;
    logic over;
    cap_top = top_t'(cap >>> (HalfW - 6));
    cap_low = {cap[HalfW-7:0], 6'b0};
    over = (top > cap_top) || ((top == cap_top) && (low > cap_low));
    return over ? level_t'({cap, 6'b0}) : level_t'({top, low});
  endfunction

  always_comb begin
    ram_we = op4.valid;
    ram_waddr = op4.stream;
    ram_wdata.cfg = op4.cfg;
    ram_wdata.time_us = op4.time_us;
    if (op4.kind == OpInit) begin
      ram_wdata.committed = level_t'({cap_committed4, 6'b0});
      ram_wdata.excess = level_t'({cap_excess4, 6'b0});
    end else begin
      ram_wdata.committed = capped(top_committed4, low_committed4, cap_committed4);
      ram_wdata.excess = capped(top_excess4, low_excess4, cap_excess4);
    end
  end

  // Header color: the state as stored, filled to now without a write
  logic color1;
  logic color2;
  logic color3;
  logic color_hit1;
  state_t color_bypass1;
  state_t color_state1;
  logic [TimeW-1:0] color_elapsed2;
  logic [31:0] color_cir2;
  logic [23:0] color_eir2;
  level_t color_committed2;
  level_t color_excess2;
  logic color_has_cbs2;
  logic color_has_ebs2;
  logic color_used2;
  split_t color_split_committed3;
  split_t color_split_excess3;
  logic color_has_cbs3;
  logic color_has_ebs3;
  logic color_used3;
  top_t color_top_committed;
  top_t color_top_excess;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      color1 <= 1'b0;
      color2 <= 1'b0;
      color3 <= 1'b0;
    end else begin
      color1 <= color_valid;
      color2 <= color1;
      color3 <= color2;
    end
  end

  // Subtract the time of the next cycle, in which the products are formed
  assign color_state1 = color_hit1 ? color_bypass1 : ram_rdata;

  always_ff @(posedge clk) begin
    color_hit1 <= color_valid && (read_hits_write || read_hits_init);
    if (read_hits_init) begin
      color_bypass1 <= '{cfg: op3.cfg, committed: level_t'({cap_committed3, 6'b0}),
                         excess: level_t'({cap_excess3, 6'b0}), time_us: op3.time_us};
    end else begin
      color_bypass1 <= ram_wdata;
    end
    color_elapsed2 <= time_us_next - color_state1.time_us;
    color_cir2 <= color_state1.cfg.cir;
    color_eir2 <= color_state1.cfg.eir;
    color_committed2 <= color_state1.committed;
    color_excess2 <= color_state1.excess;
    color_has_cbs2 <= (color_state1.cfg.cbs != '0);
    color_has_ebs2 <= (color_state1.cfg.ebs != '0);
    color_used2 <= color_state1.cfg.used;
    color_split_committed3 <= split_fill(color_committed2, color_elapsed2, color_cir2, '0);
    color_split_excess3 <= split_fill(color_excess2, color_elapsed2, 32'(color_eir2), '0);
    color_has_cbs3 <= color_has_cbs2;
    color_has_ebs3 <= color_has_ebs2;
    color_used3 <= color_used2;
  end

  assign color_top_committed = split_top(color_split_committed3);
  assign color_top_excess = split_top(color_split_excess3);

  // A level is above 0 when its upper bits are, or are 0 with low bits set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      color_used   <= 1'b0;
      color_green  <= 1'b0;
      color_yellow <= 1'b0;
    end else begin
      color_used   <= color3 && color_used3;
      color_green  <= color_has_cbs3 && ((color_top_committed > 0) ||
                      ((color_top_committed == 0) && (color_split_committed3.low[HalfW-1:0] != '0)));
      color_yellow <= color_has_ebs3 && ((color_top_excess > 0) ||
                      ((color_top_excess == 0) && (color_split_excess3.low[HalfW-1:0] != '0)));
    end
  end

`ifndef SYNTHESIS
  // The sweep keeps every row within half the time range
  elapsed_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      op2.valid && (op2.kind != OpInit) |-> !elapsed2[TimeW-1])
  else $error("gft_psfp_meter: row %0d not refreshed for %0d us", op2.stream, elapsed2);

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_charge_check
    charge_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        charge_valid[ctx] && !charge_ready[ctx] |=> charge_valid[ctx]
        && $stable(charge[ctx].stream) && $stable(charge[ctx].len))
    else $error("gft_psfp_meter: charge of context %0d withdrawn", ctx);
  end

  one_charge_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(charge_ready));

  level_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_we |-> (ram_wdata.committed > -(level_t'(1) <<< (LevelW - 3)))
      && (ram_wdata.excess > -(level_t'(1) <<< (LevelW - 3))))
  else $error("gft_psfp_meter: level of row %0d far below zero", ram_waddr);

  // Every read finds its row written back
  no_row_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      op1.valid && (op1.kind != OpInit) |-> !row_in_flight(op1.stream, {1'b0, stage_valid[3:1]},
                                                           {RowAddrW'(0), stage_row[3:1]}))
  else $error("gft_psfp_meter: row %0d read while an update is in flight", op1.stream);

  no_color_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) color_valid |-> init_done);
`endif

endmodule
