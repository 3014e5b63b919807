// Port MAC receiver

module gft_mac_rx
  import gft_pkg::*;
#(
    // The receiver has no build-dependent logic
    /* verilator lint_off UNUSEDPARAM */
    parameter gft_cfg_t CFG = GftCfgBuild,
    /* verilator lint_on UNUSEDPARAM */
    parameter bit MergeCapable = 1'b0,
    parameter type now_t = gft_now_t,
    parameter type port_cfg_t = gft_port_cfg_t,
    parameter type mac_word_t = gft_mac_word_t
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic          [31:0] rx_data,
    input  logic          [ 3:0] rx_ctrl,
    input  logic                 rx_valid,
    // Only the PTP time and the port's enable, reset and latency are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  now_t                 now,
    input  port_cfg_t            port_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 out_valid,
    output mac_word_t            out,
    output gft_ptp_time_t        out_stamp,
    // Length errors by FCS: undersize, fragment, long, jabber
    output logic          [ 3:0] size_ev
);

  // Frame limits in words of four bytes, FCS included
  localparam int unsigned WordCountW = 9;
  localparam int unsigned MaxWords = MaxFrameBytes / 4;
  localparam int unsigned ByteCountW = WordCountW + 2;
  localparam logic [29:0] NsPerSecond = 30'd1_000_000_000;

  // CRC register left by a frame followed by its own FCS
  localparam logic [31:0] GoodResidue = 32'hdebb_20e3;

  // Fold the mCRC pattern into the residue, because the CRC is linear
  function automatic logic [31:0] residue_shift(logic [31:0] pattern);
    logic [31:0] crc;
    crc = '0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (crc[0] ^ pattern[bit_index]) crc = (crc >> 1) ^ 32'hedb8_8320;
      else crc = crc >> 1;
    end
    return crc;
  endfunction

  localparam logic [31:0] McrcResidue = GoodResidue ^ residue_shift(McrcXor);

  typedef enum logic [1:0] {
    StateIdle,
    StatePreamble,
    StateData,
    StateSkip
  } state_e;

  function automatic logic is_smd(logic [7:0] delim);
    return delim inside {DelimStart0, DelimStart1, DelimStart2, DelimStart3,
                         DelimCont0, DelimCont1, DelimCont2, DelimCont3};
  endfunction

  function automatic logic [3:0] keep_of(logic [2:0] count);
    case (count)
      3'd0: return 4'b0000;
      3'd1: return 4'b0001;
      3'd2: return 4'b0011;
      3'd3: return 4'b0111;
      default: return 4'b1111;
    endcase
  endfunction

  state_e state;
  logic [7:0] delim;
  logic merge_frame;
  logic limited;
  logic delim_error;
  logic [WordCountW-1:0] words;
  logic [31:0] crc;
  logic sof_sent;
  gft_ptp_time_t stamp;

  // Hold two words, because the FCS can span both
  logic hold0_valid;
  logic hold1_valid;
  logic [31:0] hold0;
  logic [31:0] hold1;

  // Last word of a frame, sent the cycle after its end. A frame ended by a
  // control code keeps every byte, so its end can take a third word.
  logic tail_valid;
  logic tail_more;
  logic [31:0] tail_data;
  logic [3:0] tail_keep;
  logic tail_sof;
  logic tail_code;
  logic tail_abort;
  logic tail_oversize;
  logic tail_runt;
  logic tail_short;
  logic tail_merge;
  logic [7:0] tail_delim;
  logic [31:0] last_data;
  logic [3:0] last_keep;

  // Frames that end on their Start or preamble word carry no byte and wait
  // for a free tail, behind the frame before them
  logic [1:0] empty_owed;
  logic abort_owed;

  logic halt;
  assign halt = port_cfg.soft_reset || !port_cfg.enable;

  // Decode the port word. The preamble bytes are not checked.
  logic start_word;
  logic start_clean;
  logic start_code;
  logic delim_word;
  logic [2:0] first_ctrl;
  logic end_is_terminate;
  logic [7:0] rx_delim;
  logic delim_known;

  assign start_word = rx_ctrl[0] && rx_data[7:0] == CodeStart;
  assign start_clean = start_word && rx_ctrl[3:1] == 3'b000;
  assign start_code = start_word && rx_ctrl[3:1] != 3'b000;
  assign delim_word = rx_ctrl == 4'b0000;
  assign rx_delim = rx_data[31:24];
  assign delim_known = rx_delim == DelimExpress || (MergeCapable && is_smd(rx_delim));

  always_comb begin
    first_ctrl = 3'd4;
    for (int lane = 3; lane >= 0; lane--) begin
      if (rx_ctrl[lane]) first_ctrl = 3'(lane);
    end
  end

  always_comb begin
    end_is_terminate = 1'b0;
    for (int lane = 0; lane < 4; lane++) begin
      if (first_ctrl == 3'(lane)) end_is_terminate = rx_data[8*lane+:8] == CodeTerminate;
    end
  end

  // Length errors by FCS for the statistics
  logic [1:0] runt_ev;
  logic [1:0] long_ev;
  logic long_check;
  logic long_term;

  assign size_ev = {long_ev, runt_ev};

  // Classify the cycle
  logic data_cycle;
  logic word_full;
  logic at_limit;
  logic frame_oversize;
  logic frame_end;
  logic code_end;
  logic frame_abort;
  logic early_abort;
  logic delim_cycle;
  logic take;

  assign take = rx_valid && !halt;
  assign data_cycle = take && state == StateData;
  assign word_full = first_ctrl == 3'd4;
  assign at_limit = limited && 32'(words) == MaxWords;
  assign frame_oversize = data_cycle && at_limit && !rx_ctrl[0];
  assign frame_end = data_cycle && (!word_full || frame_oversize);
  assign code_end = !frame_oversize && !end_is_terminate;
  assign frame_abort = halt && state == StateData;
  assign early_abort = halt && state == StatePreamble;
  assign delim_cycle = take && state == StatePreamble && delim_word;

  // Count the frames that end at once: a Start word with a control code in
  // lanes 1 to 3, a preamble word with a control code, or both
  logic [1:0] empty_new;

  always_comb begin
    empty_new = '0;
    if (take) begin
      case (state)
        StateIdle: empty_new = {1'b0, start_code};
        StatePreamble: if (!delim_word) empty_new = 2'd1 + {1'b0, start_code};
        StateSkip: if (!word_full && first_ctrl == 3'd0) empty_new = {1'b0, start_code};
        default: if (frame_end && first_ctrl == 3'd0) empty_new = {1'b0, start_code};
      endcase
    end
  end

  // Fold each word into the CRC a cycle after it arrives. The port word
  // comes late in the cycle, so it is registered first, and the check at
  // the tail folds in the last word itself.
  logic [ 3:0] crc_keep;
  logic [31:0] crc_data_q;
  logic [ 3:0] crc_keep_q;
  logic        crc_fold_q;
  logic        crc_init_q;
  logic [31:0] crc_folded;
  logic [31:0] crc_now;

  assign crc_keep = keep_of(first_ctrl);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_data_q <= '0;
      crc_keep_q <= '0;
      crc_fold_q <= 1'b0;
      crc_init_q <= 1'b0;
    end else begin
      crc_data_q <= rx_data;
      crc_keep_q <= crc_keep;
      // Keep the CRC past the size limit, so that the statistics can tell a
      // long frame from a jabber
      crc_fold_q <= data_cycle || (take && state == StateSkip);
      crc_init_q <= delim_cycle;
    end
  end

  gft_crc32 u_crc32 (
      .crc_in (crc),
      .data   (crc_data_q),
      .keep   (crc_keep_q),
      .crc_out(crc_folded)
  );

  assign crc_now = crc_fold_q ? crc_folded : crc;

  // Bytes held at the end and the bytes that go out. Only a Terminate
  // follows an FCS, so a frame ended otherwise keeps its last four bytes.
  logic [3:0] end_bytes;
  logic [3:0] end_out_bytes;
  logic [2:0] end_data_lanes;
  logic [ByteCountW-1:0] frame_bytes;
  logic [31:0] end_word0;
  logic [31:0] end_word1;

  assign end_data_lanes = frame_oversize ? 3'd0 : first_ctrl;
  assign end_bytes = {hold1_valid, 2'b00} + {hold0_valid, 2'b00} + {1'b0, end_data_lanes};
  assign end_out_bytes = (frame_oversize || code_end) ? end_bytes
      : (end_bytes > 4'd4) ? end_bytes - 4'd4 : 4'd0;
  assign frame_bytes = {words, 2'b00} + ByteCountW'(first_ctrl);
  assign end_word0 = hold0_valid ? hold0 : rx_data;
  assign end_word1 = hold1_valid ? hold1 : rx_data;

  // Correct the delimiter time by the receive latency
  gft_ptp_time_t stamp_next;
  logic [30:0] ns_diff;

  assign ns_diff = {1'b0, now.ptp.ns} - 31'(port_cfg.rx_latency_ns);
  always_comb begin
    stamp_next = now.ptp;
    if (ns_diff[30]) begin
      stamp_next.sec = now.ptp.sec - 48'd1;
      stamp_next.ns  = ns_diff[29:0] + NsPerSecond;
    end else begin
      stamp_next.ns = ns_diff[29:0];
    end
  end

  // Receive state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= StateIdle;
      delim <= '0;
      merge_frame <= 1'b0;
      limited <= 1'b0;
      delim_error <= 1'b0;
      words <= '0;
      crc <= '1;
      stamp <= '0;
      long_ev <= '0;
      long_check <= 1'b0;
      long_term <= 1'b0;
    end else begin
      // Judge a long frame by its FCS once its last word is folded
      long_check <= 1'b0;
      long_ev[0] <= long_check && long_term && (crc_now == GoodResidue);
      long_ev[1] <= long_check && !(long_term && (crc_now == GoodResidue));
      case (state)
        StateIdle: begin
          if (take && start_clean) state <= StatePreamble;
        end
        StatePreamble: begin
          if (halt) begin
            state <= StateIdle;
          end else if (rx_valid) begin
            if (delim_word) state <= StateData;
            else if (start_clean) state <= StatePreamble;
            else state <= StateIdle;
          end
        end
        // Follow a frame past the size limit to its end for the statistics
        StateSkip: begin
          if (halt) begin
            state <= StateIdle;
          end else if (rx_valid && !word_full) begin
            long_check <= !delim_error;
            long_term <= end_is_terminate;
            if (first_ctrl == 3'd0 && start_clean) state <= StatePreamble;
            else state <= StateIdle;
          end
        end
        default: begin
          if (halt) begin
            state <= StateIdle;
          end else if (frame_end && frame_oversize && word_full) begin
            state <= StateSkip;
          end else if (frame_end && frame_oversize) begin
            long_check <= !delim_error;
            long_term <= end_is_terminate;
            state <= StateIdle;
          end else if (frame_end) begin
            // A Start in place of Terminate also opens the next frame
            if (first_ctrl == 3'd0 && start_clean) state <= StatePreamble;
            else state <= StateIdle;
          end
        end
      endcase

      if (delim_cycle) begin
        delim <= rx_delim;
        merge_frame <= MergeCapable && is_smd(rx_delim);
        limited <= !(MergeCapable && is_smd(rx_delim));
        delim_error <= !delim_known;
        words <= '0;
        stamp <= stamp_next;
      end else if (data_cycle && !frame_oversize && word_full && words != '1) begin
        words <= words + 1'b1;
      end
      crc <= crc_init_q ? '1 : crc_now;
    end
  end

  // Held words, tail and output
  logic tail_taken;
  logic [2:0] empty_total;
  logic empty_send;
  logic abort_send;

  assign tail_taken = (tail_valid && tail_more) || frame_end || (frame_abort && hold1_valid);
  assign empty_total = {1'b0, empty_owed} + {1'b0, empty_new};
  assign empty_send = !tail_taken && empty_total != '0;
  assign abort_send = !tail_taken && !empty_send && (abort_owed || early_abort);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold0_valid <= 1'b0;
      hold1_valid <= 1'b0;
      hold0 <= '0;
      hold1 <= '0;
      sof_sent <= 1'b0;
      tail_valid <= 1'b0;
      tail_more <= 1'b0;
      tail_data <= '0;
      tail_keep <= '0;
      tail_sof <= 1'b0;
      tail_code <= 1'b0;
      tail_abort <= 1'b0;
      tail_oversize <= 1'b0;
      tail_runt <= 1'b0;
      tail_short <= 1'b0;
      tail_merge <= 1'b0;
      tail_delim <= '0;
      last_data <= '0;
      last_keep <= '0;
      empty_owed <= '0;
      abort_owed <= 1'b0;
      out_valid <= 1'b0;
      out <= '0;
      out_stamp <= '0;
      runt_ev <= '0;
    end else begin
      out_valid  <= 1'b0;
      tail_valid <= 1'b0;
      runt_ev    <= '0;

      // Judge a short frame by its FCS, which needs four bytes at least
      if (tail_valid && !tail_more && !tail_code && !tail_abort) begin
        runt_ev[0] <= !tail_oversize && tail_runt && !tail_short && (crc_now == GoodResidue);
        runt_ev[1] <= !tail_oversize && tail_runt && (tail_short || crc_now != GoodResidue);
      end

      // Send the tail. An mPacket of four bytes or fewer is never good, because
      // an empty word cannot pass on a good frame.
      if (tail_valid) begin
        out_valid <= 1'b1;
        out.word.sof <= tail_sof;
        out.word.eof <= !tail_more;
        out.word.keep <= tail_keep;
        out.word.data <= tail_data;
        out.delim <= tail_delim;
        out.mcrc <= 1'b0;
        if (tail_sof) out_stamp <= stamp;
        if (tail_more) begin
          out.word.bad <= 1'b0;
          out.word.err <= RxOk;
        end else if (tail_abort) begin
          out.word.bad <= 1'b1;
          out.word.err <= RxAbort;
        end else if (tail_code) begin
          out.word.bad <= 1'b1;
          out.word.err <= RxCode;
        end else if (tail_oversize) begin
          out.word.bad <= 1'b1;
          out.word.err <= RxOversize;
        end else if (tail_runt) begin
          out.word.bad <= 1'b1;
          out.word.err <= RxRunt;
        end else if (tail_keep != '0 && crc_now == GoodResidue) begin
          out.word.bad <= 1'b0;
          out.word.err <= RxOk;
        end else if (tail_keep != '0 && tail_merge && crc_now == McrcResidue) begin
          out.word.bad <= 1'b0;
          out.word.err <= RxOk;
          out.mcrc <= 1'b1;
        end else begin
          out.word.bad <= 1'b1;
          out.word.err <= RxFcs;
        end

        // Move the third word of a long end up
        if (tail_more) begin
          tail_valid <= 1'b1;
          tail_more  <= 1'b0;
          tail_data  <= last_data;
          tail_keep  <= last_keep;
          tail_sof   <= 1'b0;
        end
      end

      // Send an empty frame when the tail is free
      if (empty_send) begin
        tail_valid <= 1'b1;
        tail_more <= 1'b0;
        tail_data <= '0;
        tail_keep <= '0;
        tail_sof <= 1'b1;
        tail_code <= 1'b1;
        tail_abort <= 1'b0;
        tail_oversize <= 1'b0;
        tail_runt <= 1'b0;
        tail_short <= 1'b1;
        tail_merge <= 1'b0;
        tail_delim <= DelimExpress;
      end else if (abort_send) begin
        tail_valid <= 1'b1;
        tail_more <= 1'b0;
        tail_data <= '0;
        tail_keep <= '0;
        tail_sof <= 1'b1;
        tail_code <= 1'b0;
        tail_abort <= 1'b1;
        tail_oversize <= 1'b0;
        tail_runt <= 1'b0;
        tail_short <= 1'b1;
        tail_merge <= 1'b0;
        tail_delim <= DelimExpress;
      end
      empty_owed <= 2'(empty_total - {2'b00, empty_send});
      abort_owed <= (abort_owed || early_abort) && !abort_send;

      if (frame_abort) begin
        // Close the frame with every word it had received, the second held
        // one as the tail that carries the abort
        out_valid <= 1'b1;
        out.word.sof <= !sof_sent;
        out.word.eof <= !hold1_valid;
        out.word.keep <= hold0_valid ? 4'b1111 : 4'b0000;
        out.word.data <= hold0;
        out.word.bad <= !hold1_valid;
        out.word.err <= hold1_valid ? RxOk : RxAbort;
        out.delim <= delim;
        out.mcrc <= 1'b0;
        if (!sof_sent) out_stamp <= stamp;
        tail_valid <= hold1_valid;
        tail_more <= 1'b0;
        tail_data <= hold1;
        tail_keep <= 4'b1111;
        tail_sof <= 1'b0;
        tail_abort <= 1'b1;
        tail_delim <= delim;
        hold0_valid <= 1'b0;
        hold1_valid <= 1'b0;
        sof_sent <= 1'b0;
      end else if (delim_cycle) begin
        hold0_valid <= 1'b0;
        hold1_valid <= 1'b0;
        sof_sent <= 1'b0;
      end else if (frame_end) begin
        hold0_valid <= 1'b0;
        hold1_valid <= 1'b0;
        tail_valid <= 1'b1;
        tail_more <= 1'b0;
        tail_delim <= delim;
        tail_abort <= 1'b0;
        tail_code <= delim_error || code_end;
        tail_oversize <= frame_oversize;
        tail_runt <= limited && frame_bytes < ByteCountW'(MinFrameBytes);
        tail_short <= frame_bytes < ByteCountW'(4);
        tail_merge <= merge_frame;
        if (end_out_bytes > 4'd4) begin
          out_valid <= 1'b1;
          out.word.sof <= !sof_sent;
          out.word.eof <= 1'b0;
          out.word.keep <= 4'b1111;
          out.word.data <= end_word0;
          out.word.bad <= 1'b0;
          out.word.err <= RxOk;
          out.delim <= delim;
          out.mcrc <= 1'b0;
          if (!sof_sent) out_stamp <= stamp;
          tail_sof <= 1'b0;
          tail_data <= end_word1;
          if (end_out_bytes > 4'd8) begin
            tail_more <= 1'b1;
            tail_keep <= 4'b1111;
            last_data <= rx_data;
            last_keep <= keep_of(3'(end_out_bytes - 4'd8));
          end else begin
            tail_keep <= keep_of(3'(end_out_bytes - 4'd4));
          end
        end else begin
          tail_data <= end_word0;
          tail_keep <= keep_of(3'(end_out_bytes));
          tail_sof  <= !sof_sent;
        end
        sof_sent <= 1'b0;
      end else if (data_cycle) begin
        if (hold1_valid) begin
          out_valid <= 1'b1;
          out.word.sof <= !sof_sent;
          out.word.eof <= 1'b0;
          out.word.keep <= 4'b1111;
          out.word.data <= hold0;
          out.word.bad <= 1'b0;
          out.word.err <= RxOk;
          out.delim <= delim;
          out.mcrc <= 1'b0;
          if (!sof_sent) out_stamp <= stamp;
          sof_sent <= 1'b1;
          hold0 <= hold1;
          hold1 <= rx_data;
        end else if (hold0_valid) begin
          hold1_valid <= 1'b1;
          hold1 <= rx_data;
        end else begin
          hold0_valid <= 1'b1;
          hold0 <= rx_data;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // The tail and a word sent at once never meet in one cycle
  logic word_now;
  assign word_now = (data_cycle && hold1_valid) || frame_abort || (frame_end && end_out_bytes > 4'd4);

  tail_alone :
  assert property (@(posedge clk) disable iff (!rst_n) tail_valid |-> !word_now)
  else $error("gft_mac_rx: tail and data word collide");

  // An empty frame waits for no frame that starts after it
  empty_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (empty_owed != '0 || abort_owed) |-> !data_cycle && !frame_abort)
  else $error("gft_mac_rx: frame overtakes an empty frame");

  empty_owed_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) empty_total <= 3'd3);

  keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out.word.keep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111}
      || (out.word.eof && out.word.bad && out.word.keep == 4'b0000));

  keep_full_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out.word.eof |-> out.word.keep == 4'b1111 && !out.word.bad);

  second_held_implies_first :
  assert property (@(posedge clk) disable iff (!rst_n) hold1_valid |-> hold0_valid);

  mcrc_on_good_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out.mcrc |-> out.word.eof && !out.word.bad);

  if (!MergeCapable) begin : g_no_mcrc
    mcrc_only_merge :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !out.mcrc);
  end
`endif

endmodule
