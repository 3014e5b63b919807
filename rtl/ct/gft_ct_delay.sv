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
    output logic [CtCycleW-1:0] out_cycle,
    output logic [  DelayW-1:0] line_delay,
    output logic [CtCycleW-1:0] sof_cycle [2]
);

  localparam int unsigned Depth = CtMaxDelay;
  localparam int unsigned AddrW = $clog2(Depth);

  typedef struct packed {
    logic                valid;
    logic                slot;
    logic [CtCycleW-1:0] cycle;
    word_t               word;
  } entry_t;

  // Clamp the register to the line's range
  function automatic logic [DelayW-1:0] clamp_delay(input logic [7:0] value);
    if (32'(value) < CtMinDelay) return DelayW'(CtMinDelay);
    if (32'(value) > CtMaxDelay) return DelayW'(CtMaxDelay);
    return DelayW'(value);
  endfunction

  logic [AddrW-1:0] wr_addr;
  logic [AddrW-1:0] rd_addr;
  entry_t wr_entry;
  entry_t rd_entry;
  logic next_slot;
  logic frame_slot;
  logic word_slot;
  logic [DelayW-1:0] quiet;
  logic primed;
  logic line_on;

  // Number the frames as the parser does, from slot 0 after reset
  assign word_slot = (in_valid && in.sof) ? next_slot : frame_slot;

  assign wr_entry.valid = in_valid;
  assign wr_entry.slot = word_slot;
  assign wr_entry.cycle = cycle;
  assign wr_entry.word = in;

  // Read the entry written line_delay - 1 cycles ago, so it leaves line_delay after it entered
  assign rd_addr = wr_addr + AddrW'(1) - AddrW'(line_delay);

  gft_ram_2p #(
      .Depth(Depth),
      .Width($bits(entry_t))
  ) u_line (
      .clk  (clk),
      .we   (line_on),
      .waddr(wr_addr),
      .wdata(wr_entry),
      .re   (line_on),
      .raddr(rd_addr),
      .rdata(rd_entry)
  );

  // Write one entry every cycle, empty ones included
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr <= '0;
      line_on <= 1'b0;
      primed <= 1'b0;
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

  // The RAM holds no valid entries until it has been written once through
  assign out_valid = primed && rd_entry.valid;
  assign out = rd_entry.word;
  assign out_slot = rd_entry.slot;
  assign out_cycle = rd_entry.cycle;

`ifndef SYNTHESIS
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
