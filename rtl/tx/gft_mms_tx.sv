// Merge sublayer transmitter

module gft_mms_tx
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type edit_t = gft_edit_t
) (
    input  logic                clk,
    input  logic                rst_n,
    input  gft_port_cfg_t       port_cfg,
    input  logic                hold,
    input  logic                exp_valid,
    output logic                exp_ready,
    input  gft_word_t           exp,
    input  edit_t               exp_edit,
    input  logic                pre_valid,
    output logic                pre_ready,
    input  gft_word_t           pre,
    input  edit_t               pre_edit,
    output logic                pre_held,
    output logic                out_valid,
    input  logic                out_ready,
    output gft_word_t           out,
    output edit_t               out_edit,
    output logic          [7:0] out_delim
);

  // Express frames get their FCS here, so that a preemptable frame can later
  // keep its own running CRC across fragments and end each one with an mCRC
  gft_tx_fcs #(
      .CFG   (CFG),
      .side_t(edit_t)
  ) u_express_fcs (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (port_cfg.soft_reset),
      .in_valid (exp_valid),
      .in_ready (exp_ready),
      .in       (exp),
      .in_side  (exp_edit),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out      (out),
      .out_side (out_edit)
  );

  assign out_delim = DelimExpress;

  // Preemptable frames are not sent yet, so the stream is never taken and a
  // hold has nothing to stop
  assign pre_ready = 1'b0;
  assign pre_held  = hold;

  // Inputs kept for fragmentation
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_preemptable;
  assign unused_preemptable = ^{pre_valid, pre, pre_edit};
  /* verilator lint_on UNUSEDSIGNAL */

  // Only the soft reset is taken from the port configuration for now
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_cfg;
  assign unused_cfg = ^{port_cfg};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  express_held :
  assert property (@(posedge clk) disable iff (!rst_n || port_cfg.soft_reset)
      exp_valid && !exp_ready |=> exp_valid && $stable(
      exp
  ));

  out_held :
  assert property (@(posedge clk) disable iff (!rst_n || port_cfg.soft_reset)
      out_valid && !out_ready |=> out_valid && $stable(
      out
  ));
`endif

endmodule
