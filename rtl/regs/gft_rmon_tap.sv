// Frame end tap for the port counters

module gft_rmon_tap
  import gft_pkg::*;
#(
    parameter int unsigned FcsBytes = 4,
    parameter type word_t = gft_word_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   take,
    // Only the framing, keep and status fields are counted
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_t                  word,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   end_valid,
    output logic        [LenW-1:0] end_len,
    output gft_rx_err_e            end_err,
    output logic                   end_good,
    output logic                   end_bcast,
    output logic                   end_mcast
);

  logic [LenW-1:0] count;
  logic [LenW-1:0] word_bytes;

  // Count the kept lanes of a word
  always_comb begin
    word_bytes = '0;
    for (int lane = 0; lane < 4; lane++) begin
      word_bytes = word_bytes + LenW'(word.keep[lane]);
    end
  end

  // Classify the destination address from the first two words
  logic second;
  logic group;
  logic first_ones;
  logic bcast;
  logic group_now;
  logic ones_now;

  assign group_now = word.sof ? word.data[0] : group;
  assign ones_now = second ? (first_ones && (word.data[15:0] == 16'hffff) && (word.keep[1:0] == 2'b11))
                           : (!word.sof && bcast);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second <= 1'b0;
      group <= 1'b0;
      first_ones <= 1'b0;
      bcast <= 1'b0;
    end else if (take) begin
      second <= word.sof && !word.eof;
      group <= group_now;
      bcast <= ones_now;
      if (word.sof) first_ones <= (word.data == 32'hffff_ffff) && (word.keep == 4'b1111);
    end
  end

  // Count bytes from the first word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (take && word.eof) begin
      count <= '0;
    end else if (take) begin
      count <= (word.sof ? '0 : count) + word_bytes;
    end
  end

  // Report each frame end one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid <= 1'b0;
      end_len   <= '0;
      end_err   <= RxOk;
      end_good  <= 1'b0;
      end_bcast <= 1'b0;
      end_mcast <= 1'b0;
    end else begin
      end_bcast <= ones_now;
      end_mcast <= group_now && !ones_now;
      end_valid <= take && word.eof;
      end_len   <= (word.sof ? '0 : count) + word_bytes + LenW'(FcsBytes);
      end_err   <= word.bad ? ((word.err == RxOk) ? RxCode : word.err) : RxOk;
      end_good  <= !word.bad;
    end
  end

endmodule
