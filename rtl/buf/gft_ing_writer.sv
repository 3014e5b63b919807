// Ingress writer for one receive context

module gft_ing_writer
  import gft_pkg::*;
  import gft_frer_pkg::gft_close_bound;
  import gft_frer_pkg::gft_end_depth;
#(
    parameter  gft_cfg_t    CFG            = GftCfgBuild,
    parameter  int unsigned Ctx            = 0,
    parameter  type         word_t         = gft_word_t,
    parameter  type         decision_t     = gft_decision_t,
    parameter  type         now_t          = gft_now_t,
    parameter  type         port_cfg_t     = gft_port_cfg_t,
    parameter  type         alloc_req_t    = gft_alloc_req_t,
    parameter  type         alloc_rsp_t    = gft_alloc_rsp_t,
    parameter  type         ft_write_t     = gft_ft_write_t,
    parameter  type         enq_req_t      = gft_enq_req_t,
    parameter  type         enq_rsp_t      = gft_enq_rsp_t,
    parameter  type         frer_end_t     = gft_frer_end_t,
    parameter  type         frer_verdict_t = gft_frer_verdict_t,
    parameter  type         frer_done_t    = gft_frer_done_t,
    parameter  type         drop_ev_t      = gft_drop_ev_t,
    parameter  type         charge_t       = gft_meter_charge_t,
    localparam int unsigned BeatBits       = gft_beat_bits(CFG),
    localparam int unsigned Bpc            = gft_beats_per_cell(CFG),
    localparam int unsigned BeatW          = (Bpc > 1) ? $clog2(Bpc) : 1
) (
    input logic clk,
    input logic rst_n,

    // Receive stream
    input  logic          in_valid,
    input  word_t         in,
    input  gft_ptp_time_t in_stamp,
    output logic          in_ready,
    // With the last word: the parser shed the frame's header, so no decision comes for it
    input  logic          in_shed,

    input logic      dec_valid,
    input decision_t dec,
    // Stored copies of decided frames not yet enqueued, by class and egress port
    output logic [MaxClasses-1:0][CFG.num_ports-1:0] held_copies,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the tick and the soft reset are used
    input now_t      now,
    input port_cfg_t port_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Cells
    output logic       alloc_valid,
    output alloc_req_t alloc_req,
    input  logic       alloc_ready,
    input  alloc_rsp_t alloc_rsp,

    // Spare cell: kept at the capture of a frame that ended bad in its first
    // cell, and taken by the next frame, which the cell manager judges at once
    output logic spare_keep,
    output logic spare_take,
    input  logic spare_ok,

    // Beats
    output logic                wr_valid,
    output logic [   CellW-1:0] wr_cell,
    output logic [   BeatW-1:0] wr_beat,
    output logic [BeatBits-1:0] wr_data,
    input  logic                wr_ack,

    // Frame table row
    output logic      ft_valid,
    output ft_write_t ft_wr,
    input  logic      ft_ready,

    // Enqueue
    output logic     enq_valid,
    output enq_req_t enq_req,
    input  logic     enq_ready,
    input  logic     enq_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The refusal reason is counted by the queue manager
    input  enq_rsp_t enq_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // FRER end protocol
    output logic          end_valid,
    output frer_end_t     end_msg,
    input  logic          end_ready,
    output logic          end_urgent,
    input  logic          verdict_valid,
    input  frer_verdict_t verdict,
    output logic          done_valid,
    output frer_done_t    done_msg,
    input  logic          done_ready,

    // Own reference
    output logic             ref_dec_valid,
    output logic [CellW-1:0] ref_dec_frame,
    input  logic             ref_dec_ready,

    output logic     drop_ev_valid,
    output drop_ev_t drop_ev,

    // Meter charge
    output logic    charge_valid,
    output charge_t charge,
    input  logic    charge_ready,

    // No frame open, ending or held
    output logic idle
);

  localparam bit IsCpu = (Ctx == gft_cpu_ctx(CFG));
  localparam int unsigned Port = gft_ctx_port(CFG, Ctx);
  localparam int unsigned EgrN = CFG.num_ports + 1;
  localparam int unsigned Lanes = BeatBits / 32;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned WordIdxW = $clog2(CellBytes / 4);
  localparam int unsigned CellCntW = LenW - 6;
  // A port context keeps three beat entries. At a frame end the last two
  // beats can wait up to a whole wheel (or two behind the express context
  // of the port) while the next frame starts after a 24-byte gap.
  localparam int unsigned Entries = IsCpu ? 2 : 3;
  localparam int unsigned EntW = $clog2(Entries);
  localparam int unsigned Slots = 4;
  localparam int unsigned SlotW = 2;
  // Drops of frames that leave the closing queue without an end record
  localparam int unsigned SkipW = 4;

  localparam int unsigned CloseBound = gft_close_bound(CFG);
  localparam int unsigned EndDepth = IsCpu ? 3 : gft_end_depth(CFG);
  localparam int unsigned EndCountW = $clog2(EndDepth + 1);

  // A closing frame holds a cell slot until its last beat leaves, and only a frame whose capture
  // waits for its own class charge stays after that, because the charge also holds back every
  // later cell. So a port context has at most Slots + 1 frames closing, whatever the close time.
  localparam int unsigned CloseDepth = IsCpu ? 2 : Slots + 1;
  localparam int unsigned CloseW = $clog2(CloseDepth);

  // Decisions of the frames ended and not yet started, and of the open frame. The open frame
  // holds a slot, so on a port context it and the closing frames together are Slots + 1 at most.
  localparam int unsigned DecDepth = EndDepth + (IsCpu ? CloseDepth + 1 : Slots + 1);
  localparam int unsigned NumW = $clog2(DecDepth + 2) + 1;

  typedef enum logic [1:0] {
    SlotFree,
    SlotWant,
    SlotOk,
    SlotBad
  } slot_state_e;

  typedef enum logic [1:0] {
    EntFree,
    EntFill,
    EntReady
  } ent_state_e;

  typedef enum logic [1:0] {
    ReqNone,
    ReqCell,
    ReqCharge,
    ReqEndCharge
  } req_kind_e;

  typedef enum logic [3:0] {
    EndIdle,
    EndCharge,
    EndRow,
    EndFrer,
    EndVerdict,
    EndEnqueue,
    EndResponse,
    EndDone,
    EndRelease,
    EndSpareRow,
    EndSpareRelease
  } end_state_e;

  // Ended frame waiting for its decision
  typedef struct packed {
    logic [CellW-1:0] frame;
    logic             has_cells;
    logic [CellW-1:0] tail;
    logic [LenW-1:0]     len;
    logic [CellCntW-1:0] cells;
    logic                bad;
    gft_drop_e           reason;
    logic                refused;
    gft_drop_e           refused_reason;
    logic                charged;
    logic [TickW-1:0]    tick;
    gft_ptp_time_t       stamp;
    logic                slot;
    logic                decided;
    logic [NumW-1:0]     dnum;
  } end_rec_t;

  // Closing frame as it ended
  typedef struct packed {
    logic [LenW-1:0]  len;
    logic             bad;
    logic             aborted;
    logic             short_frame;
    logic [TickW-1:0] tick;
    gft_ptp_time_t    stamp;
    logic             slot;
    logic             decided;
    logic [NumW-1:0]  dnum;
    logic             no_cell;
  } close_end_t;

  // Closing frame's cells, taken at the capture
  typedef struct packed {
    logic [CellW-1:0]    frame;
    logic [CellW-1:0]    tail;
    logic                has_cells;
    logic                trunc;
    logic [CellCntW-1:0] cells;
    logic                charged;
    gft_drop_e           reason;
  } close_cap_t;

  // Decision as held until the frame starts. The context is known, the copies that cut through
  // are taken out of the destinations, and the untag mask has a bit for each port and the CPU
  // only. The slot is kept for the order check and has no load in the netlist.
  typedef struct packed {
    logic               slot;
    logic               drop;
    gft_drop_e          reason;
    logic               has_dest;
    logic [MaskW-1:0]   dest;
    logic [ClassW-1:0]  tc;
    logic               in_tagged;
    logic [VidW-1:0]    vid;
    logic [2:0]         pcp;
    logic [EgrN-1:0]    untag;
    gft_rtag_op_e       rtag_op;
    logic [SeqW-1:0]    seq;
    logic               has_role;
    logic [StreamW-1:0] stream;
    logic               yellow;
    logic               metered;
    logic [LenW-1:0]    max_sdu;
    gft_trap_e          trap;
    logic               ts_req;
  } dec_entry_t;

  function automatic logic [LenW-1:0] cells_len(logic [CellCntW-1:0] cells);
    return (32'(cells) * CellBytes > 2047) ? '1 : LenW'(32'(cells) * CellBytes);
  endfunction

  logic soft_reset;
  assign soft_reset = IsCpu ? 1'b0 : port_cfg.soft_reset;

  // ---------------------------------------------------------------------
  // Receive side registers

  logic rx_open;
  logic [WordIdxW-1:0] rx_word;
  logic rx_slot;
  logic [NumW-1:0] rx_num;
  logic [NumW-1:0] rx_dnum;
  logic [LenW-1:0] rx_len;
  logic [TickW-1:0] rx_tick;
  gft_ptp_time_t rx_stamp;
  logic [SlotW-1:0] cur_slot;

  ent_state_e [Entries-1:0] ent_state;
  logic [Entries-1:0][BeatBits-1:0] ent_data;
  logic [Entries-1:0][BeatW-1:0] ent_beat;
  logic [Entries-1:0][SlotW-1:0] ent_slot;
  logic [Entries-1:0] ent_last;
  logic [Entries-1:0] ent_cell_last;
  logic [Entries-1:0] ent_drop;
  logic [EntW-1:0] ent_wr;
  logic [EntW-1:0] ent_rd;

  // Cells in flight, allocated in order
  slot_state_e [Slots-1:0] slot_state;
  logic [Slots-1:0] slot_first;
  logic [Slots-1:0][CellW-1:0] slot_id;
  logic [Slots-1:0][NumW-1:0] slot_dnum;
  logic [Slots-1:0][NumW-1:0] slot_num;
  logic [SlotW-1:0] alloc_slot;
  logic want_any;
  logic slot_free_any;
  logic [Slots-1:0][SlotW-1:0] want_slot;
  logic [SlotW-1:0] want_head;
  logic [SlotW:0] want_count;

  // Allocation side of the frame whose cells are being allocated
  logic [CellW-1:0] as_frame;
  logic [CellW-1:0] as_tail;
  logic as_has;
  logic as_trunc;
  logic [CellCntW-1:0] as_cells;
  logic as_live;
  logic [NumW-1:0] as_num;
  logic [NumW-1:0] as_dnum;
  logic as_charged;
  logic [ClassW-1:0] as_tc;
  logic as_yellow;
  gft_drop_e as_reason;

  // Frames that have ended and are finishing their beats, in frame order
  logic close_full;
  logic [CloseW:0] close_count;
  logic close_busy;
  logic close_push;
  logic [NumW-1:0] close_num;
  close_end_t close_end;
  close_cap_t capture_data;
  logic head_closed;
  /* verilator lint_off UNUSEDSIGNAL */
  // Frames are matched to decisions by their decision number since headers can be shed
  logic [NumW-1:0] head_num;
  // A frame without a cell has been captured by the time it reaches the head
  close_end_t head_end;
  /* verilator lint_on UNUSEDSIGNAL */
  close_cap_t head_cap;
  logic cap_open;
  logic [NumW-1:0] cap_num;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the flags of the next frame to capture
  close_end_t cap_end;
  /* verilator lint_on UNUSEDSIGNAL */

  // Word position
  logic [WordIdxW-1:0] widx;
  logic [LaneW-1:0] lane;
  logic new_cell;
  logic new_beat;
  logic beat_done;
  logic cell_done;
  logic space_ok;
  logic take;
  logic [SlotW-1:0] next_slot;

  assign widx = in.sof ? '0 : rx_word;
  assign lane = widx[LaneW-1:0];
  assign new_cell = (widx == '0);
  assign new_beat = (lane == '0);
  assign beat_done = (32'(lane) == Lanes - 1) || in.eof;
  assign cell_done = (widx == '1) || in.eof;
  // Open a new cell in any free slot, because a slot whose last beat waits for
  // the wheel must not hold up the frames behind it. The slots that wait for
  // a cell are answered in the order they were opened.
  always_comb begin
    next_slot = '0;
    slot_free_any = 1'b0;
    for (int n = Slots - 1; n >= 0; n--) begin
      if (slot_state[n] == SlotFree) begin
        next_slot = SlotW'(n);
        slot_free_any = 1'b1;
      end
    end
  end

  assign want_any = (want_count != '0);
  assign alloc_slot = want_slot[want_head];

  // A frame that ends bad within its first beat has no beat to write or skip, so it takes no
  // beat entry and its cell slot is freed as soon as the cell is answered. Runts in every
  // receive word would otherwise fill the entries behind a last beat that waits for the wheel.
  logic rx_first_cell;
  logic skip_beat;
  logic [SlotW-1:0] skip_slot;
  logic [Slots-1:0] slot_empty;

  assign skip_beat = !IsCpu && in.eof && (in.bad || (in.err != RxOk)) && (in.sof || rx_first_cell)
      && ((widx >> LaneW) == '0);
  assign skip_slot = new_cell ? next_slot : cur_slot;

  // A frame that ends bad in its first word needs no cell at all. It opens no
  // slot and is captured empty in its turn, because such frames can come in
  // every receive word, faster than the cells of earlier frames are answered.
  logic no_cell;

  assign no_cell = skip_beat && in.sof;

  logic slot_empty_now;

  assign slot_empty_now = slot_empty[alloc_slot]
      || (take && skip_beat && !new_cell && (skip_slot == alloc_slot));

  // Select the write and read entries by a loop, because three entries are no power of two
  ent_state_e wr_ent_state;
  ent_state_e rd_ent_state;
  logic [SlotW-1:0] rd_ent_slot;
  logic [BeatW-1:0] rd_ent_beat;
  logic [BeatBits-1:0] rd_ent_data;
  logic rd_ent_last;
  logic rd_ent_cell_last;
  logic rd_ent_drop;

  always_comb begin
    wr_ent_state = EntFree;
    rd_ent_state = EntFree;
    rd_ent_slot = '0;
    rd_ent_beat = '0;
    rd_ent_data = '0;
    rd_ent_last = 1'b0;
    rd_ent_cell_last = 1'b0;
    rd_ent_drop = 1'b0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (32'(ent_wr) == e) wr_ent_state = ent_state[e];
      if (32'(ent_rd) == e) begin
        rd_ent_state = ent_state[e];
        rd_ent_slot = ent_slot[e];
        rd_ent_beat = ent_beat[e];
        rd_ent_data = ent_data[e];
        rd_ent_last = ent_last[e];
        rd_ent_cell_last = ent_cell_last[e];
        rd_ent_drop = ent_drop[e];
      end
    end
  end

  function automatic logic [EntW-1:0] ent_next(logic [EntW-1:0] index);
    return (32'(index) == Entries - 1) ? '0 : index + 1'b1;
  endfunction

  always_comb begin
    space_ok = 1'b1;
    if (new_beat && !skip_beat && (wr_ent_state != EntFree)) space_ok = 1'b0;
    if (new_cell && !no_cell && !slot_free_any) space_ok = 1'b0;
    if (in.eof && close_full) space_ok = 1'b0;
  end

  // Injection may wait; a port context never stalls
  assign in_ready = IsCpu ? space_ok : 1'b1;
  assign take = in_valid && (rx_open ? 1'b1 : (in.sof && !soft_reset)) && (IsCpu ? space_ok : 1'b1);

  // ---------------------------------------------------------------------
  // Beat writes

  logic ent_ready;
  logic ent_discard;
  logic ent_leave;
  logic ent_slot_ok;

  assign ent_ready = (rd_ent_state == EntReady);
  assign ent_slot_ok = (slot_state[rd_ent_slot] == SlotOk);
  // Skip the last beat of a frame that ended bad, because such a frame is never read. A
  // run of runts would otherwise take every slot of its bank on the wheel.
  assign ent_discard = ent_ready
      && ((slot_state[rd_ent_slot] == SlotBad) || (ent_slot_ok && rd_ent_drop));
  assign wr_valid = ent_ready && ent_slot_ok && !rd_ent_drop;
  assign wr_cell = slot_id[rd_ent_slot];
  assign wr_beat = rd_ent_beat;
  assign wr_data = rd_ent_data;
  assign ent_leave = (wr_valid && wr_ack) || ent_discard;

  // ---------------------------------------------------------------------
  // End queue

  logic ef_push;
  logic close_skip;
  logic close_pop;
  logic ef_in_ready;
  end_rec_t ef_in;
  logic ef_valid;
  logic ef_pop;
  end_rec_t ef;
  logic [EndCountW-1:0] ef_count;

  gft_fifo #(
      .T    (end_rec_t),
      .Depth(EndDepth)
  ) u_end_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (ef_push),
      .in_ready (ef_in_ready),
      .in_data  (ef_in),
      .out_valid(ef_valid),
      .out_ready(ef_pop),
      .out_data (ef),
      .count    (ef_count)
  );

  // ---------------------------------------------------------------------
  // Allocation

  end_state_e state;
  logic alloc_skip;
  logic alloc_fire;
  logic capture;
  logic cell_want;
  logic charge_want;
  logic end_charge_want;
  logic charge_fire;
  logic end_charge_fire;
  req_kind_e req_kind;
  req_kind_e req_held;

  // Decisions held in frame order
  logic start;
  logic dec_take;
  logic dec_pop;
  logic dec_ready;
  logic as_decided;
  logic [NumW-1:0] start_num;
  dec_entry_t dec_in;
  dec_entry_t start_dec;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the charge fields of the frame being allocated, and no slot once started
  dec_entry_t as_dec;
  dec_entry_t cur;
  dec_entry_t [DecDepth-1:0] dec_list;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DecDepth-1:0] dec_live;

  gft_ing_order #(
      .end_t     (close_end_t),
      .cap_t     (close_cap_t),
      .dec_t     (dec_entry_t),
      .Ctx       (Ctx),
      .CloseDepth(CloseDepth),
      .DecDepth  (DecDepth),
      .NumW      (NumW),
      .CloseBound(IsCpu ? 0 : CloseBound)
  ) u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .close_push   (close_push),
      .close_num    (close_num),
      .close_end    (close_end),
      .close_done   (skip_beat),
      .close_full   (close_full),
      .close_count  (close_count),
      .close_busy   (close_busy),
      .beat_last    (ent_leave && rd_ent_last),
      .capture      (capture),
      .capture_data (capture_data),
      .cap_open     (cap_open),
      .cap_num      (cap_num),
      .cap_end      (cap_end),
      .head_closed  (head_closed),
      .head_num     (head_num),
      .head_end     (head_end),
      .head_cap     (head_cap),
      .close_pop    (close_pop),
      .dec_push     (dec_take),
      .dec_in       (dec_in),
      .dec_pop      (dec_pop),
      .dec_ready    (dec_ready),
      .dec_head     (start_dec),
      .dec_head_num (start_num),
      .dec_list     (dec_list),
      .dec_live     (dec_live),
      .alloc_num    (as_dnum),
      .alloc_decided(as_decided),
      .alloc_dec    (as_dec)
  );

  // Charge the class of a live frame once its decision lets it through. A frame that has
  // ended bad is never charged, also because a shed frame's lookup finds the next decision.
  assign charge_want = as_live && !as_trunc && !as_charged && as_decided && !as_dec.drop
      && as_dec.has_dest && !(cap_open && (cap_num == as_num) && cap_end.bad);
  assign end_charge_want = (state == EndCharge);

  // Keep the only cell of a frame that ended bad, uncharged, as the spare. A first cell takes
  // the spare, or one kept in the same cycle, instead of a request. A request already waiting
  // is kept, so the spare then waits for a later frame.
  logic charge_sel;
  logic spare_valid;
  logic [CellW-1:0] spare_id;
  logic keep_now;
  logic spare_avail;
  logic [CellW-1:0] spare_cell;
  logic spare_want;

  logic keep_ok;
  logic keep_fast;
  logic spare_leaving;
  logic spare_returns;
  logic spare_released;

  assign keep_ok = as_has && (as_cells == CellCntW'(1)) && !as_charged && !spare_valid;
  assign keep_now = !IsCpu && keep_ok
      && ((capture && !cap_end.no_cell && cap_end.bad) || keep_fast);
  assign spare_avail = spare_valid || keep_now;
  assign spare_cell = spare_valid ? spare_id : as_frame;
  assign spare_want = spare_avail && want_any && slot_first[alloc_slot] && !spare_leaving;
  assign cell_want = want_any && (slot_first[alloc_slot] || !as_trunc)
      && !spare_want;
  assign spare_take = spare_want && !charge_sel && (req_held != ReqCell);
  assign spare_keep = keep_now;

  // A class charge goes ahead of the first cell of the next frame and of the capture
  assign charge_sel = (req_held == ReqCharge)
      || ((req_held == ReqNone) && !end_charge_want && charge_want);

  // Keep a request that waits, else serve the end, the charge, the cell
  always_comb begin
    req_kind = ReqNone;
    if (req_held != ReqNone) begin
      req_kind = req_held;
    end else if (end_charge_want) begin
      req_kind = ReqEndCharge;
    end else if (charge_want) begin
      req_kind = ReqCharge;
    end else if (cell_want) begin
      req_kind = ReqCell;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_held <= ReqNone;
    end else begin
      req_held <= (alloc_valid && !alloc_ready) ? req_kind : ReqNone;
    end
  end

  assign alloc_valid = (req_kind != ReqNone);
  assign alloc_skip = want_any && !slot_first[alloc_slot] && as_trunc;
  assign alloc_fire = alloc_ready && (req_kind == ReqCell);

  // Answer of a first cell, from the cell manager or from the spare
  logic cell_answer;
  logic answer_ok;
  logic [CellW-1:0] answer_cell;
  gft_drop_e answer_reason;

  assign cell_answer = alloc_fire || spare_take;
  assign answer_ok = spare_take ? spare_ok : alloc_rsp.ok;
  assign answer_cell = spare_take ? spare_cell : alloc_rsp.cell_id;
  assign answer_reason = (spare_take || alloc_rsp.port_full) ? DropPortCells : DropClassCells;
  assign charge_fire = alloc_ready && (req_kind == ReqCharge);
  assign end_charge_fire = alloc_ready && (req_kind == ReqEndCharge);
  assign alloc_req.first = (req_kind == ReqCell) && slot_first[alloc_slot];
  assign alloc_req.prev = as_tail;
  assign alloc_req.port = PortW'(Port);
  assign alloc_req.charge = (req_kind == ReqCharge) || (req_kind == ReqEndCharge);
  assign alloc_req.charged = (req_kind == ReqCell) && !slot_first[alloc_slot] && as_charged;
  assign alloc_req.tc = (req_kind == ReqEndCharge) ? cur.tc
      : (req_kind == ReqCharge) ? as_dec.tc : as_tc;
  assign alloc_req.yellow = (req_kind == ReqEndCharge) ? cur.yellow
      : (req_kind == ReqCharge) ? as_dec.yellow : as_yellow;
  assign alloc_req.held = (req_kind == ReqEndCharge) ? ef.cells : as_cells;

  // Every cell of the oldest frame not yet captured has an answer once the
  // allocation side has reached that frame and the next cell to allocate is
  // free or starts a new frame. A frame of one word ends before its own
  // first cell is answered, and must not take the allocation state of the
  // frame before it. A class charge on the way is waited for, because the
  // close record takes its result.
  assign capture = cap_open && (cap_end.no_cell || ((as_num == cap_num)
      && (!want_any || slot_first[alloc_slot]) && !charge_sel));

  // A shed frame that ended bad and holds no cell needs no end stage, so it
  // leaves the closing queue at its head and only its drop is counted
  assign close_skip = !IsCpu && head_closed && !head_end.decided && head_end.bad
      && !head_cap.has_cells;
  assign ef_push = head_closed && ef_in_ready && !close_skip;
  assign close_pop = ef_push || close_skip;
  assign ef_in.frame = head_cap.frame;
  assign ef_in.has_cells = head_cap.has_cells;
  assign ef_in.tail = head_cap.tail;
  // A bad frame is never read, so its length only has to name its cells
  // for the free. An aborted frame can end in an empty word that opened a
  // cell of its own.
  assign ef_in.len = (head_end.bad || head_cap.trunc) ? cells_len(head_cap.cells) : head_end.len;
  assign ef_in.cells = head_cap.cells;
  assign ef_in.bad = head_end.bad;
  // An injected frame under 60 bytes comes from the CPU port as a runt
  assign ef_in.reason = head_end.aborted ? DropSoftReset
      : head_end.short_frame ? DropShort : DropRxError;
  assign ef_in.refused = head_cap.trunc;
  assign ef_in.refused_reason = head_cap.reason;
  assign ef_in.charged = head_cap.charged;
  assign ef_in.tick = head_end.tick;
  assign ef_in.stamp = head_end.stamp;
  assign ef_in.slot = head_end.slot;
  assign ef_in.decided = head_end.decided;
  assign ef_in.dnum = head_end.dnum;

  // Record of a frame end
  logic word_bad;
  logic [LenW:0] len_sum;

  assign word_bad = in.bad || (in.err != RxOk);
  assign len_sum = (in.sof ? '0 : {1'b0, rx_len}) + (LenW + 1)'(gft_keep_bytes(in.keep));
  // A shed frame that ends bad in its first beat leaves no record when it needs no cell, or when
  // its only cell is answered and no older frame waits for its capture, so that the cell
  // becomes the spare at once. Its drop is counted without the end stage.
  logic fast_drop;

  // Give up the first-cell request of such a frame while it has not been presented, because a
  // request can wait three rounds of the contexts and runts come every 13 cycles
  logic give_up;

  assign give_up = !IsCpu && take && skip_beat && in_shed && !in.sof
      && (slot_state[cur_slot] == SlotWant) && !((alloc_slot == cur_slot)
      && ((req_held == ReqCell) || (req_kind == ReqCell) || spare_take));

  assign keep_fast = !IsCpu && take && skip_beat && in_shed && !no_cell && !cap_open
      && (as_num == close_num) && !charge_sel && keep_ok;
  assign fast_drop = give_up || (!IsCpu && take && skip_beat && in_shed
      && (no_cell || (!cap_open && (as_num == close_num) && !charge_sel && (keep_ok || !as_has))));
  assign close_push = take && in.eof && !fast_drop;
  assign close_num = in.sof ? rx_num + 1'b1 : rx_num;

  always_comb begin
    close_end = '0;
    close_end.len = len_sum[LenW] ? '1 : len_sum[LenW-1:0];
    close_end.bad = word_bad;
    close_end.aborted = (in.err == RxAbort);
    close_end.short_frame = IsCpu && (in.err == RxRunt);
    close_end.tick = in.sof ? now.tick : rx_tick;
    close_end.stamp = in.sof ? in_stamp : rx_stamp;
    close_end.slot = in.sof ? rx_slot : !rx_slot;
    close_end.decided = !in_shed;
    close_end.dnum = rx_dnum;
    close_end.no_cell = no_cell;
  end

  // Cells of the frame as the allocation side leaves it, none for a frame without a cell
  always_comb begin
    capture_data = '0;
    if (!cap_end.no_cell) begin
      capture_data.frame = as_frame;
      capture_data.tail = as_tail;
      capture_data.has_cells = as_has && !keep_now;
      capture_data.trunc = as_trunc;
      capture_data.cells = keep_now ? '0 : as_cells;
      capture_data.charged = as_charged;
      capture_data.reason = as_reason;
    end
  end

  // ---------------------------------------------------------------------
  // Receive, pack and allocate

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_open       <= 1'b0;
      rx_first_cell <= 1'b0;
      rx_word       <= '0;
      rx_slot       <= 1'b0;
      rx_num        <= '1;
      rx_dnum       <= '0;
      rx_len        <= '0;
      rx_tick       <= '0;
      rx_stamp      <= '0;
      cur_slot      <= '1;
      ent_state     <= {Entries{EntFree}};
      ent_beat      <= '0;
      ent_slot      <= '0;
      ent_last      <= '0;
      ent_cell_last <= '0;
      ent_drop      <= '0;
      ent_wr        <= '0;
      ent_rd        <= '0;
      slot_state    <= {Slots{SlotFree}};
      slot_first    <= '0;
      slot_empty    <= '0;
      slot_id       <= '0;
      slot_dnum     <= '0;
      slot_num      <= '0;
      want_slot     <= '0;
      want_head     <= '0;
      want_count    <= '0;
      as_frame      <= '0;
      as_tail       <= '0;
      as_has        <= 1'b0;
      as_trunc      <= 1'b0;
      as_cells      <= '0;
      as_live       <= 1'b0;
      as_num        <= '1;
      as_dnum       <= '0;
      as_charged    <= 1'b0;
      as_tc         <= '0;
      as_yellow     <= 1'b0;
      as_reason     <= DropNone;
      spare_valid   <= 1'b0;
      spare_id      <= '0;
    end else begin
      // Keep the spare, or hand it to the frame that takes it
      if ((spare_take && spare_ok) || spare_released) begin
        spare_valid <= 1'b0;
      end else if (keep_now) begin
        spare_valid <= 1'b1;
        spare_id    <= as_frame;
      end

      // Take one word
      if (take) begin
        rx_len  <= len_sum[LenW] ? '1 : len_sum[LenW-1:0];
        rx_word <= widx + 1'b1;
        rx_open <= !in.eof;
        rx_first_cell <= (in.sof || rx_first_cell) && !cell_done;
        if (in.eof && !in_shed) rx_dnum <= rx_dnum + 1'b1;
        if (in.sof) begin
          rx_tick  <= now.tick;
          rx_stamp <= in_stamp;
          rx_slot  <= !rx_slot;
          rx_num   <= rx_num + 1'b1;
        end

        if (new_cell && !no_cell) begin
          cur_slot <= next_slot;
          want_slot[want_head+SlotW'(want_count)] <= next_slot;
          slot_state[next_slot] <= SlotWant;
          slot_first[next_slot] <= in.sof;
          if (in.sof) begin
            slot_dnum[next_slot] <= rx_dnum;
            slot_num[next_slot]  <= rx_num + 1'b1;
          end
        end

        if (skip_beat) begin
          // Give back the entry the frame opened, or free a slot already answered
          if (!in.sof) ent_state[ent_wr] <= EntFree;
          if (!new_cell && (slot_state[cur_slot] inside {SlotOk, SlotBad})) begin
            slot_state[cur_slot] <= SlotFree;
          end else if (give_up) begin
            slot_state[cur_slot] <= SlotFree;
          end else if (!no_cell) begin
            slot_empty[skip_slot] <= 1'b1;
          end
        end else begin
          if (new_beat) begin
            ent_beat[ent_wr] <= BeatW'(widx >> LaneW);
            ent_slot[ent_wr] <= new_cell ? next_slot : cur_slot;
          end
          ent_state[ent_wr] <= beat_done ? EntReady : EntFill;
          ent_last[ent_wr] <= in.eof;
          ent_cell_last[ent_wr] <= cell_done;
          ent_drop[ent_wr] <= in.eof && word_bad;
          if (beat_done) ent_wr <= ent_next(ent_wr);
        end
      end

      // Write or discard the oldest full beat
      if (ent_leave) begin
        ent_state[ent_rd] <= EntFree;
        ent_rd <= ent_next(ent_rd);
        if (rd_ent_cell_last) begin
          slot_state[rd_ent_slot] <= SlotFree;
        end
      end

      // Answer of the cell manager or the spare, or a skipped cell of a truncated frame
      if (cell_answer) begin
        if (slot_first[alloc_slot]) begin
          as_num     <= slot_num[alloc_slot];
          as_dnum    <= slot_dnum[alloc_slot];
          as_live    <= answer_ok;
          as_charged <= 1'b0;
        end
        if (answer_ok) begin
          as_tail <= answer_cell;
          slot_state[alloc_slot] <= SlotOk;
          slot_id[alloc_slot] <= answer_cell;
          if (slot_first[alloc_slot]) begin
            as_frame <= answer_cell;
            as_has   <= 1'b1;
            as_trunc <= 1'b0;
            as_cells <= CellCntW'(1);
          end else begin
            as_cells <= as_cells + 1'b1;
          end
        end else begin
          slot_state[alloc_slot] <= SlotBad;
          as_trunc <= 1'b1;
          if (slot_first[alloc_slot]) begin
            as_has    <= 1'b0;
            as_cells  <= '0;
            as_reason <= answer_reason;
          end else begin
            as_reason <= DropTruncated;
          end
        end
      end else if (alloc_skip) begin
        slot_state[alloc_slot] <= SlotBad;
      end else if ((capture && !cap_end.no_cell) || (fast_drop && !no_cell && !give_up)) begin
        as_live <= 1'b0;
      end

      // Keep the order of the slots that wait for a cell
      want_count <= want_count + (SlotW + 1)'(take && new_cell && !no_cell)
          - (SlotW + 1)'(cell_answer || alloc_skip) - (SlotW + 1)'(give_up);
      if (cell_answer || alloc_skip) want_head <= want_head + 1'b1;

      // Free an answered slot that has no beat left
      if (cell_answer && slot_empty_now) begin
        slot_state[alloc_slot] <= SlotFree;
        slot_empty[alloc_slot] <= 1'b0;
      end

      // Class charge at the decision: a refusal drops the frame whole
      if (charge_fire) begin
        if (alloc_rsp.ok) begin
          as_charged <= 1'b1;
          as_tc      <= as_dec.tc;
          as_yellow  <= as_dec.yellow;
        end else begin
          as_trunc  <= 1'b1;
          as_reason <= DropClassCells;
        end
      end
    end
  end

  // Beat data, written in place lane by lane
  always_ff @(posedge clk) begin
    if (take) begin
      ent_data[ent_wr][32*lane+:32] <= in.data;
    end
  end

  // Decisions, taken in frame order
  assign dec_take = dec_valid && (32'(dec.ctx) == Ctx);

  always_comb begin
    dec_in = '0;
    dec_in.slot = dec.slot;
    dec_in.drop = dec.drop;
    dec_in.reason = dec.reason;
    dec_in.has_dest = (dec.dest != '0);
    dec_in.dest = dec.dest & ~dec.ct_mask;
    dec_in.tc = dec.tc;
    dec_in.in_tagged = dec.in_tagged;
    dec_in.vid = dec.vid;
    dec_in.pcp = dec.pcp;
    dec_in.untag = EgrN'(dec.untag);
    dec_in.rtag_op = dec.rtag_op;
    dec_in.seq = dec.seq;
    dec_in.has_role = (dec.frer_role != FrerNone);
    dec_in.stream = dec.stream;
    dec_in.yellow = dec.yellow;
    dec_in.metered = dec.metered;
    dec_in.max_sdu = dec.max_sdu;
    dec_in.trap = dec.trap;
    dec_in.ts_req = dec.ts_req;
  end

  // ---------------------------------------------------------------------
  // End of frame: row, FRER, enqueue, release

  logic good;
  logic cur_charged;
  logic admitted;
  logic has_role;
  logic drop_q;
  gft_drop_e drop_reason_q;

  assign start = (state == EndIdle) && ef_valid && (dec_ready || !ef.decided) && !charge_valid;

  // Give the spare back through a row and a release while the port is in soft reset, unless a
  // first cell is about to take it
  assign spare_returns = !IsCpu && soft_reset && spare_valid && !spare_want;
  assign spare_leaving = (state == EndSpareRow) || (state == EndSpareRelease);
  assign spare_released = (state == EndSpareRelease) && ref_dec_ready;

  // A frame whose header was shed ended bad and has no decision. Its end takes this one.
  dec_entry_t shed_dec;
  dec_entry_t start_eff;

  always_comb begin
    shed_dec = '0;
    shed_dec.slot = ef.slot;
    shed_dec.drop = 1'b1;
    shed_dec.reason = DropRxError;
    start_eff = ef.decided ? start_dec : shed_dec;
  end

  assign dec_pop = start && ef.decided;
  assign has_role = cur.has_role;

  // Judge the frame once its decision is here
  logic start_good;
  gft_drop_e start_fate;


  always_comb begin
    start_good = 1'b0;
    start_fate = DropNone;
    if (ef.bad) begin
      start_fate = ef.reason;
    end else if (start_eff.drop) begin
      start_fate = start_eff.reason;
    end else if (!start_eff.has_dest) begin
      start_fate = DropNoDest;
    end else if (ef.refused) begin
      start_fate = ef.refused_reason;
    end else if ((start_eff.max_sdu != '0) && (ef.len > start_eff.max_sdu)) begin
      start_fate = DropMaxSdu;
    end else begin
      start_good = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= EndIdle;
      cur           <= '0;
      cur_charged   <= 1'b0;
      good          <= 1'b0;
      admitted      <= 1'b0;
      drop_q        <= 1'b0;
      drop_reason_q <= DropNone;
    end else begin
      unique case (state)
        EndIdle: begin
          if (start) begin
            cur <= start_eff;
            cur_charged <= ef.charged;
            good <= start_good;
            drop_q <= !start_good;
            drop_reason_q <= start_fate;
            // A frame that ended before its decision is charged now
            if (ef.has_cells && !ef.bad && !ef.refused && !ef.charged && !start_eff.drop
                && start_eff.has_dest) begin
              state <= EndCharge;
            end else begin
              state <= ef.has_cells ? EndRow : EndFrer;
            end
          end else if (spare_returns) begin
            state <= EndSpareRow;
          end
        end
        EndCharge: begin
          if (end_charge_fire) begin
            if (alloc_rsp.ok) begin
              cur_charged <= 1'b1;
            end else begin
              good <= 1'b0;
              drop_q <= 1'b1;
              drop_reason_q <= DropClassCells;
            end
            state <= EndRow;
          end
        end
        EndRow: begin
          if (ft_ready) state <= EndFrer;
        end
        EndFrer: begin
          if (!has_role) begin
            state <= good ? EndEnqueue : EndRelease;
          end else if (end_ready) begin
            // FRER gives no verdict for a frame that ended bad
            state <= ef.bad ? EndRelease : EndVerdict;
          end
        end
        EndVerdict: begin
          if (verdict_valid && (32'(verdict.ctx) == Ctx) && (verdict.slot == ef.slot)) begin
            if (good && verdict.pass) begin
              state <= EndEnqueue;
            end else begin
              if (good) begin
                drop_q <= 1'b1;
                drop_reason_q <= verdict.rogue ? DropFrerRogue : DropFrerDuplicate;
              end
              state <= EndRelease;
            end
          end
        end
        EndEnqueue: begin
          if (enq_ready) state <= EndResponse;
        end
        EndResponse: begin
          if (enq_rsp_valid && (32'(enq_rsp.ctx) == Ctx)) begin
            // FRER takes the commit of a cut-through copy from the copy itself
            admitted <= (enq_rsp.admitted != '0);
            state <= has_role ? EndDone : EndRelease;
          end
        end
        EndDone: begin
          if (done_ready) state <= EndRelease;
        end
        EndRelease: begin
          if (!ef.has_cells || ref_dec_ready) state <= EndIdle;
        end
        EndSpareRow: begin
          if (ft_ready) state <= EndSpareRelease;
        end
        EndSpareRelease: begin
          if (ref_dec_ready) state <= EndIdle;
        end
        default: state <= EndIdle;
      endcase
    end
  end

  assign ef_pop = (state == EndRelease) && (!ef.has_cells || ref_dec_ready);

  // Stored copies that a later frame of the context must not overtake. A copy counts from
  // its decision until the cycle after its enqueue is answered, when the class queue shows it.
  logic cur_held;
  logic [MaxClasses-1:0][CFG.num_ports-1:0] held_next;

  assign cur_held = !drop_q && (state inside {EndCharge, EndRow, EndFrer, EndVerdict, EndEnqueue,
                                              EndResponse});

  // Gather each class as one OR of its entries, so that the terms form a tree and not a
  // chain of selects by class
  always_comb begin
    for (int unsigned c = 0; c < MaxClasses; c++) begin
      held_next[c] = '0;
      for (int unsigned e = 0; e < DecDepth; e++) begin
        held_next[c] = held_next[c] | ({CFG.num_ports{dec_live[e] && !dec_list[e].drop &&
            (32'(dec_list[e].tc) == c)}} & dec_list[e].dest[CFG.num_ports-1:0]);
      end
      held_next[c] = held_next[c] | ({CFG.num_ports{cur_held && (32'(cur.tc) == c)}} &
          cur.dest[CFG.num_ports-1:0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_copies <= '0;
    end else begin
      held_copies <= held_next;
    end
  end

  // Row
  // The row of a spare names one cell that no port holds
  assign ft_valid = (state == EndRow) || (state == EndSpareRow);
  assign ft_wr.frame = spare_leaving ? spare_id : ef.frame;
  assign ft_wr.row.len = spare_leaving ? LenW'(CellBytes) : ef.len;
  assign ft_wr.row.bad = ef.bad || ef.refused || spare_leaving;
  assign ft_wr.row.tail = spare_leaving ? spare_id : ef.tail;
  assign ft_wr.row.tick = ef.tick;
  assign ft_wr.row.src_port = spare_leaving ? SparePort : PortW'(Port);
  assign ft_wr.row.vlan_tagged = cur.in_tagged;
  assign ft_wr.row.vid = cur.vid;
  assign ft_wr.row.pcp = cur.pcp;
  assign ft_wr.row.untag = MaskW'(cur.untag);
  assign ft_wr.row.rtag_op = cur.rtag_op;
  assign ft_wr.row.seq = cur.seq;
  assign ft_wr.row.trap = cur.trap;
  assign ft_wr.row.ts_req = cur.ts_req;
  assign ft_wr.row.stamp = ef.stamp;
  assign ft_wr.charged = cur_charged && !spare_leaving;
  assign ft_wr.tc = cur.tc;

  // FRER messages
  assign end_valid = (state == EndFrer) && has_role;
  assign end_msg.ctx = CtxW'(Ctx);
  assign end_msg.slot = ef.slot;
  assign end_msg.good = good;
  assign end_msg.ended_bad = ef.bad;
  assign end_msg.over_sdu = (cur.max_sdu != '0) && (ef.len > cur.max_sdu);

  // Count the cycles since the last word of each decided frame, by its
  // decision number. FRER times the wait of a cut-through frame's record
  // from them, so only the express contexts of the ports count.
  localparam int unsigned AgeDepth = 2 ** (NumW - 1);
  localparam int unsigned AgeW = $bits(end_msg.elapsed);

  if (Ctx < CFG.num_ports) begin : g_last_age
    logic [AgeW-1:0] last_age[AgeDepth];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int unsigned a = 0; a < AgeDepth; a++) last_age[a] <= '1;
      end else begin
        for (int unsigned a = 0; a < AgeDepth; a++) begin
          if (close_push && !in_shed && (32'(rx_dnum[NumW-2:0]) == a)) begin
            last_age[a] <= AgeW'(1);
          end else if (last_age[a] != '1) begin
            last_age[a] <= last_age[a] + 1'b1;
          end
        end
      end
    end

    assign end_msg.elapsed = last_age[ef.dnum[NumW-2:0]];
  end else begin : g_no_age
    assign end_msg.elapsed = '1;
  end
  assign done_valid = (state == EndDone);
  assign done_msg.ctx = CtxW'(Ctx);
  assign done_msg.slot = ef.slot;
  assign done_msg.admitted = admitted;

  // Ask FRER to take a waiting end at once when the second frame behind it
  // starts. A parked copy's end is then no longer held, so that the third
  // frame's decision and end still find room. Do the same in a soft reset of
  // the port, the CPU port included, so that its drain never waits for a
  // frame on another port.
  int unsigned frames_behind;

  assign frames_behind = 32'(ef_count) - 1 + 32'(close_count) + 32'(rx_open);
  assign end_urgent = end_valid && ((frames_behind >= 2) || port_cfg.soft_reset);

  // Enqueue
  assign enq_valid = (state == EndEnqueue);
  assign enq_req.ctx = CtxW'(Ctx);
  assign enq_req.frame = ef.frame;
  assign enq_req.len = ef.len;
  assign enq_req.dest = cur.dest;
  assign enq_req.tc = cur.tc;
  assign enq_req.src_port = PortW'(Port);
  assign enq_req.yellow = cur.yellow;
  assign enq_req.tick = ef.tick;
  assign enq_req.vlan_tagged = cur.in_tagged;
  assign enq_req.untag = MaskW'(cur.untag);
  assign enq_req.rtag_op = cur.rtag_op;
  assign enq_req.trap = cur.trap;

  // Release and drop event
  assign ref_dec_valid = ((state == EndRelease) && ef.has_cells) || (state == EndSpareRelease);
  assign ref_dec_frame = spare_leaving ? spare_id : ef.frame;
  // Count a drop once the frame is finished with. Register the event,
  // because the release that finishes the frame waits on the cell
  // manager's arbiter, and the counters would add a long path after it.
  logic drop_done;
  gft_drop_e drop_done_reason;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_done        <= 1'b0;
      drop_done_reason <= DropNone;
    end else begin
      drop_done <= drop_q && ef_pop;
      if (drop_q && ef_pop) drop_done_reason <= drop_reason_q;
    end
  end

  // Count the drops of frames that skipped the end queue in the cycles the end stage leaves
  logic [SkipW-1:0] skip_rx;
  logic [SkipW-1:0] skip_abort;
  logic skip_emit;
  logic skip_emit_rx;

  assign skip_emit = !drop_done && ((skip_rx != '0) || (skip_abort != '0));
  assign skip_emit_rx = skip_emit && (skip_rx != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_rx    <= '0;
      skip_abort <= '0;
    end else begin
      skip_rx <= skip_rx + SkipW'(close_skip && !head_end.aborted)
          + SkipW'(fast_drop && (in.err != RxAbort)) - SkipW'(skip_emit_rx);
      skip_abort <= skip_abort + SkipW'(close_skip && head_end.aborted)
          + SkipW'(fast_drop && (in.err == RxAbort)) - SkipW'(skip_emit && !skip_emit_rx);
    end
  end

  // Report idle once every frame has released its cells and been counted
  always_comb begin
    idle = !rx_open && !close_busy && !ef_valid && (state == EndIdle) && !drop_done
        && !charge_valid && (skip_rx == '0) && (skip_abort == '0) && !(soft_reset && spare_valid);
    for (int unsigned e = 0; e < Entries; e++) begin
      if (ent_state[e] != EntFree) idle = 1'b0;
    end
    for (int unsigned n = 0; n < Slots; n++) begin
      if (slot_state[n] != SlotFree) idle = 1'b0;
    end
  end

  assign drop_ev_valid  = drop_done || skip_emit;
  assign drop_ev.reason = drop_done ? drop_done_reason
      : skip_emit_rx ? DropRxError : DropSoftReset;
  assign drop_ev.port   = PortW'(Port);

  // Charge the stream's meter once per metered frame that its header kept.
  // The next frame's end waits until the charge has been taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_valid <= 1'b0;
      charge <= '0;
    end else if (start && start_eff.metered && !start_eff.drop) begin
      charge_valid <= 1'b1;
      charge.stream <= start_eff.stream;
      charge.yellow <= start_eff.yellow;
      charge.len <= ef.len;
    end else if (charge_ready) begin
      charge_valid <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // Check a port context only, because the CPU context waits on in_ready
  if (!IsCpu) begin : g_port_space
    port_never_waits :
    assert property (@(posedge clk) disable iff (!rst_n)
        (in_valid && (rx_open || (in.sof && !soft_reset))) |-> space_ok)
    else $error("gft_ing_writer %0d: word lost, beat buffer, cell slot or end record busy", Ctx);
  end

  sof_only_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n) (take && rx_open) |-> !in.sof)
  else $error("gft_ing_writer %0d: start of frame inside a frame", Ctx);

  end_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_closed && !close_skip) |-> ef_in_ready || IsCpu)
  else $error("gft_ing_writer %0d: end queue full", Ctx);

  // The decisions must come in frame order, so the head decision belongs to the frame that starts
  decisions_in_frame_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && ef.decided |-> (ef.dnum == start_num) && (start_dec.slot == ef.slot))
  else $error("gft_ing_writer %0d: decision of slot %0d taken by frame %0d of slot %0d", Ctx,
              start_dec.slot, ef.dnum, ef.slot);

  skip_counts_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (close_skip || fast_drop) |-> (32'(skip_rx) + 2 < 2 ** SkipW)
      && (32'(skip_abort) + 2 < 2 ** SkipW))
  else $error("gft_ing_writer %0d: too many skipped drops waiting", Ctx);

  spare_only_first_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
      keep_now |-> !want_any || slot_first[alloc_slot])
  else $error("gft_ing_writer %0d: spare kept while its frame waits for a cell", Ctx);

  slots_wait_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !want_any || (slot_state[alloc_slot] == SlotWant))
  else $error("gft_ing_writer %0d: slot %0d answered out of order", Ctx, alloc_slot);

  shed_frame_ended_bad :
  assert property (@(posedge clk) disable iff (!rst_n) take && in.eof && in_shed |-> word_bad)
  else $error("gft_ing_writer %0d: header of a good frame shed", Ctx);

  ft_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ft_valid && !ft_ready) |=> ft_valid && $stable(
      ft_wr
  ));

  enq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (enq_valid && !enq_ready) |=> enq_valid && $stable(
      enq_req
  ));

  // The elapsed count goes on while the end waits
  end_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (end_valid && !end_ready) |=> end_valid && $stable(
      {end_msg.ctx, end_msg.slot, end_msg.good, end_msg.ended_bad}
  ));

  done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_valid && !done_ready) |=> done_valid && $stable(
      done_msg
  ));

  wr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_valid && !wr_ack) |=> wr_valid && $stable(
      wr_cell
  ) && $stable(
      wr_beat
  ));

  charge_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (charge_valid && !charge_ready) |=> charge_valid && $stable(
      charge
  ));

  alloc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_valid && !alloc_ready) |=> alloc_valid && $stable(
      alloc_req
  ));
`endif

endmodule
