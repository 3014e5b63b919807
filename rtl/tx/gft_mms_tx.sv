// Merge sublayer transmitter

module gft_mms_tx
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type edit_t = gft_edit_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  gft_now_t                    now,
    input  gft_port_cfg_t               port_cfg,
    input  gft_gate_status_t            gate,
    input  logic                        hold,
    input  logic             [     1:0] abort,
    input  logic             [    31:0] line_free_ns,
    input  logic             [    31:0] pre_until_ns,
    input  logic                        exp_due,
    input  logic             [MaxClasses-1:0] pre_withhold,
    input  logic                        tx_slot,
    input  logic                        term_sent,
    input  logic                        exp_valid,
    output logic                        exp_ready,
    input  gft_word_t                   exp,
    input  edit_t                       exp_edit,
    input  logic                        pre_valid,
    output logic                        pre_ready,
    input  gft_word_t                   pre,
    input  edit_t                       pre_edit,
    input  logic             [LenW-1:0] pre_len,
    output logic                        out_valid,
    input  logic                        out_ready,
    output gft_word_t                   out,
    output edit_t                       out_edit,
    output logic             [     7:0] out_delim,
    output logic                        mac_abort,
    output logic                        pre_active,
    output logic             [    31:0] pre_frag_end_ns,
    output logic             [    31:0] pre_fin_ns,
    output logic             [     1:0] cut,
    output logic                        hold_start,
    output logic                        abandon,
    output logic                        pre_end_valid,
    output logic                        pre_end_cut,
    output logic                        pre_sending,
    output logic                        pre_begin
);

  // Bytes behind the fragmenter (its register, the check stage and the MAC)
  // and the gap, added to the bytes up to the next allowed boundary
  localparam logic [LenW+3:0] LineBytes = (LenW + 4)'(44);

  // A continuation adds its Start, preamble, delimiter, count byte and check
  // value to the frame bytes left
  localparam logic [31:0] ContExtraBytes = 32'd13;
  // The worst delay from a resume to its Start is taken as that of a pick,
  // and one cycle more covers the register of the check
  localparam logic [31:0] ResumeLeadNs = 32'd413;
  localparam logic [31:0] MarginNs = 32'd25;
  // The scheduler ends a frame whose close is within 200 ns, and its end
  // reaches this unit four cycles after the first word is taken
  localparam logic [31:0] StartLeadNs = 32'd250;
  localparam int unsigned GateIdxW = $clog2(MaxGates);

  // The MAC takes words on a grid of 64/25 cycles. Times on it are kept in
  // units of 1/25 cycle (0.5 ns at the nominal rate), 16 units a byte.
  localparam int unsigned GridW = 9;
  localparam logic [GridW-1:0] CycleUnits = GridW'(25);
  localparam logic [GridW-1:0] WordUnits = GridW'(64);
  // From the grid point of the next word to its last byte: the slot up to
  // 24 units after the point, the word register, the 12 and 13 ns steps of
  // the time base and the word's own bytes beyond the bytes counted
  localparam logic [31:0] WireTailUnits = 32'd115;
  localparam logic [31:0] StartNs = 32'd64;
  // Terminate, gap, Start and preamble between two mPackets, at most
  localparam logic [31:0] GapBytes = 32'd24;
  localparam int unsigned StageW = 5;

  typedef struct packed {
    edit_t      edit;
    logic [7:0] delim;
  } side_t;

  typedef enum logic [1:0] {
    OwnNone,
    OwnExpress,
    OwnPreempt
  } owner_e;

  logic soft_reset;
  logic express_waiting;
  logic stop;
  logic final_room;
  logic line_clear;
  logic refuse;
  logic starved;
  logic missed;
  logic pre_end_now;

  logic exp_out_valid;
  logic exp_out_ready;
  gft_word_t exp_out;
  edit_t exp_out_edit;

  logic frag_valid;
  logic frag_ready;
  gft_word_t frag_word;
  edit_t frag_edit;
  logic [7:0] frag_delim;
  logic frag_mcrc;
  logic frag_active;
  logic frag_in_packet;
  logic [LenW:0] frag_to_boundary;
  logic frag_bound_packet;
  logic [LenW:0] frag_bound;
  logic owned;
  logic frag_cut;
  logic frag_abandon;
  logic [LenW:0] frag_remain;
  logic frag_taking;
  logic frag_opening;
  logic frag_carry;
  logic resume_fits;

  logic pre_pop;
  logic [3:0] enter_bytes;
  logic [2:0] leave_bytes;
  logic [3:0] frag_bytes;
  logic [StageW-1:0] stage_bytes;
  logic [1:0] stage_ends;
  logic on_wire;
  logic [GridW-1:0] grid_q;
  logic [GridW-1:0] grid_now;
  logic [31:0] left_bytes;
  logic [31:0] ahead_units;

  logic pre_out_valid;
  logic pre_out_ready;
  gft_word_t pre_out;
  side_t pre_out_side;
  side_t frag_side;

  owner_e owner;
  owner_e sel;
  logic hold_q;

  logic final_valid;
  logic final_good;
  logic final_done;
  logic tail_done;
  logic pre_drop;
  logic pre_drained;
  logic frame_end_pop;
  logic first_whole;

  assign soft_reset = port_cfg.soft_reset;

  // Express frames take their FCS here
  gft_tx_fcs #(
      .CFG   (CFG),
      .side_t(edit_t)
  ) u_express_fcs (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (soft_reset),
      .in_valid (exp_valid),
      .in_ready (exp_ready),
      .in       (exp),
      .in_side  (exp_edit),
      .in_mcrc  (1'b0),
      .out_valid(exp_out_valid),
      .out_ready(exp_out_ready),
      .out      (exp_out),
      .out_side (exp_out_edit)
  );

  // Stop the preemptable frame for a waiting express frame or a hold
  assign express_waiting = exp_valid || exp_out_valid;
  assign stop = express_waiting || hold;

  // Start a preemptable frame once the last one has left for the MAC, so
  // that pre_active drops between frames
  assign line_clear = !pre_out_valid && owner != OwnPreempt;

  // Refuse a frame at its first word when its gate is shut or closes before
  // the scheduler's end could reach the MAC, or when the scheduler withholds
  // it behind an older frame of its class still to be resent. The refusal
  // ends the frame as an abort does while the word is still in the
  // fragmenter, so the MAC drops it before its Start and the frame is
  // reported cut for a resend.
  always_ff @(posedge clk or negedge rst_n) begin
    logic [31:0] close_ns;
    if (!rst_n) begin
      refuse <= 1'b0;
    end else begin
      close_ns = gate.open_until[pre_edit.tc];
      refuse <= !soft_reset && pre_valid && pre_ready && pre.sof &&
          (pre_withhold[pre_edit.tc] || !gate.open[GateIdxW'(pre_edit.tc)] ||
           $signed(close_ns - now.lin[31:0] - StartLeadNs) < 0);
    end
  end

  // End the frame when its mPacket on the wire runs dry. The MAC has
  // already sent the Error word and drops the rest of the mPacket, so the
  // frame is cut as at an abort and no continuation of it follows.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      missed <= 1'b0;
    end else begin
      missed <= !soft_reset && on_wire && owner == OwnPreempt && !pre_out_valid && !pre_drop;
    end
  end

  assign starved = tx_slot && missed;
  assign pre_end_now = abort[1] || refuse || starved;

  gft_mms_frag #(
      .CFG   (CFG),
      .edit_t(edit_t)
  ) u_frag (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (soft_reset),
      .min_frag   (port_cfg.min_frag),
      .stop       (stop),
      .start_ok   (line_clear && !exp_due),
      .resume_ok  (resume_fits && !exp_due),
      .abort      (pre_end_now),
      .in_valid   (pre_valid),
      .in_ready   (pre_ready),
      .in         (pre),
      .in_edit    (pre_edit),
      .in_len     (pre_len),
      .out_valid  (frag_valid),
      .out_ready  (frag_ready),
      .out        (frag_word),
      .out_edit   (frag_edit),
      .out_delim  (frag_delim),
      .out_mcrc   (frag_mcrc),
      .active     (frag_active),
      .in_packet  (frag_in_packet),
      .to_boundary(frag_to_boundary),
      .bound_packet(frag_bound_packet),
      .bound      (frag_bound),
      .remain     (frag_remain),
      .taking     (frag_taking),
      .opening    (frag_opening),
      .carry_held (frag_carry),
      .cut        (frag_cut),
      .abandon    (frag_abandon)
  );

  // A frame starts and a suspended frame resumes only while no express
  // frame is picked and not yet started, because the projection of such a
  // pick took the preemptable line as free, and a first mPacket that begins
  // behind the pick may have no allowed boundary before the express P. The
  // scheduler picks no express frame in the cycle of a start or resume, nor
  // until its fragment end reaches the projection.
  assign pre_begin = frag_opening;

  assign pre_sending = frag_in_packet;

  // Resume a suspended frame only when all of it that is left ends before
  // its gate closes
  always_ff @(posedge clk or negedge rst_n) begin
    logic [31:0] last_ns;
    if (!rst_n) begin
      resume_fits <= 1'b0;
    end else begin
      last_ns = now.lin[31:0] + ResumeLeadNs + MarginNs +
          ((32'(frag_remain) + ContExtraBytes) << 3);
      resume_fits <= $signed(pre_until_ns - last_ns) >= 0;
    end
  end

  // Preemptable mPackets take their check value here
  assign frag_side = '{edit: frag_edit, delim: frag_delim};

  gft_tx_fcs #(
      .CFG   (CFG),
      .side_t(side_t)
  ) u_preempt_fcs (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (soft_reset),
      .in_valid (frag_valid),
      .in_ready (frag_ready),
      .in       (frag_word),
      .in_side  (frag_side),
      .in_mcrc  (frag_mcrc),
      .out_valid(pre_out_valid),
      .out_ready(pre_out_ready),
      .out      (pre_out),
      .out_side (pre_out_side)
  );

  // Give the line to an express frame first, and keep it with the mPacket
  // that holds it until its last word
  always_comb begin
    if (owner != OwnNone) begin
      sel = owner;
    end else if (exp_out_valid) begin
      sel = OwnExpress;
    end else if (pre_out_valid) begin
      sel = OwnPreempt;
    end else begin
      sel = OwnNone;
    end
  end

  always_comb begin
    out_valid = 1'b0;
    out = exp_out;
    out_edit = exp_out_edit;
    out_delim = DelimExpress;
    unique case (sel)
      OwnExpress: begin
        out_valid = exp_out_valid;
      end
      OwnPreempt: begin
        out_valid = pre_out_valid;
        out = pre_out;
        out_edit = pre_out_side.edit;
        out_delim = pre_out_side.delim;
      end
      default: ;
    endcase
  end

  assign exp_out_ready = out_ready && sel == OwnExpress;
  assign pre_out_ready = out_ready && sel == OwnPreempt;

  // Line owner, locked from the first word offered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner <= OwnNone;
    end else if (soft_reset) begin
      owner <= OwnNone;
    end else if (out_valid) begin
      owner <= (out_ready && out.eof) ? OwnNone : sel;
    end
  end

  // Pass an abort to the MAC for the context that holds the line. The
  // preemptable side stays asserted until the ended frame has drained, so
  // that the MAC cuts an mPacket already on the wire and drops every later
  // one of the frame before its Start. It follows the word offered rather
  // than the owner, which is set a cycle after the first offer, in which
  // the MAC could otherwise send the Start.
  assign mac_abort = (abort[0] && owner == OwnExpress) ||
      ((pre_end_now || pre_drop) && sel == OwnPreempt);

  // The last word of a frame, whole or cut, leaves for the MAC
  assign frame_end_pop = pre_pop && pre_out.eof && final_valid && final_good;

  // Nothing of the ended frame is left in the fragmenter or after it
  assign pre_drained = !frag_active && !frag_valid && !pre_out_valid && owner != OwnPreempt;

  // Mark a preemptable frame ended by an abort until it has drained
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_drop <= 1'b0;
    end else if (soft_reset) begin
      pre_drop <= 1'b0;
    end else if (pre_end_now && pre_active && !frame_end_pop) begin
      pre_drop <= 1'b1;
    end else if (pre_drained) begin
      pre_drop <= 1'b0;
    end
  end

  // Note a frame whose first mPacket left whole, so that its end before the
  // final mPacket counts as an abandoned remainder
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_whole <= 1'b0;
    end else if (soft_reset || frame_end_pop || (pre_drop && pre_drained)) begin
      first_whole <= 1'b0;
    end else if (pre_pop && pre_out.eof && pre_out.keep != 4'b0000 && !pre_drop &&
                 pre_out_side.delim inside {DelimStart0, DelimStart1, DelimStart2, DelimStart3}) begin
      first_whole <= 1'b1;
    end
  end

  // Line state for the scheduler
  assign pre_active = frag_active || frag_valid || pre_out_valid || owner == OwnPreempt;

  // Sum the fragment end time a cycle behind the fragmenter's bound, which
  // covers this cycle and the next, to keep the boundary search and the
  // 32-bit sum in separate cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned <= 1'b0;
    end else begin
      owned <= owner == OwnPreempt || (out_valid && sel == OwnPreempt);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_frag_end_ns <= '0;
    end else if (frag_bound_packet || owned) begin
      pre_frag_end_ns <= now.lin[31:0] + 32'({LineBytes, 3'b000}) +
          (frag_bound_packet ? 32'({frag_bound, 3'b000}) : '0);
    end else begin
      pre_frag_end_ns <= line_free_ns;
    end
  end

  // Bytes of preemptable mPackets in the check stage, the check values
  // included, that the MAC has not taken yet, and the number of their ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_bytes <= '0;
      stage_ends <= '0;
      on_wire <= 1'b0;
      grid_q <= '0;
    end else if (soft_reset) begin
      stage_bytes <= '0;
      stage_ends <= '0;
      on_wire <= 1'b0;
    end else begin
      stage_bytes <= stage_bytes + StageW'(enter_bytes) - StageW'(leave_bytes);
      stage_ends <= stage_ends + 2'(frag_valid && frag_ready && frag_word.eof) -
          2'(pre_pop && pre_out.eof);
      if (pre_pop) begin
        on_wire <= !pre_out.eof;
        grid_q  <= (on_wire ? grid_now : '0) - CycleUnits;
      end else if (!(grid_q[GridW-1] && !grid_q[GridW-2])) begin
        grid_q <= grid_q - CycleUnits;
      end
    end
  end

  assign pre_pop = pre_out_valid && pre_out_ready;

  // Keep the grid point of the last word taken, relative to this cycle. A
  // word taken in a slot lies at most 24 units after its point, so the slot
  // itself and the last point plus one word both bound the point from above,
  // and the lesser of the two is kept. The pacing steps through every phase
  // within 25 words, so the bound soon meets the grid. Counting in cycles
  // keeps the figure from drifting while the time base runs at another rate.
  always_comb begin
    grid_now = grid_q + WordUnits;
    if (!grid_now[GridW-1] && grid_now != '0) begin
      grid_now = '0;
    end
  end

  assign enter_bytes = word_bytes(frag_word.keep, frag_word.eof, frag_valid && frag_ready);
  assign leave_bytes = pre_pop ? gft_keep_bytes(pre_out.keep) : '0;
  assign frag_bytes  = word_bytes(frag_word.keep, frag_word.eof, frag_valid);

  // Latest last byte of the preemptable mPackets on their way, for the
  // scheduler's early end. While an express frame waits the mPacket ends at
  // its next allowed boundary. Under a hold alone it is counted to the end
  // of its frame, because the hold can be released before the boundary.
  always_comb begin
    logic [LenW:0] to_take;
    logic [1:0] ends;
    to_take = '0;
    if (frag_taking) begin
      to_take = express_waiting ? frag_to_boundary : frag_remain;
    end
    ends = stage_ends + 2'(frag_valid && frag_word.eof) + 2'(frag_in_packet);
    left_bytes = 32'(stage_bytes) + 32'(frag_bytes) + 32'(to_take);
    if (frag_in_packet) begin
      left_bytes = left_bytes + 32'd4 + 32'(frag_carry);
    end
    if (ends > 2'd1) begin
      left_bytes = left_bytes + ((32'(ends) - 32'd1) * GapBytes);
    end
  end

  assign ahead_units = 32'($signed(grid_q)) + WireTailUnits + (left_bytes << 4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_fin_ns <= '0;
    end else if (on_wire) begin
      // Count from the grid point of the last word taken, because the MAC
      // takes one word of the mPacket in every slot. Time base units run up
      // to 1,000 ppm fast, which the added 1/512 covers.
      pre_fin_ns <= now.lin[31:0] + ((ahead_units + 32'd1) >> 1) + (ahead_units >> 10);
    end else if (left_bytes != '0) begin
      // Leave out the gap ahead of an mPacket not yet on the wire. It has
      // at least 64 bytes, so it still ends beyond the abort lead.
      pre_fin_ns <= now.lin[31:0] + StartNs + (left_bytes << 3);
    end else begin
      pre_fin_ns <= now.lin[31:0];
    end
  end

  // Report the end of each preemptable frame to its reader, in order. A frame
  // has left whole once the MAC has taken its last word, because an abort
  // no longer reaches it then. A frame cut or abandoned in the fragmenter
  // ends with that event. A frame ended after the fragmenter has taken its
  // last word is reported cut when the MAC drops that word.
  gft_fifo #(
      .T    (logic),
      .Depth(2)
  ) u_final (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (soft_reset),
      .in_valid (frag_valid && frag_ready && frag_word.eof),
      .in_ready (final_room),
      .in_data  (!frag_mcrc && frag_word.keep != 4'b0000),
      .out_valid(final_valid),
      .out_ready(pre_pop && pre_out.eof),
      .out_data (final_good),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign final_done = frame_end_pop && !pre_drop;
  assign tail_done  = frame_end_pop && pre_drop;

  // A frame whose last word is full has left whole only once the MAC has
  // sent its Terminate in the next slot, because a soft reset puts an Error
  // word there. Its end waits for that slot, and the end of a next frame
  // cut meanwhile waits behind it.
  logic end_now;
  logic end_waits;
  logic whole_owed;
  logic cut_owed;

  assign end_now = !soft_reset && (final_done || tail_done || frag_abandon || frag_cut);
  assign end_waits = final_done && pre_out.keep == 4'b1111;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_end_valid <= 1'b0;
      pre_end_cut   <= 1'b0;
      whole_owed    <= 1'b0;
      cut_owed      <= 1'b0;
    end else if (soft_reset) begin
      pre_end_valid <= 1'b0;
      whole_owed    <= 1'b0;
      cut_owed      <= 1'b0;
    end else if (whole_owed) begin
      pre_end_valid <= term_sent;
      pre_end_cut   <= 1'b0;
      whole_owed    <= !term_sent;
      cut_owed      <= cut_owed || end_now;
    end else if (cut_owed) begin
      pre_end_valid <= 1'b1;
      pre_end_cut   <= 1'b1;
      cut_owed      <= end_now;
    end else begin
      pre_end_valid <= end_now && !end_waits;
      pre_end_cut   <= !final_done;
      whole_owed    <= end_now && end_waits;
    end
  end

  // Events for the counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      hold_start <= 1'b0;
      abandon <= 1'b0;
      cut <= '0;
    end else begin
      hold_q <= hold && port_cfg.preempt_en;
      hold_start <= hold && port_cfg.preempt_en && !hold_q;
      abandon <= !soft_reset && pre_drop && pre_drained && first_whole;
      cut[0] <= abort[0] && owner == OwnExpress && !soft_reset;
      cut[1] <= (frag_cut || tail_done) && !soft_reset;
    end
  end

  // Bytes a word brings to the wire, with the check value after a last word
  function automatic logic [3:0] word_bytes(logic [3:0] keep, logic last, logic valid);
    logic [3:0] bytes;
    bytes = 4'(gft_keep_bytes(keep));
    if (last && keep != 4'b0000) begin
      bytes = bytes + 4'd4;
    end
    return valid ? bytes : 4'd0;
  endfunction

  // Only the low time bits, the preemption fields and the gates of the
  // classes are used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{now, port_cfg, gate};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // At most one end waits behind a Terminate
  end_owed_once :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset)
      (whole_owed || cut_owed) && end_now |-> !cut_owed && !final_done);

  final_fits :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset)
      frag_valid && frag_ready && frag_word.eof |-> final_room);

  express_held :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset)
      exp_valid && !exp_ready |=> exp_valid && $stable(
      exp
  ));

  out_held :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset)
      out_valid && !out_ready |=> out_valid && $stable(
      out
  ) && $stable(
      out_delim
  ));

  // Follow each continuation from its resume to its last word
  logic [31:0] check_until;
  logic check_armed;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_armed <= 1'b0;
      check_until <= '0;
    end else if (soft_reset) begin
      check_armed <= 1'b0;
    end else if (frag_valid && frag_ready && frag_word.sof &&
                 frag_delim inside {DelimCont0, DelimCont1, DelimCont2, DelimCont3}) begin
      check_armed <= 1'b1;
      check_until <= pre_until_ns;
    end else if (pre_out_valid && pre_out_ready && pre_out.eof) begin
      check_armed <= 1'b0;
    end
  end

  // A resumed continuation leaves for the MAC before the close it was
  // resumed under, the word slot of its last word included
  continuation_before_close :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset)
      check_armed && pre_out_valid && pre_out_ready && pre_out.eof && pre_out.keep != 4'b0000
      |-> $signed(check_until - now.lin[31:0] - 32'd32) >= 0)
  else
    $error(
        "gft_mms_tx: continuation ends at %0d ns, its gate closes at %0d ns",
        $sampled(
            now.lin[31:0]
        ),
        $sampled(
            check_until
        )
    );

  // The check stage holds one word and an FCS tail at most
  stage_count_kept :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset)
      stage_bytes <= StageW'(8) && stage_ends <= 2'd1);

  stage_bytes_taken :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset)
      StageW'(leave_bytes) <= stage_bytes);

  // A new mPacket begins only on a free line
  sof_on_free_line :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset)
      out_valid && out.sof |-> owner == OwnNone || $past(
      out_valid && !out_ready
  ));

  // An ended frame has left the fragmenter within the close bound, because
  // its reader closes it at its next word. Cycles in which an express frame
  // holds or waits for the line do not count, because the cut word of the
  // ended mPacket waits for them.
  localparam int unsigned CloseBoundCycles = 26;
  int unsigned drop_age;
  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset || !pre_drop) drop_age <= 0;
    else if (!express_waiting && owner != OwnExpress) drop_age <= drop_age + 1;
  end

  drop_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset) drop_age <= CloseBoundCycles)
  else
    $error("gft_mms_tx: ended preemptable frame still drains %0d cycles after its end", drop_age);

  // A preemptable mPacket starts or resumes only in a cycle announced to the
  // scheduler
  begin_announced :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset)
      pre_valid && pre_ready && (pre.sof || (frag_active && !frag_in_packet)) |-> pre_begin);

  // A refused frame's first word is still in the fragmenter
  refused_before_mac :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset)
      refuse |-> frag_valid && frag_word.sof);
`endif

endmodule
