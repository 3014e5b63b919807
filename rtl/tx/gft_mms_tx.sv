// Merge sublayer transmitter

module gft_mms_tx
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type edit_t = gft_edit_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  gft_now_t                 now,
    input  gft_port_cfg_t            port_cfg,
    input  logic                     hold,
    input  logic          [     1:0] abort,
    input  logic          [    31:0] line_free_ns,
    input  logic          [    31:0] pre_until_ns,
    input  logic                     exp_valid,
    output logic                     exp_ready,
    input  gft_word_t                exp,
    input  edit_t                    exp_edit,
    input  logic                     pre_valid,
    output logic                     pre_ready,
    input  gft_word_t                pre,
    input  edit_t                    pre_edit,
    input  logic          [LenW-1:0] pre_len,
    output logic                     out_valid,
    input  logic                     out_ready,
    output gft_word_t                out,
    output edit_t                    out_edit,
    output logic          [     7:0] out_delim,
    output logic                     mac_abort,
    output logic                     pre_active,
    output logic          [    31:0] pre_frag_end_ns,
    output logic          [    31:0] pre_fin_ns,
    output logic          [     1:0] cut,
    output logic                     hold_start,
    output logic                     abandon,
    output logic                     pre_end_valid,
    output logic                     pre_end_cut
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
  logic stop;
  logic final_room;
  logic line_clear;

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
  logic frag_cut;
  logic frag_abandon;
  logic [LenW:0] frag_remain;
  logic resume_fits;

  logic pre_out_valid;
  logic pre_out_ready;
  gft_word_t pre_out;
  side_t pre_out_side;
  side_t frag_side;

  owner_e owner;
  owner_e sel;
  logic hold_q;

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
  assign stop = exp_valid || exp_out_valid || hold;

  // Start a preemptable frame once the last one has left for the MAC, so
  // that pre_active drops between frames
  assign line_clear = !pre_out_valid && owner != OwnPreempt;

  gft_mms_frag #(
      .CFG   (CFG),
      .edit_t(edit_t)
  ) u_frag (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (soft_reset),
      .min_frag   (port_cfg.min_frag),
      .stop       (stop),
      .line_clear (line_clear),
      .resume_ok  (resume_fits),
      .abort      (abort[1]),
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
      .remain     (frag_remain),
      .cut        (frag_cut),
      .abandon    (frag_abandon)
  );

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

  // Pass an abort to the MAC for the context that holds the line
  assign mac_abort  = (abort[0] && owner == OwnExpress) || (abort[1] && owner == OwnPreempt);

  // Line state for the scheduler
  assign pre_active = frag_active || frag_valid || pre_out_valid || owner == OwnPreempt;

  always_ff @(posedge clk or negedge rst_n) begin
    logic [LenW+3:0] bytes;
    if (!rst_n) begin
      pre_frag_end_ns <= '0;
    end else begin
      bytes = LineBytes + (frag_in_packet ? (LenW + 4)'(frag_to_boundary) : '0);
      if (frag_in_packet || owner == OwnPreempt) begin
        pre_frag_end_ns <= now.lin[31:0] + 32'({bytes, 3'b000});
      end else begin
        pre_frag_end_ns <= line_free_ns;
      end
    end
  end

  // Earliest last byte of the preemptable mPacket on the wire, from the
  // bytes still to take, the check value and the full words on their way to
  // the MAC. A last word can be short, so it is left out, and one word less
  // covers the pacing phase, so that a frame that fits its close is never
  // ended.
  always_ff @(posedge clk or negedge rst_n) begin
    logic [31:0] bytes;
    if (!rst_n) begin
      pre_fin_ns <= '0;
    end else begin
      bytes = '0;
      if (frag_in_packet) begin
        bytes = 32'(stop ? frag_to_boundary : frag_remain) + 32'd4;
      end
      if (frag_valid && !frag_word.eof) begin
        bytes = bytes + 32'd4;
      end
      if (pre_out_valid && !pre_out.eof) begin
        bytes = bytes + 32'd4;
      end
      pre_fin_ns <= now.lin[31:0] + ((bytes > 32'd4) ? (bytes - 32'd4) << 3 : '0);
    end
  end

  // Report the end of each preemptable frame to its reader, in order. A frame
  // has left whole once its final mPacket has passed to the MAC, because an
  // abort no longer reaches it then. A cut or abandoned frame ends with its
  // cut or abandon event.
  logic final_valid;
  logic final_good;
  logic final_done;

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
      .out_ready(pre_out_valid && pre_out_ready && pre_out.eof),
      .out_data (final_good),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign final_done = pre_out_valid && pre_out_ready && pre_out.eof && final_valid && final_good;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_end_valid <= 1'b0;
      pre_end_cut   <= 1'b0;
    end else begin
      pre_end_valid <= !soft_reset && (final_done || frag_abandon || frag_cut ||
                                       (abort[1] && owner == OwnPreempt && !frag_active));
      pre_end_cut <= !final_done;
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
      abandon <= frag_abandon;
      cut[0] <= abort[0] && owner == OwnExpress && !soft_reset;
      cut[1] <= (frag_cut || (abort[1] && owner == OwnPreempt && !frag_active)) && !soft_reset;
    end
  end

  // Only the low time bits and the preemption fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{now, port_cfg};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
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

  // A new mPacket begins only on a free line
  sof_on_free_line :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset)
      out_valid && out.sof |-> owner == OwnNone || $past(
      out_valid && !out_ready
  ));
`endif

endmodule
