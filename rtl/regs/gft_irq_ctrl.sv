// Interrupt status and enable

module gft_irq_ctrl #(
    parameter int unsigned NumSources = 32,
    parameter logic [NumSources-1:0] LevelMask = '0
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [NumSources-1:0] src,
    input  logic                  enable_we,
    input  logic [NumSources-1:0] enable_mask,
    input  logic [NumSources-1:0] enable_wdata,
    input  logic                  clear_we,
    input  logic [NumSources-1:0] clear_bits,
    output logic [NumSources-1:0] status,
    output logic [NumSources-1:0] enable,
    output logic                  irq
);

  logic [NumSources-1:0] status_next;
  logic [NumSources-1:0] enable_next;

  // Set wins over a clear in the same cycle so that no event is lost.
  // Level bits follow their source and ignore clears.
  assign status_next = (LevelMask & src) |
      (~LevelMask & ((status & ~(clear_we ? clear_bits : '0)) | src));
  assign enable_next = enable_we ? ((enable & ~enable_mask) | (enable_wdata & enable_mask)) : enable;

  // Update status, enable and the line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status <= '0;
      enable <= '0;
      irq <= 1'b0;
    end else begin
      status <= status_next;
      enable <= enable_next;
      irq <= |(status_next & enable_next);
    end
  end

`ifndef SYNTHESIS
  irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(status & enable))
  else $error("gft_irq_ctrl: irq disagrees with status and enable");

  source_sets_status :
  assert property (@(posedge clk) disable iff (!rst_n) (src != '0) |=> ((status & $past(
      src
  )) == $past(
      src
  )));

  level_follows_source :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ((status & LevelMask) == ($past(
      src
  ) & LevelMask)));
`endif

endmodule
