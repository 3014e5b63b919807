// Egress reader for one egress context

module gft_egr_reader
  import gft_pkg::*;
#(
    parameter  gft_cfg_t    CFG         = GftCfgBuild,
    parameter  int unsigned Port        = 0,
    parameter  type         pick_t      = gft_pick_t,
    parameter  type         frame_row_t = gft_frame_row_t,
    parameter  type         word_t      = gft_word_t,
    parameter  type         edit_t      = gft_edit_t,
    parameter  type         port_cfg_t  = gft_port_cfg_t,
    parameter  type         drop_ev_t   = gft_drop_ev_t,
    // Keep each frame's reference until the transmit path reports its end
    parameter  bit          KeepToEnd   = 1'b1,
    // Stop sending a frame that the MAC has already ended on the wire
    parameter  bit          EndEarly    = 1'b1,
    localparam int unsigned BeatBits    = gft_beat_bits(CFG),
    localparam int unsigned Bpc         = gft_beats_per_cell(CFG),
    localparam int unsigned BeatW       = (Bpc > 1) ? $clog2(Bpc) : 1,
    localparam int unsigned NumClasses  = CFG.num_classes
) (
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the soft reset is used
    input port_cfg_t port_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Pick from the scheduler
    input  logic  pick_valid,
    output logic  pick_ready,
    input  pick_t pick,

    // Head the scheduler expects to pick next, read ahead while idle
    input  logic             ahead_valid,
    input  logic [CellW-1:0] ahead_frame,
    output logic             ahead_ready,

    // Frame table row
    output logic                   ft_rd_valid,
    output logic       [CellW-1:0] ft_rd_frame,
    input  logic                   ft_rd_ready,
    input  logic                   ft_rd_rsp_valid,
    input  frame_row_t             ft_rd_row,

    // Cell chain
    output logic             nx_rd_valid,
    output logic [CellW-1:0] nx_rd_cell,
    input  logic             nx_rd_ready,
    input  logic             nx_rd_rsp_valid,
    input  logic [CellW-1:0] nx_rd_next,

    // Beats
    output logic                rd_valid,
    output logic [   CellW-1:0] rd_cell,
    output logic [   BeatW-1:0] rd_beat,
    input  logic                rd_ack,
    input  logic                rd_data_valid,
    input  logic [BeatBits-1:0] rd_data,
    // The beat asked for is among the first 32 bytes of its frame
    output logic                rd_lead,

    // Transmit stream
    output logic             out_valid,
    input  logic             out_ready,
    output word_t            out,
    output edit_t            out_edit,
    output logic  [LenW-1:0] out_len,

    // Reference release
    output logic             ref_dec_valid,
    output logic [CellW-1:0] ref_dec_frame,
    input  logic             ref_dec_ready,

    // End of each frame on the wire, in order, and a frame to send again
    input  logic                   done_valid,
    input  logic                   done_cut,
    output logic                   resend_valid,
    input  logic                   resend_ready,
    output pick_t                  resend,
    // Classes with no resend held by the scheduler, classes with a resend
    // still in this reader, and those of them whose resend was a held
    // resend picked again
    input  logic  [NumClasses-1:0] resend_free,
    output logic  [NumClasses-1:0] resend_classes,
    output logic  [NumClasses-1:0] again_classes,

    // Start of a frame of this context on the wire, and the copies that a
    // soft reset drops
    input  logic     start_valid,
    output logic     drop_ev_valid,
    output drop_ev_t drop_ev
);

  localparam bit IsCpu = (Port == gft_cpu_port(CFG));
  localparam int unsigned Lanes = BeatBits / 32;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned BeatBytes = BeatBits / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned DataDepth = 3;
  // Beats that hold the first 32 bytes of a frame, which the frame editor
  // needs before it starts
  localparam int unsigned LeadBeats = (32 + BeatBytes - 1) / BeatBytes;
  localparam int unsigned LeadW = $clog2(LeadBeats + 1);
  localparam int unsigned DataCountW = $clog2(DataDepth + 1);
  localparam int unsigned CellCntW = LenW - 6;
  // Frames kept in the reader from their pick until they settle: records,
  // frames waiting for their end on the wire and frames waiting to be taken
  // back. The resends that the scheduler holds are kept there, not here.
  localparam int unsigned KeepDepth = 6;
  localparam int unsigned KeepW = $clog2(KeepDepth + 1);
  // Resends waiting to be taken back. A held resend picked into a full
  // reader leaves a seventh frame kept until it settles, and it needs a
  // place here if it is cut again.
  localparam int unsigned BackDepth = KeepDepth + 1;
  localparam int unsigned BackW = $clog2(BackDepth);
  localparam int unsigned IndexW = (NumClasses > 1) ? $clog2(NumClasses) : 1;

  // A frame that left the reader, and whether it is a held resend picked
  // again
  typedef struct packed {
    pick_t pick;
    logic  again;
  } kept_t;

  typedef enum logic [1:0] {
    FetchIdle,
    FetchReq,
    FetchWait
  } fetch_state_e;

  typedef enum logic [1:0] {
    NextIdle,
    NextReq,
    NextWait,
    NextHave
  } next_state_e;

  logic soft_reset;
  assign soft_reset = IsCpu ? 1'b0 : port_cfg.soft_reset;

  /* verilator lint_off UNUSEDSIGNAL */
  // The row's length, tail and tick are not edits
  function automatic edit_t edit_of(frame_row_t row);
    edit_t edit;
    edit = '0;
    edit.push = 1'b0;
    edit.pop = 1'b0;
    edit.rtag_op = RtagKeep;
    // Rewrite a received tag that leaves tagged, as a pop and a push.
    // Trapped copies reach the CPU unedited.
    if (row.trap == TrapNone) begin
      edit.push = !row.untag[Port];
      edit.pop = row.vlan_tagged;
      edit.rtag_op = row.rtag_op;
    end
    edit.tci = {row.pcp, 1'b0, row.vid};
    edit.seq = row.seq;
    edit.stomp = row.bad;
    edit.ts_req = row.ts_req;
    edit.src_port = row.src_port;
    edit.trap = row.trap;
    edit.stamp = row.stamp;
    return edit;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------
  // Frame records: the frame being sent and the one behind it

  logic [1:0][CellW-1:0] rec_frame;
  logic [1:0][LenW-1:0] rec_len;
  logic [1:0][ClassW-1:0] rec_tc;
  edit_t [1:0] rec_edit;
  logic [1:0] rec_row;
  logic [1:0] rec_again;
  logic [1:0] wr_ptr;
  logic [1:0] rd_ptr;
  logic [1:0] out_ptr;
  logic [1:0] rec_count;
  logic [1:0] rec_unread;
  logic flushing;
  logic keep_room;
  logic keep_spare;
  logic end_owed;
  logic cut_owed;
  logic [NumClasses-1:0] given;
  logic [NumClasses-1:0] given_again;
  logic given_pick;
  logic [NumClasses-1:0] back_classes;
  logic cut_now;

  assign rec_count  = wr_ptr - out_ptr;
  assign rec_unread = wr_ptr - rd_ptr;

  // ---------------------------------------------------------------------
  // Read-ahead of the expected head: its row and first beat

  logic ah_busy;
  logic [CellW-1:0] ah_frame;
  logic ah_row_wait;
  logic ah_row_have;
  edit_t ah_edit;
  logic ah_beat_req;
  logic ah_beat_flight;
  logic ah_beat_have;
  logic ah_start;
  logic ah_hit;
  logic ah_drop;
  logic ah_beat_go;
  logic ah_beat_ack;
  logic discard;
  logic calm;

  // ---------------------------------------------------------------------
  // Early end of the frame being sent

  logic end_early;
  logic early_fire;
  logic early_on_read;
  logic [LenW-1:0] skip_beats;
  logic nx_drop;

  // ---------------------------------------------------------------------
  // Row fetch

  fetch_state_e fetch_state;
  logic [CellW-1:0] fetch_frame;
  logic fetch_slot;
  logic rec_push;
  logic row_fill;
  logic ahead_fill;

  // Open the record at the pick so that the beats are read while the row is
  // still on its way. The row is needed only by the first word out. While
  // flushing, a pick is a resend handed back by the scheduler, whose record
  // is released without a read.
  // A pick waits while the reader owes the close of an ended frame, so
  // that its path to the wire starts after the close, and from the cycle a
  // cut end is reported until that frame has joined the resends, whose
  // classes the scheduler then holds back.
  // A held resend needs a place like any new frame, unless a younger resend
  // of its class waits here. Refusing it then could stop the reader for
  // good, and the younger one goes to the scheduler into the place that the
  // pick frees, so the reader keeps seven frames for a few cycles.
  assign given_pick = given[IndexW'(pick.tc)];
  assign cut_now = KeepToEnd && done_valid && done_cut && !soft_reset;
  assign pick_ready = (flushing || fetch_state == FetchIdle) && (rec_count < 2'd2) &&
      (flushing || ((keep_room || (given_pick && keep_spare && back_classes[IndexW'(pick.tc)])) &&
                    !end_owed && !cut_owed && !cut_now));
  assign ft_rd_valid = (fetch_state == FetchReq);
  assign ft_rd_frame = fetch_frame;
  assign rec_push = pick_valid && pick_ready;
  assign row_fill = (fetch_state == FetchWait) && ft_rd_rsp_valid && !ah_row_wait;
  assign ahead_fill = (fetch_state == FetchWait) && ft_rd_rsp_valid && ah_row_wait;

  // ---------------------------------------------------------------------
  // Read side: walk the chain and request beats

  logic rs_active;
  logic [CellW-1:0] rs_cell;
  logic rs_cell_valid;
  logic [BeatW-1:0] rs_beat;
  logic [LenW-1:0] rs_beats_left;
  logic [CellCntW-1:0] rs_cells_left;
  next_state_e nx_state;
  logic [CellW-1:0] rs_next;
  logic rs_load;
  logic rs_advance;
  logic [1:0] inflight;
  logic credit_ok;
  logic rs_req;
  logic beat_ack;
  logic last_in_cell;
  logic [LeadW-1:0] rs_lead_left;

  logic data_push;
  logic data_valid;
  logic data_pop;
  logic [BeatBits-1:0] data_beat;
  logic [DataCountW-1:0] data_count;

  assign credit_ok = (32'(data_count) + 32'(inflight)) < DataDepth;
  assign rs_load = !rs_active && ((rec_unread != '0) || rec_push) && !flushing;
  assign rs_req = rs_active && rs_cell_valid && credit_ok && !flushing && !end_early;
  assign ah_beat_go = ah_beat_req && !rs_active && ahead_valid && (ahead_frame == ah_frame);
  assign rd_valid = rs_req || ah_beat_go;
  assign rd_cell = rs_active ? rs_cell : ah_frame;
  assign rd_beat = rs_active ? rs_beat : '0;
  assign rd_lead = rs_active ? rs_lead_left != '0 : ah_beat_go;
  assign beat_ack = rs_req && rd_ack;
  assign ah_beat_ack = ah_beat_go && rd_ack;
  assign last_in_cell = (32'(rs_beat) == Bpc - 1);
  assign rs_advance = rs_active && !rs_cell_valid && (nx_state == NextHave);
  assign nx_rd_valid = (nx_state == NextReq) && !flushing && !end_early;
  assign nx_rd_cell = rs_cell;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_state   <= FetchIdle;
      fetch_frame   <= '0;
      fetch_slot    <= 1'b0;
      rec_row       <= '0;
      rec_again     <= '0;
      rec_frame     <= '0;
      rec_len       <= '0;
      rec_tc        <= '0;
      rec_edit      <= '0;
      wr_ptr        <= '0;
      rd_ptr        <= '0;
      rs_active     <= 1'b0;
      rs_cell       <= '0;
      rs_cell_valid <= 1'b0;
      rs_beat       <= '0;
      rs_beats_left <= '0;
      rs_cells_left <= '0;
      rs_lead_left  <= '0;
      nx_state      <= NextIdle;
      rs_next       <= '0;
      inflight      <= '0;
      nx_drop       <= 1'b0;
    end else begin
      // Fetch the row of each pick
      unique case (fetch_state)
        FetchIdle: begin
          if (pick_valid && pick_ready && !flushing && !ah_hit) begin
            fetch_frame <= pick.frame;
            fetch_slot  <= wr_ptr[0];
            fetch_state <= FetchReq;
          end else if (ah_start) begin
            fetch_frame <= ahead_frame;
            fetch_state <= FetchReq;
          end
        end
        FetchReq: begin
          if (ft_rd_valid && ft_rd_ready) fetch_state <= FetchWait;
        end
        FetchWait: begin
          if (ft_rd_rsp_valid) fetch_state <= FetchIdle;
        end
        default: fetch_state <= FetchIdle;
      endcase

      if (rec_push) begin
        rec_frame[wr_ptr[0]] <= pick.frame;
        rec_len[wr_ptr[0]] <= pick.len;
        rec_tc[wr_ptr[0]] <= pick.tc;
        rec_again[wr_ptr[0]] <= given_pick && !flushing;
        rec_row[wr_ptr[0]] <= ah_hit;
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (ah_hit) begin
        rec_edit[wr_ptr[0]] <= ah_edit;
      end
      if (row_fill) begin
        rec_edit[fetch_slot] <= edit_of(ft_rd_row);
        rec_row[fetch_slot]  <= 1'b1;
      end

      inflight <= inflight + 2'(rd_valid && rd_ack) - 2'(rd_data_valid);

      // Start reading the next frame, straight from the pick when no
      // record is waiting
      // Go on from the second beat when the first was read ahead
      if (rs_load) begin
        logic [LenW-1:0] len;
        logic [LenW-1:0] beats;
        len = (rec_unread != '0) ? rec_len[rd_ptr[0]] : pick.len;
        beats = LenW'((32'(len) + BeatBytes - 1) >> BeatShift);
        rs_active <= !ah_hit || beats > LenW'(1);
        rs_cell <= (rec_unread != '0) ? rec_frame[rd_ptr[0]] : pick.frame;
        rs_cell_valid <= 1'b1;
        rs_beat <= ah_hit ? BeatW'(1) : '0;
        rs_beats_left <= ah_hit ? beats - LenW'(1) : beats;
        rs_cells_left <= CellCntW'((32'(len) + CellBytes - 1) / CellBytes - 1);
        rs_lead_left <= ah_hit ? LeadW'(LeadBeats - 1) : LeadW'(LeadBeats);
        rd_ptr <= rd_ptr + 1'b1;
      end

      // Fetch the next cell of the chain ahead of its first beat
      unique case (nx_state)
        NextIdle: begin
          if (rs_active && rs_cell_valid && (rs_cells_left != '0) && !flushing) begin
            nx_state <= NextReq;
          end
        end
        NextReq: begin
          if (flushing) begin
            nx_state <= NextIdle;
          end else if (nx_rd_valid && nx_rd_ready) begin
            nx_state <= NextWait;
          end
        end
        NextWait: begin
          if (nx_rd_rsp_valid) begin
            rs_next  <= nx_rd_next;
            nx_state <= nx_drop ? NextIdle : NextHave;
          end
        end
        NextHave: begin
          if (flushing) nx_state <= NextIdle;
        end
        default: nx_state <= NextIdle;
      endcase

      // Step through the beats
      if (beat_ack) begin
        if (rs_lead_left != '0) rs_lead_left <= rs_lead_left - 1'b1;
        rs_beat <= last_in_cell ? '0 : rs_beat + 1'b1;
        rs_beats_left <= rs_beats_left - 1'b1;
        if (rs_beats_left == LenW'(1)) begin
          rs_active <= 1'b0;
        end else if (last_in_cell) begin
          if (nx_state == NextHave) begin
            rs_cell <= rs_next;
            rs_cells_left <= rs_cells_left - 1'b1;
            nx_state <= NextIdle;
          end else begin
            rs_cell_valid <= 1'b0;
          end
        end
      end

      if (rs_advance) begin
        rs_cell <= rs_next;
        rs_cell_valid <= 1'b1;
        rs_cells_left <= rs_cells_left - 1'b1;
        nx_state <= NextIdle;
      end

      // Stop reading a frame ended early, and drop the answer for its next
      // cell when one is still due
      if (early_fire && early_on_read) begin
        rs_active <= 1'b0;
        rs_cell_valid <= 1'b0;
        if (!(nx_state == NextWait && !nx_rd_rsp_valid)) begin
          nx_state <= NextIdle;
        end
      end
      if (nx_rd_rsp_valid) begin
        nx_drop <= 1'b0;
      end else if (early_fire && early_on_read && nx_state == NextWait) begin
        nx_drop <= 1'b1;
      end

      // Abandon the read side; records are released on the output side
      if (flushing) begin
        rs_active <= 1'b0;
        rs_cell_valid <= 1'b0;
        rd_ptr <= wr_ptr;
      end
    end
  end

  // Read the row and first beat of the expected head while the reader is
  // idle, and hand them to the pick of that frame. Anything else ends the
  // read-ahead, and a beat still on its way is then dropped on arrival.
  assign calm = (rec_count == '0) && (fetch_state == FetchIdle) && !rs_active &&
      (nx_state == NextIdle) && (inflight == '0) && (data_count == '0) && !flushing &&
      !soft_reset && !discard && (skip_beats == '0);
  assign ah_start = calm && ahead_valid && !ah_busy && !rec_push;
  assign ah_hit = rec_push && !flushing && ah_busy && ah_row_have && ah_beat_have &&
      (pick.frame == ah_frame);
  assign ah_drop = ah_busy && !ah_hit &&
      (rec_push || !ahead_valid || (ahead_frame != ah_frame) || soft_reset || flushing);
  assign ahead_ready = ah_busy && ah_row_have && ah_beat_have && ahead_valid &&
      (ahead_frame == ah_frame);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ah_busy <= 1'b0;
      ah_frame <= '0;
      ah_row_wait <= 1'b0;
      ah_row_have <= 1'b0;
      ah_edit <= '0;
      ah_beat_req <= 1'b0;
      ah_beat_flight <= 1'b0;
      ah_beat_have <= 1'b0;
      discard <= 1'b0;
    end else begin
      if (ah_start) begin
        ah_busy <= 1'b1;
        ah_frame <= ahead_frame;
        ah_row_have <= 1'b0;
        ah_beat_req <= 1'b1;
        ah_beat_flight <= 1'b0;
        ah_beat_have <= 1'b0;
      end else if (ah_hit || ah_drop) begin
        ah_busy <= 1'b0;
        ah_row_have <= 1'b0;
        ah_beat_req <= 1'b0;
        ah_beat_flight <= 1'b0;
        ah_beat_have <= 1'b0;
      end else begin
        if (ahead_fill && ah_busy) begin
          ah_row_have <= 1'b1;
          ah_edit <= edit_of(ft_rd_row);
        end
        if (ah_beat_ack) begin
          ah_beat_req <= 1'b0;
          ah_beat_flight <= 1'b1;
        end
        if (ah_beat_flight && rd_data_valid) begin
          ah_beat_flight <= 1'b0;
          ah_beat_have <= 1'b1;
        end
      end

      // Track the row request, which completes even when dropped
      if (ah_start) begin
        ah_row_wait <= 1'b1;
      end else if (ahead_fill) begin
        ah_row_wait <= 1'b0;
      end

      if (ah_drop && (ah_beat_ack || (ah_beat_flight && !rd_data_valid))) begin
        discard <= 1'b1;
      end else if (rd_data_valid) begin
        discard <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Beat buffer

  assign data_push = rd_data_valid && !flushing && !discard;

  // Reads are issued against credit, so the ring never overflows
  logic [DataDepth-1:0][BeatBits-1:0] data_ring;
  logic [1:0] data_wr;
  logic [1:0] data_rd;

  assign data_valid = (data_count != '0);

  // Select the head by a loop, because the depth is not a power of two
  always_comb begin
    data_beat = '0;
    for (int unsigned index = 0; index < DataDepth; index++) begin
      if (32'(data_rd) == index) data_beat = data_ring[index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_wr    <= '0;
      data_rd    <= '0;
      data_count <= '0;
    end else if (flushing || ah_drop) begin
      data_wr    <= '0;
      data_rd    <= '0;
      data_count <= '0;
    end else begin
      if (data_push) data_wr <= (32'(data_wr) == DataDepth - 1) ? '0 : data_wr + 1'b1;
      if (data_pop) data_rd <= (32'(data_rd) == DataDepth - 1) ? '0 : data_rd + 1'b1;
      data_count <= data_count + DataCountW'(data_push) - DataCountW'(data_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < DataDepth; index++) begin
      if (data_push && 32'(data_wr) == index) data_ring[index] <= rd_data;
    end
  end

  // ---------------------------------------------------------------------
  // Output side: unpack words

  logic [LenW-1:0] out_sent;
  logic [LaneW-1:0] out_lane;
  logic [LenW-1:0] remaining;
  logic out_eof;
  logic out_last;
  logic out_wait;
  logic out_fire;
  logic rq_push;
  logic rq_ready;
  logic [CellW-1:0] rq_frame;
  logic flush_release;
  pick_t sent_head;
  kept_t sent_out;
  logic sent_again;
  logic sent_ready;
  logic sent_valid;
  logic sent_pop;
  logic result_valid;
  logic result_cut;
  logic end_release;
  logic [CellW-1:0] end_frame;
  logic settle;
  logic [KeepW-1:0] sent_count;
  logic [KeepW-1:0] result_count;
  logic [KeepW-1:0] back_count;
  logic back_valid;
  logic back_pop;
  logic back_flush;
  pick_t back_entry[BackDepth];
  logic [BackDepth-1:0] back_again;
  logic [NumClasses-1:0] again_back;
  logic [BackW-1:0] back_sel;
  logic [BackW-1:0] back_out;
  logic offer_valid;
  logic offer_again;
  logic [KeepW-1:0] cut_count;
  // Read only by assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic result_room;
  logic back_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // End the frame being sent with a bad word of zeros once the MAC reports it
  // ended, which it does only while it drops the rest of the frame, so that
  // the drop ends within the words already past the reader. Ends come in
  // frame order, so an end beyond the frames that have left is this frame's,
  // and it is always a cut, whatever the frames before it still wait for.
  assign end_owed = (result_count > sent_count);
  assign end_early = EndEarly && KeepToEnd && !flushing && !soft_reset && end_owed &&
      (rec_count != '0) && (out_sent != '0) && !out_wait;
  assign early_fire = end_early && out_fire;
  assign early_on_read = rs_active && (rd_ptr - out_ptr == 2'd1);

  assign remaining = rec_len[out_ptr[0]] - out_sent;
  assign out_eof = (remaining <= LenW'(4));
  assign out_last = out_eof || end_early;
  assign out_valid = (rec_count != '0) && rec_row[out_ptr[0]] && !flushing && (skip_beats == '0) &&
      (end_early ? sent_ready : (data_valid && (!out_eof || (KeepToEnd ? sent_ready : rq_ready))));
  assign out_fire = out_valid && out_ready;
  assign data_pop = (out_fire && !end_early && (out_eof || (32'(out_lane) == Lanes - 1))) ||
      (skip_beats != '0 && data_valid);

  always_comb begin
    out.sof = (out_sent == '0);
    out.eof = out_last;
    unique case (end_early ? LenW'(4) : remaining)
      LenW'(1): out.keep = 4'b0001;
      LenW'(2): out.keep = 4'b0011;
      LenW'(3): out.keep = 4'b0111;
      default:  out.keep = 4'b1111;
    endcase
    out.data = end_early ? '0 : data_beat[32*out_lane+:32];
    out.bad  = end_early || rec_edit[out_ptr[0]].stomp;
    out.err  = RxOk;
  end

  // Report the pick's class with the frame for the transmit counters
  always_comb begin
    out_edit = rec_edit[out_ptr[0]];
    out_edit.tc = rec_tc[out_ptr[0]];
  end

  assign out_len = rec_len[out_ptr[0]];

  // Count the beats of a frame ended early that are still to come out of
  // the ring, and pop them one a cycle ahead of the next frame
  always_ff @(posedge clk or negedge rst_n) begin
    logic [LenW-1:0] beats;
    if (!rst_n) begin
      skip_beats <= '0;
    end else if (flushing) begin
      skip_beats <= '0;
    end else if (early_fire) begin
      beats = LenW'((32'(rec_len[out_ptr[0]]) + BeatBytes - 1) >> BeatShift);
      skip_beats <= beats - (out_sent >> BeatShift) - (early_on_read ? rs_beats_left : '0);
    end else if (skip_beats != '0 && data_valid) begin
      skip_beats <= skip_beats - 1'b1;
    end
  end

  // Release a record at its last word, or at its end on the wire, and every
  // record while flushing
  assign flush_release = flushing && (rec_count != '0) && rq_ready;
  assign rq_push = (!KeepToEnd && out_fire && out_eof) || flush_release || end_release;
  assign rq_frame = flush_release ? rec_frame[out_ptr[0]] : (end_release ? end_frame :
      rec_frame[out_ptr[0]]);

  // Frames that have left the reader wait here for their end on the wire.
  // A frame cut short keeps its cells and goes back to the scheduler whole.
  gft_fifo #(
      .T    (kept_t),
      .Depth(KeepDepth)
  ) u_sent (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (KeepToEnd && out_fire && out_last),
      .in_ready (sent_ready),
      .in_data  ('{pick: '{frame: rec_frame[out_ptr[0]], len: rec_len[out_ptr[0]],
                          tc: rec_tc[out_ptr[0]]}, again: rec_again[out_ptr[0]]}),
      .out_valid(sent_valid),
      .out_ready(sent_pop),
      .out_data (sent_out),
      .count    (sent_count)
  );

  assign sent_head  = sent_out.pick;
  assign sent_again = sent_out.again;

  gft_fifo #(
      .T    (logic),
      .Depth(KeepDepth)
  ) u_result (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flushing),
      .in_valid (KeepToEnd && done_valid && !soft_reset),
      .in_ready (result_room),
      .in_data  (done_cut),
      .out_valid(result_valid),
      .out_ready(settle),
      .out_data (result_cut),
      .count    (result_count)
  );

  // Settle the oldest frame once its end is known, or drop every waiting
  // frame and every resend not yet taken while flushing
  assign settle = !flushing && sent_valid && result_valid &&
      (result_cut ? back_room : (rq_ready && !flush_release));
  assign end_release = !flush_release && rq_ready &&
      ((settle && !result_cut) || (flushing && (sent_valid || back_valid)));
  assign end_frame = (flushing && !sent_valid) ? back_entry[0].frame : sent_head.frame;
  assign sent_pop = settle || (end_release && flushing && sent_valid);
  assign back_flush = end_release && flushing && !sent_valid;
  assign back_pop = (resend_valid && resend_ready) || back_flush;
  assign back_valid = (back_count != '0);
  assign back_room = (back_count < KeepW'(BackDepth));

  // Frames cut short wait here, in the order they ended, until the
  // scheduler takes them back, so that whole frames behind them settle at
  // their ends. Offer the oldest one whose class the scheduler does not
  // hold, so that a resend waiting for its own class never holds up those
  // of other classes.
  // A held resend picked again and cut again is older than every resend of
  // its class that ended while it was away, so those resends are offered
  // first, in the order they ended, and then the others.
  always_comb begin
    back_classes = '0;
    again_back = '0;
    for (int k = 0; k < BackDepth; k++) begin
      if (KeepW'(k) < back_count) begin
        back_classes[IndexW'(back_entry[k].tc)] = 1'b1;
        if (back_again[k]) again_back[IndexW'(back_entry[k].tc)] = 1'b1;
      end
    end
  end

  // Show the classes of those resends, of such a resend taken back by the
  // scheduler and of a frame picked again that is cut on its way in, so that
  // the scheduler hands back a younger resend of the class picked behind it
  always_comb begin
    again_classes = again_back | (given & given_again);
    if (sent_valid && result_valid && result_cut && sent_again) begin
      again_classes[IndexW'(sent_head.tc)] = 1'b1;
    end
    if (end_owed && rec_count != '0 && rec_again[out_ptr[0]]) begin
      again_classes[IndexW'(rec_tc[out_ptr[0]])] = 1'b1;
    end
  end

  always_comb begin
    logic [IndexW-1:0] tc;
    offer_valid = 1'b0;
    back_sel = '0;
    resend_classes = back_classes;
    for (int k = BackDepth - 1; k >= 0; k--) begin
      tc = IndexW'(back_entry[k].tc);
      if (KeepW'(k) < back_count && resend_free[tc] && !given[tc] &&
          (back_again[k] || !again_back[tc])) begin
        offer_valid = 1'b1;
        back_sel = BackW'(k);
      end
    end
    // Count the frame cut short on its way into the queue, and the one
    // being read that the transmitter has ended
    if (sent_valid && result_valid && result_cut) begin
      resend_classes[IndexW'(sent_head.tc)] = 1'b1;
    end
    if (end_owed && rec_count != '0) begin
      resend_classes[IndexW'(rec_tc[out_ptr[0]])] = 1'b1;
    end
  end

  // A resend is not offered in soft reset, and the flush releases it
  assign resend_valid = offer_valid && !soft_reset && !flushing;
  always_comb begin
    resend = '0;
    offer_again = 1'b0;
    for (int k = 0; k < BackDepth; k++) begin
      if (back_sel == BackW'(k)) begin
        resend = back_entry[k];
        offer_again = back_again[k];
      end
    end
  end
  assign back_out = back_flush ? '0 : back_sel;

  // Close the gap of the entry taken out and append behind the others
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_count <= '0;
      back_again <= '0;
      for (int k = 0; k < BackDepth; k++) begin
        back_entry[k] <= '0;
      end
    end else begin
      for (int k = 0; k < BackDepth - 1; k++) begin
        if (back_pop && BackW'(k) >= back_out) begin
          back_entry[k] <= back_entry[k+1];
          back_again[k] <= back_again[k+1];
        end
      end
      if (settle && result_cut) begin
        back_entry[BackW'(back_count - KeepW'(back_pop))] <= sent_head;
        // A frame picked again is younger than a resend of its class cut
        // again that waits here or in the scheduler, so it joins as any other
        back_again[BackW'(back_count - KeepW'(back_pop))] <= sent_again &&
            !again_back[IndexW'(sent_head.tc)] &&
            !(given[IndexW'(sent_head.tc)] && given_again[IndexW'(sent_head.tc)]);
      end
      back_count <= back_count + KeepW'(settle && result_cut) - KeepW'(back_pop);
    end
  end

  // Count the cut ends not yet in the queue of resends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_count <= '0;
    end else if (flushing) begin
      cut_count <= '0;
    end else begin
      cut_count <= cut_count + KeepW'(KeepToEnd && done_valid && done_cut && !soft_reset) -
          KeepW'(settle && result_cut);
    end
  end

  assign cut_owed = (cut_count != '0);

  // Mark the classes whose resend the scheduler holds until it is picked
  // again. One picked in the other context frees its class's slot without
  // reaching this reader, so a free slot also ends it. Note which of them
  // was picked again and cut again.
  always_ff @(posedge clk or negedge rst_n) begin
    logic [NumClasses-1:0] next_given;
    logic [NumClasses-1:0] next_again;
    if (!rst_n) begin
      given <= '0;
      given_again <= '0;
    end else if (flushing) begin
      given <= '0;
      given_again <= '0;
    end else begin
      next_given = given & ~resend_free;
      if (rec_push && given_pick) begin
        next_given[IndexW'(pick.tc)] = 1'b0;
      end
      next_again = given_again;
      if (resend_valid && resend_ready) begin
        next_given[IndexW'(resend.tc)] = 1'b1;
        next_again[IndexW'(resend.tc)] = offer_again;
      end
      given <= next_given;
      given_again <= next_again & next_given;
    end
  end

  // Take a pick only while every frame kept here, the new one included, has
  // its place in the sent and end queues. The room is judged a cycle late,
  // which only leaves it smaller.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_room  <= 1'b1;
      keep_spare <= 1'b1;
    end else begin
      keep_room <= !KeepToEnd || (32'(rec_count) + 32'(sent_count) + 32'(back_count) +
                                  32'(rec_push) < KeepDepth);
      keep_spare <= !KeepToEnd || (32'(rec_count) + 32'(sent_count) + 32'(back_count) +
                                   32'(rec_push) <= KeepDepth);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ptr  <= '0;
      out_sent <= '0;
      out_lane <= '0;
      out_wait <= 1'b0;
      flushing <= 1'b0;
    end else begin
      // A word offered and not taken is kept, so an early end waits for it
      out_wait <= out_valid && !out_ready && !end_early && !flushing;

      if (out_fire) begin
        out_sent <= out_last ? '0 : out_sent + LenW'(4);
        out_lane <= (out_last || (32'(out_lane) == Lanes - 1)) ? '0 : out_lane + 1'b1;
      end
      if ((out_fire && out_last) || flush_release) begin
        out_ptr <= out_ptr + 1'b1;
      end
      if (flushing) begin
        out_sent <= '0;
        out_lane <= '0;
      end

      // Stay in the flush until every request in flight has returned
      if (soft_reset) begin
        flushing <= 1'b1;
      end else if (flushing && (rec_count == '0) && (fetch_state == FetchIdle)
                   && (inflight == '0) && (nx_state != NextWait) && !sent_valid &&
                   !back_valid) begin
        flushing <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Soft reset drops

  // Every frame that a flush releases is a copy dropped in soft reset,
  // except the frames ended whole that still wait to settle and the frame
  // on the wire. The first releases of the flush stand for those, because
  // only the number of drops matters and not which frame each one is.
  logic [KeepW-1:0] whole_count;
  logic on_wire;
  logic flush_start;
  logic [KeepW-1:0] spare;
  logic [KeepW-1:0] spare_now;
  logic flush_out;

  assign spare_now = !flush_start ? spare :
      (KeepToEnd ? whole_count + KeepW'(on_wire) : KeepW'(rec_count != '0 && out_sent != '0));
  assign flush_out = flushing && rq_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      whole_count   <= '0;
      on_wire       <= 1'b0;
      flush_start   <= 1'b0;
      spare         <= '0;
      drop_ev_valid <= 1'b0;
    end else begin
      // Count the whole ends not yet settled. An end in the first cycle of a
      // soft reset is not kept, but its frame has still left whole.
      if (flushing) begin
        whole_count <= '0;
      end else begin
        whole_count <= whole_count + KeepW'(KeepToEnd && done_valid && !done_cut) -
            KeepW'(settle && !result_cut);
      end

      // Follow the oldest frame that has begun on the wire and not ended
      if (flushing) begin
        on_wire <= 1'b0;
      end else begin
        on_wire <= start_valid || (on_wire && !done_valid);
      end

      flush_start <= soft_reset && !flushing;

      // Release the spared frames first and count the rest
      if (!flushing) begin
        spare <= '0;
      end else begin
        spare <= spare_now - KeepW'(flush_out && spare_now != '0);
      end
      drop_ev_valid <= flush_out && spare_now == '0;
    end
  end

  assign drop_ev.port   = PortW'(Port);
  assign drop_ev.reason = DropSoftReset;

  gft_fifo #(
      .T    (logic [CellW-1:0]),
      .Depth(2)
  ) u_release (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (rq_push),
      .in_ready (rq_ready),
      .in_data  (rq_frame),
      .out_valid(ref_dec_valid),
      .out_ready(ref_dec_ready),
      .out_data (ref_dec_frame),
      /* verilator lint_off PINCONNECTEMPTY */
      // The fill level of the release queue is not needed
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

`ifndef SYNTHESIS
  pick_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pick_valid && !pick_ready) |=> pick_valid && $stable(
      pick
  ));

  out_held :
  assert property (@(posedge clk) disable iff (!rst_n || flushing)
      (out_valid && !out_ready) |=> out_valid && $stable(
      out
  ));

  // The resend offered is the oldest of its class, a resend picked again
  // and cut again being older than every other that is not
  logic offer_oldest;
  always_comb begin
    logic sel_again;
    sel_again = 1'b0;
    for (int k = 0; k < BackDepth; k++) begin
      if (BackW'(k) == back_sel) sel_again = back_again[k];
    end
    offer_oldest = 1'b1;
    for (int k = 0; k < BackDepth; k++) begin
      if (KeepW'(k) < back_count && BackW'(k) != back_sel && back_entry[k].tc == resend.tc &&
          ((back_again[k] && !sel_again) || (BackW'(k) < back_sel && back_again[k] == sel_again))) begin
        offer_oldest = 1'b0;
      end
    end
  end

  resend_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) resend_valid |-> offer_oldest);

  // The frames spared from the count are among those the flush releases
  spares_released :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(flushing) |-> spare == '0);

  data_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) data_push |-> (32'(data_count) < DataDepth));

  row_matches_pick :
  assert property (@(posedge clk) disable iff (!rst_n) row_fill |-> !ft_rd_row.bad || flushing)
  else $error("gft_egr_reader %0d: queued frame %0d is bad", Port, fetch_frame);

  row_length_matches_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_fill && !flushing |-> ft_rd_row.len == rec_len[fetch_slot])
  else $error("gft_egr_reader %0d: frame %0d row length differs from the pick", Port, fetch_frame);

  // A read-ahead runs only on an idle reader, and a hit finds its beat waiting
  ahead_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ah_busy |-> rec_count == '0);

  ahead_hit_has_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      ah_hit |-> data_count == DataCountW'(1) && inflight == '0 && !discard);

  ahead_hit_beats :
  assert property (@(posedge clk) disable iff (!rst_n) ah_hit |-> Bpc > 1);

  // Every beat of a frame ended early is in the ring or on its way
  skip_within_reads :
  assert property (@(posedge clk) disable iff (!rst_n || flushing)
      32'(skip_beats) <= 32'(data_count) + 32'(inflight));

  early_end_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      early_fire |-> 32'(out_sent >> BeatShift) + 32'(early_on_read ? rs_beats_left : '0) <=
      (32'(rec_len[out_ptr[0]]) + BeatBytes - 1) / BeatBytes);

  // Every end reported belongs to a frame that has left the reader or to the
  // frame being sent
  if (KeepToEnd) begin : g_keep_checks
    end_has_frame :
    assert property (@(posedge clk) disable iff (!rst_n || soft_reset) done_valid |-> result_room);

    end_of_frame_sent :
    assert property (@(posedge clk) disable iff (!rst_n || soft_reset || flushing)
        end_owed |-> result_count == sent_count + 1'b1 && rec_count != '0);

    // A last word never waits for room, so the MAC never runs dry at the end
    last_word_room :
    assert property (@(posedge clk) disable iff (!rst_n || flushing)
        rec_count != '0 && rec_row[out_ptr[0]] && skip_beats == '0 &&
        (end_early || (data_valid && out_eof)) |-> sent_ready);

    // A held resend picked into a full reader hands its place to a younger
    // resend of its class before anything settles
    kept_in_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(rec_count) + 32'(sent_count) + 32'(back_count) <= KeepDepth + 1 &&
        32'(rec_count) + 32'(sent_count) <= KeepDepth);

    // The scheduler holds one resend of a class at a time
    one_resend_given :
    assert property (@(posedge clk) disable iff (!rst_n || flushing)
        resend_valid && resend_ready |-> !given[IndexW'(resend.tc)]);

    cut_has_room :
    assert property (@(posedge clk) disable iff (!rst_n) settle && result_cut |-> back_room);
  end

  // Close a frame the MAC has ended within a few cycles of its report, while
  // the transmit path drains
  if (KeepToEnd && EndEarly) begin : g_close_checks
    localparam int unsigned CloseCycles = 12;
    int unsigned owed_age;
    always_ff @(posedge clk) begin
      if (!rst_n || flushing || soft_reset || !end_owed) owed_age <= 0;
      else owed_age <= owed_age + 1;
    end

    close_in_bound :
    assert property (@(posedge clk) disable iff (!rst_n) owed_age <= CloseCycles)
    else
      $error("gft_egr_reader %0d: ended frame not closed %0d cycles after its end", Port, owed_age);
  end
`endif

endmodule
