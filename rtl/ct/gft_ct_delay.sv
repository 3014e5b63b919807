// Cut-through delay line

module gft_ct_delay
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type word_t = gft_word_t,
    localparam int unsigned DelayW = $clog2(CtMaxDelay + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [CtCycleW-1:0] cycle,
    input  logic [         7:0] delay,
    input  logic                in_valid,
    input  word_t               in,
    output logic                out_valid,
    output word_t               out,
    output logic                out_slot,
    output logic [  DelayW-1:0] line_delay,
    output logic [CtCycleW-1:0] sof_cycle [2]
);

  localparam int unsigned Depth = CtMaxDelay;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned TileWidth = 32;

  typedef struct packed {
    logic  valid;
    logic  slot;
    word_t word;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);
  localparam int unsigned Tiles = (EntryW + TileWidth - 1) / TileWidth;

  // Clamp the register to the line's range
  function automatic logic [DelayW-1:0] clamp_delay(input logic [7:0] value);
    if (32'(value) < CtMinDelay) return DelayW'(CtMinDelay);
    if (32'(value) > CtMaxDelay) return DelayW'(CtMaxDelay);
    return DelayW'(value);
  endfunction

  logic [AddrW-1:0] wr_addr;
  logic [AddrW-1:0] rd_addr;
  logic rd_en;
  entry_t wr_entry;
  entry_t wr_entry_q;
  logic [Tiles*TileWidth-1:0] wr_bits;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Tiles*TileWidth-1:0] rd_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_t rd_entry;
  logic bypass;
  logic bypass_q;
  logic next_slot;
  logic frame_slot;
  logic word_slot;
  logic [DelayW-1:0] quiet;
  logic primed;
  logic primed_q;
  logic line_on;
  logic out_valid_q;
  entry_t out_entry;
  logic out_slot_q;
  word_t out_word_q;

  // Number the frames as the parser does, from slot 0 after reset
  assign word_slot = (in_valid && in.sof) ? next_slot : frame_slot;

  assign wr_entry.valid = in_valid;
  assign wr_entry.slot = word_slot;
  assign wr_entry.word = in;
  assign wr_bits = (Tiles * TileWidth)'(wr_entry);

  // Read the entry written line_delay - 2 cycles ago into the output
  // register, so it leaves line_delay cycles after it entered. At the
  // shortest delay that entry is being written in this cycle, so it is
  // taken from the registered write instead and the RAM is not read.
  assign bypass = 32'(line_delay) == CtMinDelay;
  assign rd_addr = wr_addr + AddrW'(2) - AddrW'(line_delay);
  assign rd_en = line_on && !bypass;

  // Keep the line in macros whatever its size, one tile per 32 bits
  for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
    gft_sram_2p_tile #(
        .Depth(Depth),
        .Width(TileWidth)
    ) u_tile (
        .clk  (clk),
        .we   (line_on),
        .waddr(wr_addr),
        .wdata(wr_bits[tile*TileWidth+:TileWidth]),
        .re   (rd_en),
        .raddr(rd_addr),
        .rdata(rd_bits[tile*TileWidth+:TileWidth])
    );
  end

  assign rd_entry = entry_t'(rd_bits[EntryW-1:0]);

  // Write one entry every cycle, empty ones included
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr <= '0;
      line_on <= 1'b0;
      primed <= 1'b0;
      primed_q <= 1'b0;
      bypass_q <= 1'b0;
      out_valid_q <= 1'b0;
      next_slot <= 1'b0;
      frame_slot <= 1'b0;
      quiet <= '0;
      line_delay <= clamp_delay(8'(CFG.ct_delay));
      sof_cycle[0] <= '0;
      sof_cycle[1] <= '0;
    end else begin
      line_on <= 1'b1;
      wr_addr <= wr_addr + AddrW'(line_on);
      if (line_on && wr_addr == AddrW'(Depth - 1)) begin
        primed <= 1'b1;
      end

      // Track the read one cycle behind its address
      primed_q <= primed;
      bypass_q <= bypass;
      out_valid_q <= primed_q && out_entry.valid;

      if (in_valid && in.sof) begin
        frame_slot <= next_slot;
        next_slot <= !next_slot;
        sof_cycle[next_slot] <= cycle;
      end

      // Take a new delay only once every entry of the line is empty
      if (in_valid) begin
        quiet <= '0;
      end else if (32'(quiet) < Depth) begin
        quiet <= quiet + 1'b1;
      end else begin
        line_delay <= clamp_delay(delay);
      end
    end
  end

  // Register the read data, which leaves the macro late in the cycle
  assign out_entry = bypass_q ? wr_entry_q : rd_entry;

  always_ff @(posedge clk) begin
    wr_entry_q <= wr_entry;
    out_slot_q <= out_entry.slot;
    out_word_q <= out_entry.word;
  end

  // The RAM holds no valid entries until it has been written once through
  assign out_valid = out_valid_q;
  assign out = out_word_q;
  assign out_slot = out_slot_q;

`ifndef SYNTHESIS
  // Entry cycle of each row, for the checks only
  logic [CtCycleW-1:0] stamp[Depth];
  logic [CtCycleW-1:0] stamp_rd;
  logic [CtCycleW-1:0] stamp_wr_q;
  logic [CtCycleW-1:0] out_cycle;

  always_ff @(posedge clk) begin
    if (line_on) stamp[wr_addr] <= cycle;
    if (rd_en) stamp_rd <= stamp[rd_addr];
    stamp_wr_q <= cycle;
    out_cycle <= bypass_q ? stamp_wr_q : stamp_rd;
  end

  exact_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (CtCycleW'(cycle - out_cycle) == CtCycleW'(line_delay)))
  else $error("gft_ct_delay: word left %0d cycles after it entered, delay %0d",
              CtCycleW'(cycle - out_cycle), line_delay);

  delay_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(line_delay) >= CtMinDelay) && (32'(line_delay) <= CtMaxDelay));

  delay_changes_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$stable(line_delay) |-> $past(32'(quiet) == Depth));
`endif

endmodule
