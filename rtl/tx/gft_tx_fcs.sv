// Transmit FCS append

module gft_tx_fcs
  import gft_pkg::*;
#(
    // The configuration is taken for the common module form only
    /* verilator lint_off UNUSEDPARAM */
    parameter gft_cfg_t CFG = GftCfgBuild,
    /* verilator lint_on UNUSEDPARAM */
    parameter type side_t = gft_edit_t
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      clear,
    input  logic      in_valid,
    output logic      in_ready,
    input  gft_word_t in,
    input  side_t     in_side,
    input  logic      in_mcrc,
    output logic      out_valid,
    input  logic      out_ready,
    output gft_word_t out,
    output side_t     out_side
);

  localparam logic [31:0] CrcInit = 32'hffff_ffff;

  logic [31:0] crc_q;
  logic [31:0] crc_seed;
  logic [31:0] crc_next;
  logic [31:0] fcs;
  logic advance;
  logic accept;
  logic tail_pending;
  logic [31:0] tail_data;
  logic [3:0] tail_keep;
  logic tail_bad;
  gft_rx_err_e tail_err;
  logic [31:0] merged_data;
  logic [31:0] rest_data;
  logic cut;

  assign advance  = !out_valid || out_ready;
  assign in_ready = advance && !tail_pending && !clear;
  assign accept   = in_valid && in_ready;

  // Fold the word into the running CRC
  assign crc_seed = in.sof ? CrcInit : crc_q;

  gft_crc32 u_crc (
      .crc_in (crc_seed),
      .data   (in.data),
      .keep   (in.keep),
      .crc_out(crc_next)
  );

  // Invert every bit of the FCS of a bad frame, and mark a non-final mPacket
  assign fcs = (in.bad ? crc_next : ~crc_next) ^ (in_mcrc ? McrcXor : 32'h0);

  // A frame cut short ends in an empty last word, which takes no FCS and
  // makes the MAC send an Error word
  assign cut = in.eof && in.keep == 4'b0000;

  // Place the FCS right after the last kept byte
  always_comb begin
    unique case (in.keep)
      4'b0001: begin
        merged_data = {fcs[23:0], in.data[7:0]};
        rest_data   = {24'h0, fcs[31:24]};
      end
      4'b0011: begin
        merged_data = {fcs[15:0], in.data[15:0]};
        rest_data   = {16'h0, fcs[31:16]};
      end
      4'b0111: begin
        merged_data = {fcs[7:0], in.data[23:0]};
        rest_data   = {8'h0, fcs[31:8]};
      end
      default: begin
        merged_data = in.data;
        rest_data   = fcs;
      end
    endcase
  end

  // Running CRC
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CrcInit;
    end else if (accept) begin
      crc_q <= crc_next;
    end
  end

  // Output word and the FCS tail
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out <= '0;
      out_side <= '0;
      tail_pending <= 1'b0;
      tail_data <= '0;
      tail_keep <= '0;
      tail_bad <= 1'b0;
      tail_err <= RxOk;
    end else if (clear) begin
      out_valid <= 1'b0;
      tail_pending <= 1'b0;
    end else if (advance) begin
      if (tail_pending) begin
        out_valid <= 1'b1;
        out.sof <= 1'b0;
        out.eof <= 1'b1;
        out.keep <= tail_keep;
        out.data <= tail_data;
        out.bad <= tail_bad;
        out.err <= tail_err;
        tail_pending <= 1'b0;
      end else if (accept) begin
        out_valid <= 1'b1;
        out.sof   <= in.sof;
        out.eof   <= 1'b0;
        out.keep  <= 4'b1111;
        out.data  <= in.eof ? merged_data : in.data;
        out.bad   <= 1'b0;
        out.err   <= RxOk;
        if (in.sof) begin
          out_side <= in_side;
        end
        if (cut) begin
          out.eof  <= 1'b1;
          out.keep <= in.keep;
          out.data <= in.data;
          out.bad  <= 1'b1;
          out.err  <= RxAbort;
        end else if (in.eof) begin
          tail_pending <= 1'b1;
          tail_data <= rest_data;
          tail_keep <= in.keep;
          tail_bad <= in.bad;
          tail_err <= in.err;
        end
      end else begin
        out_valid <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  out_held :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      out_valid && !out_ready |=> out_valid && $stable(
      out
  ) && $stable(
      out_side
  ));

  keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !cut |-> in.keep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});

  cut_is_bad :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && cut |-> in.bad);

  keep_full_inside :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in.eof |-> in.keep == 4'b1111);
`endif

endmodule
