// Preemptable frame fragmenter

module gft_mms_frag
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type edit_t = gft_edit_t
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 clear,
    input  logic      [     1:0] min_frag,
    input  logic                 stop,
    input  logic                 start_ok,
    input  logic                 resume_ok,
    input  logic                 abort,
    input  logic                 in_valid,
    output logic                 in_ready,
    input  gft_word_t            in,
    input  edit_t                in_edit,
    input  logic      [LenW-1:0] in_len,
    output logic                 out_valid,
    input  logic                 out_ready,
    output gft_word_t            out,
    output edit_t                out_edit,
    output logic      [     7:0] out_delim,
    output logic                 out_mcrc,
    output logic                 active,
    output logic                 in_packet,
    output logic      [  LenW:0] to_boundary,
    output logic                 bound_packet,
    output logic      [  LenW:0] bound,
    output logic      [  LenW:0] remain,
    output logic                 taking,
    output logic                 opening,
    output logic                 carry_held,
    output logic                 cut,
    output logic                 abandon
);

  localparam int unsigned SizeW = LenW + 1;
  localparam logic [SizeW-1:0] CheckBytes = SizeW'(4);
  localparam logic [SizeW-1:0] CountBytes = SizeW'(1);
  localparam logic [SizeW-1:0] WordBytes = SizeW'(4);
  // Bytes sent while an express frame picked now is still on its way here,
  // at most the scheduler's delay from pick to wire, in whole words
  localparam int unsigned PickToWireNs = ((gft_wheel_slots(CFG) + 15) * 25 + 1) / 2;
  localparam logic [SizeW-1:0] LeadBytes = SizeW'(((PickToWireNs + 31) / 32) * 4);

  typedef enum logic [1:0] {
    FragIdle,
    FragPacket,
    FragSuspended,
    FragDrain
  } frag_state_e;

  frag_state_e state;
  logic shift;
  logic [7:0] carry;
  logic flush;
  logic flush_final;
  logic [SizeW-1:0] packet_bytes;
  logic [SizeW-1:0] left;
  logic [1:0] fragment_count;
  logic abort_pending;
  edit_t edit_q;
  logic [1:0] frame_min_frag;

  logic advance;
  logic take;
  logic [SizeW-1:0] min_bytes;
  logic [2:0] in_bytes;
  logic boundary_ok;
  logic end_here;
  logic [SizeW-1:0] first_bytes;
  logic split_ok;
  logic [SizeW-1:0] ahead_bytes;
  logic split_ahead;

  assign advance = !out_valid || out_ready;

  // Keep the minimum a frame started with, so that a write of the port's
  // setting applies to later frames only
  assign min_bytes = SizeW'({(state == FragIdle) ? min_frag : frame_min_frag, 6'd0}) + SizeW'(64);
  assign in_bytes = gft_keep_bytes(in.keep);

  // Allow a boundary after this word when both sides reach the minimum
  assign boundary_ok = !in.eof && (packet_bytes + WordBytes + CheckBytes >= min_bytes) &&
      (left - WordBytes + CountBytes + CheckBytes >= min_bytes);
  assign end_here = state == FragPacket && boundary_ok && stop;

  // Offer a start or a resume, which the scheduler sees before the word
  // can leave the output register, so that it holds its express picks
  always_comb begin
    opening = 1'b0;
    if (!clear && in_valid && !stop) begin
      unique case (state)
        FragIdle: opening = !out_valid && start_ok;
        FragSuspended: opening = !abort_pending && resume_ok;
        default: ;
      endcase
    end
  end

  // Take a word when it can be placed in the output register
  always_comb begin
    take = 1'b0;
    if (!clear) begin
      unique case (state)
        FragDrain: take = in_valid;
        FragPacket: take = in_valid && advance && !flush && !abort_pending;
        FragSuspended: take = opening && advance;
        default: take = opening;
      endcase
    end
  end

  assign in_ready = take;

  // Fragment state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= FragIdle;
      shift <= 1'b0;
      carry <= '0;
      flush <= 1'b0;
      flush_final <= 1'b0;
      packet_bytes <= '0;
      left <= '0;
      fragment_count <= '0;
      abort_pending <= 1'b0;
      edit_q <= '0;
      frame_min_frag <= '0;
      out_valid <= 1'b0;
      out <= '0;
      out_edit <= '0;
      out_delim <= '0;
      out_mcrc <= 1'b0;
      cut <= 1'b0;
      abandon <= 1'b0;
    end else if (clear) begin
      state <= FragIdle;
      flush <= 1'b0;
      fragment_count <= '0;
      abort_pending <= 1'b0;
      out_valid <= 1'b0;
      cut <= 1'b0;
      abandon <= 1'b0;
    end else begin
      cut <= 1'b0;
      abandon <= 1'b0;
      if (abort && (state == FragPacket || state == FragSuspended)) begin
        abort_pending <= 1'b1;
      end
      if (advance) begin
        out_valid <= 1'b0;
      end

      unique case (state)
        FragIdle: begin
          // An abort that met the end of its frame has nothing left to end
          abort_pending <= 1'b0;

          // Start a frame with its first fragment. The delimiters give the
          // kind of mPacket only, and the MAC puts in the frame number.
          if (take) begin
            out_valid <= 1'b1;
            out <= in;
            out_edit <= in_edit;
            out_delim <= DelimStart0;
            out_mcrc <= 1'b0;
            edit_q <= in_edit;
            frame_min_frag <= min_frag;
            shift <= 1'b0;
            fragment_count <= '0;
            packet_bytes <= SizeW'(in_bytes);
            left <= SizeW'(in_len) - SizeW'(in_bytes);
            if (!in.eof) begin
              state <= FragPacket;
            end
          end
        end

        FragPacket: begin
          if (advance && flush) begin
            // Send the byte left over by the count byte
            out_valid <= 1'b1;
            out.sof <= 1'b0;
            out.eof <= 1'b1;
            out.keep <= 4'b0001;
            out.data <= {24'h0, carry};
            out.bad <= 1'b0;
            out.err <= RxOk;
            out_mcrc <= !flush_final;
            flush <= 1'b0;
            if (flush_final) begin
              state <= FragIdle;
            end else begin
              state <= FragSuspended;
            end
          end else if (advance && abort_pending) begin
            // Cut the mPacket with an empty last word and drop the rest of the frame
            out_valid <= 1'b1;
            out.sof <= 1'b0;
            out.eof <= 1'b1;
            out.keep <= 4'b0000;
            out.data <= '0;
            out.bad <= 1'b1;
            out.err <= RxAbort;
            out_mcrc <= 1'b0;
            abort_pending <= 1'b0;
            cut <= 1'b1;
            state <= FragDrain;
          end else if (take) begin
            out_valid <= 1'b1;
            out.sof <= 1'b0;
            out.bad <= in.bad;
            out.err <= in.err;
            out_mcrc <= end_here;
            packet_bytes <= packet_bytes + SizeW'(in_bytes);
            left <= left - SizeW'(in_bytes);
            if (shift) begin
              out.data <= {in.data[23:0], carry};
              carry <= in.data[31:24];
              if (in.eof && in_bytes != 3'd4) begin
                out.eof <= 1'b1;
                out.keep <= keep_of(in_bytes + 3'd1);
                state <= FragIdle;
              end else begin
                out.eof <= 1'b0;
                out.keep <= 4'b1111;
                out.bad <= 1'b0;
                out.err <= RxOk;
                flush <= in.eof || end_here;
                flush_final <= in.eof;
              end
            end else begin
              out.data <= in.data;
              out.keep <= in.keep;
              out.eof  <= in.eof || end_here;
              if (in.eof) begin
                state <= FragIdle;
              end else if (end_here) begin
                state <= FragSuspended;
              end
            end
          end
        end

        FragSuspended: begin
          if (abort_pending) begin
            // Abandon the remainder without a byte on the wire
            abort_pending <= 1'b0;
            abandon <= 1'b1;
            state <= FragDrain;
          end else if (take) begin
            // Resume with a continuation, one byte behind the frame words
            out_valid <= 1'b1;
            out.sof <= 1'b1;
            out.data <= {in.data[23:0], fragment_code(fragment_count)};
            out.bad <= 1'b0;
            out.err <= RxOk;
            out_edit <= edit_q;
            out_delim <= DelimCont0;
            out_mcrc <= 1'b0;
            carry <= in.data[31:24];
            shift <= 1'b1;
            fragment_count <= fragment_count + 1'b1;
            packet_bytes <= CountBytes + SizeW'(in_bytes);
            left <= left - SizeW'(in_bytes);
            state <= FragPacket;
            if (in.eof && in_bytes != 3'd4) begin
              out.eof <= 1'b1;
              out.keep <= keep_of(in_bytes + 3'd1);
              out.bad <= in.bad;
              out.err <= in.err;
              state <= FragIdle;
            end else begin
              out.eof <= 1'b0;
              out.keep <= 4'b1111;
              flush <= in.eof;
              flush_final <= in.eof;
            end
          end
        end

        default: begin
          if (take && in.eof) begin
            state <= FragIdle;
          end
        end
      endcase
    end
  end

  assign active = state == FragPacket || state == FragSuspended;
  assign in_packet = state == FragPacket;
  assign remain = left;

  // The mPacket on its way still takes frame words, or holds a byte behind
  // its count byte for its next word
  assign taking = state == FragPacket && !flush;
  assign carry_held = state == FragPacket && shift;

  // Frame bytes still to take before the first allowed boundary, or to the
  // end of the frame when none is left
  always_comb begin
    logic [SizeW-1:0] need;
    need = (packet_bytes + CheckBytes >= min_bytes) ? '0 : min_bytes - packet_bytes - CheckBytes;
    first_bytes = (need + SizeW'(3)) & ~SizeW'(3);
    if (first_bytes == '0) first_bytes = WordBytes;
    split_ok = first_bytes < left && left - first_bytes + CountBytes + CheckBytes >= min_bytes;
    to_boundary = split_ok ? first_bytes : left;
  end

  // Find the boundary where an express frame picked now ends the mPacket.
  // The mPacket runs on while the frame is on its way, so the boundary lies
  // at least the lead ahead, and past the last allowed one the rest of the
  // frame follows.
  always_comb begin
    ahead_bytes = (first_bytes < LeadBytes) ? LeadBytes : first_bytes;
    split_ahead = ahead_bytes < left &&
        left - ahead_bytes + CountBytes + CheckBytes >= min_bytes;
  end

  // Bound the bytes to that boundary over this cycle and the next, so that
  // the fragment end time can be summed a cycle later. A word taken brings
  // the boundary at most 4 bytes nearer, except past the last allowed one,
  // where the rest of the frame follows. A new mPacket has no allowed
  // boundary beyond twice the minimum, which is more than the lead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_packet <= 1'b0;
      bound <= '0;
    end else if (clear) begin
      bound_packet <= 1'b0;
      bound <= '0;
    end else begin
      bound_packet <= state == FragPacket || (take && state != FragDrain);
      if (take && (state == FragIdle || state == FragSuspended)) begin
        bound <= min_bytes << 1;
      end else if (state != FragPacket) begin
        bound <= '0;
      end else if (!split_ahead || left < min_bytes + ahead_bytes + SizeW'(3)) begin
        bound <= left;
      end else begin
        bound <= ahead_bytes;
      end
    end
  end

  // Fragment counts use the SMD-S codes
  function automatic logic [7:0] fragment_code(logic [1:0] count);
    unique case (count)
      2'd0: return DelimStart0;
      2'd1: return DelimStart1;
      2'd2: return DelimStart2;
      default: return DelimStart3;
    endcase
  endfunction

  function automatic logic [3:0] keep_of(logic [2:0] count);
    unique case (count)
      3'd1: return 4'b0001;
      3'd2: return 4'b0011;
      3'd3: return 4'b0111;
      default: return 4'b1111;
    endcase
  endfunction

`ifndef SYNTHESIS
  in_held :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      in_valid && !in_ready |=> in_valid && $stable(
      in
  ));

  out_held :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      out_valid && !out_ready |=> out_valid && $stable(
      out
  ));

  // A frame starts in the idle state and its length matches its words
  start_at_sof :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      take && state == FragIdle |-> in.sof);

  no_sof_inside :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      take && state != FragIdle |-> !in.sof);

  length_matches :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      take && state != FragDrain |-> in.eof == (state == FragIdle ?
      SizeW'(in_len) <= WordBytes : left <= WordBytes));

  // Every mPacket but the last keeps both sides at the minimum
  ended_at_minimum :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      take && end_here |-> packet_bytes + WordBytes + CheckBytes >= min_bytes);
`endif

endmodule
