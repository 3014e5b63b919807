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
  localparam int unsigned FillW = TimeW + 32;
  localparam int unsigned SumW = FillW + 2;
  localparam int unsigned CyclesPerUs = 80;
  localparam int unsigned SweepGap = 64;
  localparam int unsigned CtxIdxW = $clog2(NumCtx);

  typedef logic signed [LevelW-1:0] level_t;
  typedef logic signed [SumW-1:0] sum_t;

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

  // Multiply by 8,000 millibits per byte with shifts
  function automatic logic [LevelW-1:0] millibits(input logic [23:0] bytes);
    logic [LevelW-1:0] wide;
    wide = LevelW'(bytes);
    return (wide << 13) - (wide << 7) - (wide << 6);
  endfunction

  // Fill a level over the elapsed time and limit it
  function automatic level_t fill_level(input level_t level, input logic [FillW-1:0] fill,
                                        input logic [LevelW-1:0] limit);
    sum_t sum;
    sum = sum_t'(level) + sum_t'({1'b0, fill});
    return (sum > sum_t'({1'b0, limit})) ? level_t'(limit) : level_t'(sum);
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale <= '0;
      time_us  <= '0;
    end else if (32'(prescale) == CyclesPerUs - 1) begin
      prescale <= '0;
      time_us  <= time_us + 1'b1;
    end else begin
      prescale <= prescale + 1'b1;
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

  always_comb begin
    charge_any  = 1'b0;
    charge_pick = '0;
    for (int offset = NumCtx - 1; offset >= 0; offset--) begin
      int unsigned ctx;
      ctx = 32'(rr_next) + 32'(offset);
      if (ctx >= NumCtx) ctx = ctx - NumCtx;
      if (charge_valid[ctx]) begin
        charge_any  = 1'b1;
        charge_pick = CtxIdxW'(ctx);
      end
    end
  end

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
    end else if (!color_valid && charge_any) begin
      op_in.valid  = 1'b1;
      op_in.kind   = OpCharge;
      op_in.stream = RowAddrW'(charge[charge_pick].stream);
      op_in.yellow = charge[charge_pick].yellow;
      op_in.len    = charge[charge_pick].len;
      charge_take  = 1'b1;
    end else if (!color_valid && sweep_due) begin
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

  // Read port: a header or the entering operation, never the row being
  // written, whose value is taken from the write instead
  logic op_reads;
  logic [RowAddrW-1:0] read_row;
  logic read_hits_write;

  assign op_reads = op_in.valid && (op_in.kind != OpInit);
  assign read_row = color_valid ? color_stream : op_in.stream;
  assign read_hits_write = ram_we && (ram_waddr == read_row);
  assign ram_re = (color_valid || op_reads) && !read_hits_write;
  assign ram_raddr = read_row;

  // Pipeline registers of the read-modify-write
  op_t op1;
  op_t op2;
  // The length is charged at stage 2
  /* verilator lint_off UNUSEDSIGNAL */
  op_t op3;
  /* verilator lint_on UNUSEDSIGNAL */
  state_t last_write;
  logic last_write_valid;
  logic [RowAddrW-1:0] last_write_row;

  // Stage 1: find the newest state of the row
  state_t state1;
  logic defer1;

  always_comb begin
    defer1 = 1'b0;
    state1 = ram_rdata;
    if (op2.valid && op2.stream == op1.stream) begin
      defer1 = 1'b1;
      state1.cfg = op2.cfg;
      state1.time_us = op2.time_us;
    end else if (op3.valid && op3.stream == op1.stream) begin
      state1 = ram_wdata;
    end else if (last_write_valid && last_write_row == op1.stream) begin
      state1 = last_write;
    end
  end

  logic defer2;
  level_t committed2;
  level_t excess2;
  logic [TimeW-1:0] time2;

  // The operation carries the row's configuration on to the write, so an
  // operation after a row write uses the new rates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op1 <= '0;
      op2 <= '0;
      op3 <= '0;
      last_write_valid <= 1'b0;
    end else begin
      op1 <= op_in;
      op2 <= op1;
      if (op1.kind != OpInit) op2.cfg <= state1.cfg;
      op3 <= op2;
      last_write_valid <= ram_we;
    end
  end

  always_ff @(posedge clk) begin
    defer2 <= defer1;
    committed2 <= state1.committed;
    excess2 <= state1.excess;
    time2 <= state1.time_us;
    last_write <= ram_wdata;
    last_write_row <= ram_waddr;
  end

  // Stage 2: fills over the elapsed time, limits and the charge
  logic [TimeW-1:0] elapsed2;
  logic [FillW-1:0] fill_committed3;
  logic [FillW-1:0] fill_excess3;
  logic [LevelW-1:0] limit_committed3;
  logic [LevelW-1:0] limit_excess3;
  logic [LevelW-1:0] charge3;
  level_t committed3;
  level_t excess3;

  assign elapsed2 = op2.time_us - time2;

  always_ff @(posedge clk) begin
    fill_committed3 <= FillW'(elapsed2) * FillW'(op2.cfg.cir);
    fill_excess3 <= FillW'(elapsed2) * FillW'(op2.cfg.eir);
    limit_committed3 <= millibits(op2.cfg.cbs);
    limit_excess3 <= millibits(op2.cfg.ebs);
    charge3 <= millibits(24'(op2.len));
    committed3 <= defer2 ? ram_wdata.committed : committed2;
    excess3 <= defer2 ? ram_wdata.excess : excess2;
  end

  // Stage 3: fill, charge and write back
  level_t committed_filled;
  level_t excess_filled;

  assign committed_filled = fill_level(committed3, fill_committed3, limit_committed3);
  assign excess_filled = fill_level(excess3, fill_excess3, limit_excess3);

  always_comb begin
    ram_we = op3.valid;
    ram_waddr = op3.stream;
    ram_wdata.cfg = op3.cfg;
    ram_wdata.time_us = op3.time_us;
    ram_wdata.committed = committed_filled;
    ram_wdata.excess = excess_filled;
    unique case (op3.kind)
      OpInit: begin
        ram_wdata.committed = level_t'(limit_committed3);
        ram_wdata.excess = level_t'(limit_excess3);
      end
      OpCharge: begin
        if (op3.yellow) begin
          ram_wdata.excess = excess_filled - level_t'(charge3);
        end else begin
          ram_wdata.committed = committed_filled - level_t'(charge3);
        end
      end
      default: begin
      end
    endcase
  end

  // Header color: the state as stored, filled to now without a write
  logic color1;
  logic color2;
  logic color3;
  logic color_hit1;
  state_t color_bypass1;
  state_t color_state2;
  logic [FillW-1:0] color_fill_committed3;
  logic [FillW-1:0] color_fill_excess3;
  level_t color_committed3;
  level_t color_excess3;
  logic color_has_cbs3;
  logic color_has_ebs3;
  logic color_used3;
  sum_t color_sum_committed;
  sum_t color_sum_excess;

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

  always_ff @(posedge clk) begin
    color_hit1 <= color_valid && read_hits_write;
    color_bypass1 <= ram_wdata;
    color_state2 <= color_hit1 ? color_bypass1 : ram_rdata;
    color_fill_committed3 <= FillW'(time_us - color_state2.time_us) * FillW'(color_state2.cfg.cir);
    color_fill_excess3 <= FillW'(time_us - color_state2.time_us) * FillW'(color_state2.cfg.eir);
    color_committed3 <= color_state2.committed;
    color_excess3 <= color_state2.excess;
    color_has_cbs3 <= (color_state2.cfg.cbs != '0);
    color_has_ebs3 <= (color_state2.cfg.ebs != '0);
    color_used3 <= color_state2.cfg.used;
  end

  assign color_sum_committed = sum_t'(color_committed3) + sum_t'({1'b0, color_fill_committed3});
  assign color_sum_excess = sum_t'(color_excess3) + sum_t'({1'b0, color_fill_excess3});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      color_used   <= 1'b0;
      color_green  <= 1'b0;
      color_yellow <= 1'b0;
    end else begin
      color_used   <= color3 && color_used3;
      color_green  <= color_has_cbs3 && (color_sum_committed > 0);
      color_yellow <= color_has_ebs3 && (color_sum_excess > 0);
    end
  end

`ifndef SYNTHESIS
  // The sweep keeps every row within half the time range
  elapsed_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      op2.valid && (op2.kind != OpInit) && !defer2 |-> !elapsed2[TimeW-1])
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

  no_color_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) color_valid |-> init_done);
`endif

endmodule
