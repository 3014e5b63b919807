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
    output logic                   end_good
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
    end else begin
      end_valid <= take && word.eof;
      end_len   <= (word.sof ? '0 : count) + word_bytes + LenW'(FcsBytes);
      end_err   <= word.bad ? ((word.err == RxOk) ? RxCode : word.err) : RxOk;
      end_good  <= !word.bad;
    end
  end

endmodule
