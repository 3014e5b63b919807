// Greenfield-TSN shared definitions

package gft_pkg;

  // Supported range
  localparam int unsigned MaxPorts = 16;
  localparam int unsigned MaxClasses = 8;
  localparam int unsigned MaxStreams = 256;
  localparam int unsigned MaxHistory = 64;
  localparam int unsigned MaxGclDepth = 1024;
  localparam int unsigned MaxGates = 16;
  localparam int unsigned MaxCells = 1024;
  localparam int unsigned CellBytes = 128;

  // Field widths at the top of the range
  localparam int unsigned PortW = 5;
  localparam int unsigned MaskW = MaxPorts + 1;
  localparam int unsigned CtxW = 6;
  localparam int unsigned ClassW = 3;
  localparam int unsigned CellW = 10;
  localparam int unsigned LenW = 11;
  localparam int unsigned StreamW = 8;
  localparam int unsigned SeqW = 16;
  localparam int unsigned VidW = 12;
  localparam int unsigned TickW = 16;
  localparam int unsigned GclIdxW = 10;
  localparam int unsigned TblDataW = 192;
  localparam int unsigned CntSelW = 7;

  // Source port of the frame-table row that gives a spare cell back. No port holds the cell,
  // so the cell manager takes it off the spares instead of off a port.
  localparam logic [PortW-1:0] SparePort = '1;

  // Frame sizes in bytes, FCS included
  localparam int unsigned MinFrameBytes = 64;
  localparam int unsigned MaxFrameBytes = 2000;

  // Build configuration
  typedef struct packed {
    int unsigned num_ports;
    int unsigned num_classes;
    int unsigned gcl_depth;
    int unsigned frer_history;
    int unsigned num_streams;
    int unsigned buffer_bytes;
    int unsigned fdb_entries;
    int unsigned fdb_ways;
    int unsigned stream_rules;
    int unsigned stream_gates;
    int unsigned queue_depth;
    int unsigned ts_fifo_depth;
    int unsigned learn_queue_depth;
    int unsigned ct_delay;
    logic [MaxPorts-1:0] merge_mask;
  } gft_cfg_t;

  localparam gft_cfg_t GftCfgDefault = '{
      num_ports: 8,
      num_classes: 8,
      gcl_depth: 256,
      frer_history: 32,
      num_streams: 128,
      buffer_bytes: 131072,
      fdb_entries: 4096,
      fdb_ways: 4,
      stream_rules: 16,
      stream_gates: 16,
      queue_depth: 64,
      ts_fifo_depth: 4,
      learn_queue_depth: 8,
      ct_delay: 39,
      merge_mask: 16'h003f
  };

  // Small corner: 3 ports with the bottom of every range
  localparam gft_cfg_t GftCfgSmall = '{
      num_ports: 3,
      num_classes: 2,
      gcl_depth: 8,
      frer_history: 2,
      num_streams: 16,
      buffer_bytes: 131072,
      fdb_entries: 4096,
      fdb_ways: 4,
      stream_rules: 16,
      stream_gates: 16,
      queue_depth: 64,
      ts_fifo_depth: 4,
      learn_queue_depth: 8,
      ct_delay: 34,
      merge_mask: 16'h0001
  };

  // Large corner: 16 ports with the top of every range
  localparam gft_cfg_t GftCfgLarge = '{
      num_ports: 16,
      num_classes: 4,
      gcl_depth: 1024,
      frer_history: 64,
      num_streams: 256,
      buffer_bytes: 131072,
      fdb_entries: 4096,
      fdb_ways: 4,
      stream_rules: 16,
      stream_gates: 16,
      queue_depth: 64,
      ts_fifo_depth: 4,
      learn_queue_depth: 8,
      ct_delay: 47,
      merge_mask: 16'h3fff
  };

`ifndef GFT_BUILD
  `define GFT_BUILD GftCfgDefault
`endif
  localparam gft_cfg_t GftCfgBuild = `GFT_BUILD;

  // Derived sizes
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned gft_pow2_ceil(int unsigned value);
    int unsigned result;
    result = 1;
    while (result < value) result = result << 1;
    return result;
  endfunction

  function automatic int unsigned gft_beat_bits(gft_cfg_t cfg);
    return 32 * gft_pow2_ceil(cfg.num_ports);
  endfunction

  function automatic int unsigned gft_num_cells(gft_cfg_t cfg);
    return cfg.buffer_bytes / CellBytes;
  endfunction

  function automatic int unsigned gft_beats_per_cell(gft_cfg_t cfg);
    return CellBytes * 8 / gft_beat_bits(cfg);
  endfunction

  function automatic int unsigned gft_wheel_slots(gft_cfg_t cfg);
    return 2 * gft_pow2_ceil(cfg.num_ports);
  endfunction

  // Contexts: express or whole-frame MAC of port p is p, the preemptable
  // MAC of port p is num_ports + p, and CPU injection is 2 * num_ports.
  function automatic int unsigned gft_num_ctx(gft_cfg_t cfg);
    return 2 * cfg.num_ports + 1;
  endfunction

  function automatic int unsigned gft_cpu_ctx(gft_cfg_t cfg);
    return 2 * cfg.num_ports;
  endfunction

  // The CPU port is port index num_ports and mask bit num_ports
  function automatic int unsigned gft_cpu_port(gft_cfg_t cfg);
    return cfg.num_ports;
  endfunction

  function automatic logic gft_ctx_exists(gft_cfg_t cfg, int unsigned ctx);
    if (ctx < cfg.num_ports) return 1'b1;
    if (ctx < 2 * cfg.num_ports) return cfg.merge_mask[ctx-cfg.num_ports];
    return ctx == 2 * cfg.num_ports;
  endfunction

  function automatic int unsigned gft_ctx_port(gft_cfg_t cfg, int unsigned ctx);
    if (ctx < cfg.num_ports) return ctx;
    if (ctx < 2 * cfg.num_ports) return ctx - cfg.num_ports;
    return cfg.num_ports;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Port word control codes
  localparam logic [7:0] CodeIdle = 8'h07;
  localparam logic [7:0] CodeStart = 8'hfb;
  localparam logic [7:0] CodeTerminate = 8'hfd;
  localparam logic [7:0] CodeError = 8'hfe;
  localparam logic [7:0] BytePreamble = 8'h55;

  // Delimiters: SFD for express and whole frames, then the backplane codes
  localparam logic [7:0] DelimExpress = 8'hd5;
  localparam logic [7:0] DelimStart0 = 8'he6;
  localparam logic [7:0] DelimStart1 = 8'h4c;
  localparam logic [7:0] DelimStart2 = 8'h7f;
  localparam logic [7:0] DelimStart3 = 8'hb3;
  localparam logic [7:0] DelimCont0 = 8'h61;
  localparam logic [7:0] DelimCont1 = 8'h52;
  localparam logic [7:0] DelimCont2 = 8'h9e;
  localparam logic [7:0] DelimCont3 = 8'h2a;
  localparam logic [31:0] McrcXor = 32'h0000_ffff;

  // EtherTypes and reserved addresses
  localparam logic [15:0] EtypeVlan = 16'h8100;
  localparam logic [15:0] EtypeRtag = 16'hf1c1;
  localparam logic [15:0] EtypePtp = 16'h88f7;
  localparam logic [47:0] MacLinkLocal = 48'h0180_c200_0000;

  // Time
  typedef struct packed {
    logic [47:0] sec;
    logic [29:0] ns;
  } gft_ptp_time_t;

  typedef logic [63:0] gft_lin_ns_t;

  // Time broadcast: the same instant as PTP time and as a linear ns count,
  // seconds times 10^9 plus ns modulo 2^64
  typedef struct packed {
    gft_ptp_time_t    ptp;
    gft_lin_ns_t      lin;
    logic [TickW-1:0] tick;
    logic             tick_pulse;
  } gft_now_t;

  // Two-phase step: pending while the engines prepare, apply for one cycle.
  // The split gives the same move as seconds modulo 2^48 and signed ns,
  // because the 64-bit delta of a load wraps. It is valid from the cycle
  // split is set until the apply.
  typedef struct packed {
    logic        pending;
    logic        apply;
    logic [63:0] delta_ns;
    logic        split;
    logic [47:0] split_sec;
    logic [30:0] split_ns;
  } gft_step_t;

  // Receive errors, carried on the last word of a frame
  typedef enum logic [2:0] {
    RxOk,
    RxFcs,
    RxRunt,
    RxOversize,
    RxCode,
    RxFragment,
    RxAbort
  } gft_rx_err_e;

  // Context word stream, lane 0 holds the first byte
  typedef struct packed {
    logic        sof;
    logic        eof;
    logic [3:0]  keep;
    logic [31:0] data;
    logic        bad;
    gft_rx_err_e err;
  } gft_word_t;

  // Count the bytes of a word, up to its highest kept lane
  function automatic logic [2:0] gft_keep_bytes(logic [3:0] keep);
    return keep[3] ? 3'd4 : keep[2] ? 3'd3 : keep[1] ? 3'd2 : keep[0] ? 3'd1 : 3'd0;
  endfunction

  // MAC receive output on a merge-capable port, before mPacket sorting
  typedef struct packed {
    gft_word_t  word;
    logic [7:0] delim;
    logic       mcrc;
  } gft_mac_word_t;

  // CPU injection metadata
  typedef struct packed {
    logic              directed;
    logic [MaskW-1:0]  dest;
    logic [ClassW-1:0] tc;
    logic              ts_req;
  } gft_cpu_meta_t;

  // Header event, exactly one per frame, at byte 18, byte 22 with an R-tag,
  // or at the last word of a shorter frame with short set
  typedef struct packed {
    logic [CtxW-1:0]  ctx;
    logic             slot;
    logic [PortW-1:0] port;
    logic             short_frame;
    logic [47:0]      dmac;
    logic [47:0]      smac;
    logic             vlan_tagged;
    logic [2:0]       pcp;
    logic             dei;
    logic [VidW-1:0]  vid;
    logic [15:0]      ethertype;
    logic             rtag;
    logic [SeqW-1:0]  seq;
    gft_cpu_meta_t    cpu;
  } gft_hdr_t;

  // Drop and discard reasons, counted per port
  typedef enum logic [3:0] {
    DropNone,
    DropRxError,
    DropVlan,
    DropNoDest,
    DropStreamGate,
    DropMaxSdu,
    DropMeter,
    DropFrerDuplicate,
    DropFrerRogue,
    DropPortCells,
    DropClassCells,
    DropQueueFull,
    DropResidence,
    DropTruncated,
    DropSoftReset,
    DropShort
  } gft_drop_e;

  typedef enum logic [1:0] {
    TrapNone,
    TrapLinkLocal,
    TrapPtp,
    TrapLearnMiss
  } gft_trap_e;

  typedef enum logic [1:0] {
    RtagKeep,
    RtagInsert,
    RtagStrip
  } gft_rtag_op_e;

  // FRER role of one copy: pending acceptance, parked behind a pending
  // copy, discarded at the header and counted at its end, or outside
  // recovery
  typedef enum logic [1:0] {
    FrerNone,
    FrerAccepted,
    FrerParked,
    FrerDiscarded
  } gft_frer_role_e;

  // Classification and forwarding decision, one per header event
  typedef struct packed {
    logic [CtxW-1:0]    ctx;
    logic               slot;
    logic               drop;
    gft_drop_e          reason;
    logic [MaskW-1:0]   dest;
    logic [ClassW-1:0]  tc;
    logic               in_tagged;
    logic [VidW-1:0]    vid;
    logic [2:0]         pcp;
    logic [MaskW-1:0]   untag;
    gft_rtag_op_e       rtag_op;
    logic [SeqW-1:0]    seq;
    gft_frer_role_e     frer_role;
    logic [StreamW-1:0] stream;
    logic               yellow;
    logic               metered;
    logic [LenW-1:0]    max_sdu;
    gft_trap_e          trap;
    logic               ts_req;
    logic [MaskW-1:0]   ct_mask;
  } gft_decision_t;

  // Frame table row, written once at the frame's end
  typedef struct packed {
    logic [LenW-1:0]  len;
    logic             bad;
    logic [CellW-1:0] tail;
    logic [TickW-1:0] tick;
    logic [PortW-1:0] src_port;
    logic             vlan_tagged;
    logic [VidW-1:0]  vid;
    logic [2:0]       pcp;
    logic [MaskW-1:0] untag;
    gft_rtag_op_e     rtag_op;
    logic [SeqW-1:0]  seq;
    gft_trap_e        trap;
    logic             ts_req;
    gft_ptp_time_t    stamp;
  } gft_frame_row_t;

  // Cell allocation, or with charge set the class charge of the cells
  // held at the decision. A cell of a charged frame is charged to tc.
  typedef struct packed {
    logic              first;
    logic [CellW-1:0]  prev;
    logic [PortW-1:0]  port;
    logic              charge;
    logic              charged;
    logic [ClassW-1:0] tc;
    logic              yellow;
    logic [LenW-7:0]   held;
  } gft_alloc_req_t;

  typedef struct packed {
    logic             ok;
    logic             port_full;
    logic [CellW-1:0] cell_id;
  } gft_alloc_rsp_t;

  typedef struct packed {
    logic [CellW-1:0]  frame;
    gft_frame_row_t    row;
    logic              charged;
    logic [ClassW-1:0] tc;
  } gft_ft_write_t;

  typedef struct packed {
    logic [CellW-1:0] frame;
    logic [4:0]       count;
  } gft_ref_add_t;

  // Enqueue of one frame to every destination in one cycle
  typedef struct packed {
    logic [CtxW-1:0]   ctx;
    logic [CellW-1:0]  frame;
    logic [LenW-1:0]   len;
    logic [MaskW-1:0]  dest;
    logic [ClassW-1:0] tc;
    logic [PortW-1:0]  src_port;
    logic              yellow;
    logic [TickW-1:0]  tick;
    logic              vlan_tagged;
    logic [MaskW-1:0]  untag;
    gft_rtag_op_e      rtag_op;
    gft_trap_e         trap;
  } gft_enq_req_t;

  typedef struct packed {
    logic [CtxW-1:0]  ctx;
    logic [MaskW-1:0] admitted;
    gft_drop_e        reason;
  } gft_enq_rsp_t;

  // Queue entry and prefetched head
  typedef struct packed {
    logic [CellW-1:0] frame;
    logic [LenW-1:0]  len;
    logic [TickW-1:0] tick;
    // Length after this port's edits, FCS excluded
    logic [LenW-1:0]  edit_len;
  } gft_qentry_t;

  typedef struct packed {
    logic        valid;
    gft_qentry_t entry;
  } gft_qhead_t;

  // Scheduler pick, handed to the egress reader
  typedef struct packed {
    logic [CellW-1:0]  frame;
    logic [LenW-1:0]   len;
    logic [ClassW-1:0] tc;
  } gft_pick_t;

  // Scheduler state offered to cut-through, per port
  typedef struct packed {
    logic [31:0]           free_ns;
    logic [MaxClasses-1:0] class_empty;
    logic [MaxClasses-1:0] elig;
  } gft_ct_sched_t;

  // Frame returned to the scheduler whole after an early end or an abandoned
  // remainder, with its context (1 for preemptable)
  typedef struct packed {
    logic      pre;
    gft_pick_t pick;
  } gft_resend_t;

  // Per-frame edit and extraction instructions, valid with the first word
  typedef struct packed {
    logic             push;
    logic             pop;
    logic [15:0]      tci;
    gft_rtag_op_e     rtag_op;
    logic [SeqW-1:0]  seq;
    logic             stomp;
    logic             ts_req;
    logic [PortW-1:0] src_port;
    gft_trap_e        trap;
    gft_ptp_time_t    stamp;
    logic [ClassW-1:0] tc;
  } gft_edit_t;

  // FRER end of frame: the writer reports each copy that has a role, with
  // the cycles since the frame's last word, which stop at 511. over_sdu
  // marks a frame longer than its stream's max SDU, whose cut-through
  // copies are all stomped.
  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic            slot;
    logic            good;
    logic            ended_bad;
    logic            over_sdu;
    logic [8:0]      elapsed;
  } gft_frer_end_t;

  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic            slot;
    logic            pass;
    logic            rogue;
  } gft_frer_verdict_t;

  // FRER commit after enqueue: admitted is set when any copy was admitted
  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic            slot;
    logic            admitted;
  } gft_frer_done_t;

  // Gate control list entry
  typedef enum logic [1:0] {
    GateSet,
    GateSetHold,
    GateSetRelease
  } gft_gate_op_e;

  typedef struct packed {
    gft_gate_op_e        op;
    logic [MaxGates-1:0] gates;
    logic [31:0]         interval_ns;
  } gft_gcl_entry_t;

  typedef struct packed {
    logic [GclIdxW-1:0] idx;
    gft_gcl_entry_t     entry;
  } gft_gcl_write_t;

  // List commit for one engine
  typedef struct packed {
    gft_ptp_time_t    base;
    logic [31:0]      cycle_ns;
    logic [31:0]      ext_ns;
    logic [GclIdxW:0] len;
  } gft_commit_t;

  // Commit handed to one engine, with the change time already resolved, as
  // a PTP time and as the low 32 bits of its linear time
  typedef struct packed {
    gft_ptp_time_t    change;
    logic [31:0]      change_lin;
    logic [31:0]      cycle_ns;
    logic [31:0]      ext_ns;
    logic [GclIdxW:0] len;
  } gft_swap_t;

  typedef struct packed {
    logic          pending;
    logic          swapped;
    gft_ptp_time_t swap_time;
  } gft_commit_status_t;

  // Gate states and, per class, the low 32 bits of the linear time up to
  // which the gate stays open, and the gates of the list's next change with
  // the low 32 bits of its time
  typedef struct packed {
    logic [MaxGates-1:0]         open;
    logic [MaxClasses-1:0][31:0] open_until;
    logic                        hold;
    logic                        next_valid;
    logic [MaxGates-1:0]         next_open;
    logic [31:0]                 next_ns;
  } gft_gate_status_t;

  // Timestamp FIFO entry
  typedef struct packed {
    gft_ptp_time_t time_stamp;
    logic [15:0]   seq_id;
    logic [3:0]    msg_type;
  } gft_ts_entry_t;

  // Table command, one response per accepted request
  typedef enum logic [2:0] {
    TblRead,
    TblWrite,
    TblAdd,
    TblDelete,
    TblFlush
  } gft_tbl_op_e;

  typedef struct packed {
    gft_tbl_op_e         op;
    logic [15:0]         index;
    logic [TblDataW-1:0] data;
  } gft_tbl_req_t;

  typedef struct packed {
    logic                err;
    logic [TblDataW-1:0] data;
  } gft_tbl_rsp_t;

  // Credit-based shaper settings: idle slope in 1/65,536 of the port rate,
  // high credit in bytes
  localparam int unsigned CbsSlopeW = 17;
  localparam int unsigned CbsHiW = 16;
  localparam int unsigned CbsSlopeMax = 65536;

  typedef logic [MaxClasses-1:0][CbsSlopeW-1:0] gft_cbs_slope_t;
  typedef logic [MaxClasses-1:0][CbsHiW-1:0] gft_cbs_hi_t;

  // Per-port configuration
  typedef struct packed {
    logic                   enable;
    logic                   soft_reset;
    logic [7:0][ClassW-1:0] pcp_map;
    logic [VidW-1:0]        pvid;
    logic [2:0]             default_pcp;
    logic                   ingress_filter;
    logic [15:0]            rx_latency_ns;
    logic [15:0]            tx_latency_ns;
    logic                   preempt_en;
    logic [MaxClasses-1:0]  express_mask;
    logic [1:0]             min_frag;
    logic [CellW:0]         cell_limit;
    logic [MaxClasses-1:0][LenW-1:0] ct_max_sdu;
    gft_cbs_slope_t         cbs_slope;
    gft_cbs_hi_t            cbs_hi_credit;
  } gft_port_cfg_t;

  // Switch-wide configuration
  typedef struct packed {
    logic [15:0]           tick_div;
    logic [15:0]           age_period;
    logic [TickW-1:0]      max_residence;
    logic [CellW:0]        class_reserve;
    logic [CellW:0]        shared_limit;
    logic [7:0]            queue_limit;
    logic [MaxClasses-1:0] ct_mask;
    logic [7:0]            ct_delay;
    logic                  learn_en;
  } gft_sw_cfg_t;

  // Header-time requests to the stream filter and to FRER, one at most
  // every cycle, answered a fixed number of cycles later
  localparam int unsigned PsfpLatency = 4;
  localparam int unsigned FrerLatency = 4;

  typedef struct packed {
    logic               stream_valid;
    logic [StreamW-1:0] stream;
    logic [ClassW-1:0]  tc;
  } gft_psfp_req_t;

  typedef struct packed {
    logic            drop;
    gft_drop_e       reason;
    logic [LenW-1:0] max_sdu;
    logic            yellow;
    logic            metered;
  } gft_psfp_rsp_t;

  // Meter charge at a frame's end, length without FCS
  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic               yellow;
    logic [LenW-1:0]    len;
  } gft_meter_charge_t;

  typedef struct packed {
    logic [CtxW-1:0]    ctx;
    logic               slot;
    logic [PortW-1:0]   port;
    logic               discard;
    logic               stream_valid;
    logic [StreamW-1:0] stream;
    logic               rtag;
    logic [SeqW-1:0]    seq;
  } gft_frer_req_t;

  typedef struct packed {
    gft_frer_role_e   role;
    logic             drop;
    gft_drop_e        reason;
    gft_rtag_op_e     rtag_op;
    logic [SeqW-1:0]  seq;
    logic             split;
    logic [MaskW-1:0] split_mask;
  } gft_frer_rsp_t;

  // Register access carried from the APB bridge into the core
  typedef struct packed {
    logic        write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
  } gft_reg_req_t;

  typedef struct packed {
    logic        err;
    logic [31:0] rdata;
  } gft_reg_rsp_t;

  // Time base control: rate in ns per cycle as 8.32 fixed point, and
  // one-cycle requests to step, load or slew the time
  typedef struct packed {
    logic [39:0]   incr;
    logic          step_req;
    logic [63:0]   step_ns;
    logic          load_req;
    gft_ptp_time_t load_time;
    logic          slew_req;
    logic [31:0]   slew_ns;
  } gft_tb_ctl_t;

  // Statistics events of one port from the transmit path and cut-through
  typedef struct packed {
    logic              mm_fragment;
    logic              mm_hold;
    logic              mm_abandon;
    logic              ct_sent;
    logic              ct_stomped;
    logic              ct_truncated;
    logic              ct_stored;
  } gft_cnt_ev_t;

  // Drop event for the counters
  typedef struct packed {
    logic [PortW-1:0] port;
    gft_drop_e        reason;
  } gft_drop_ev_t;

  // Cut-through
  localparam int unsigned CtCycleW = 16;
  localparam int unsigned CtMinDelay = 2;
  localparam int unsigned CtMaxDelay = 64;

  // Express context claimed by a cut-through copy
  typedef struct packed {
    logic [ClassW-1:0] tc;
    logic [31:0]       start_ns;
    logic [31:0]       end_ns;
    logic [LenW-1:0]   wire_bytes;
  } gft_ct_claim_t;

  // Frame whose cut-through copy left with a good FCS, with its number and
  // stream, which together name one pending frame of the context
  typedef struct packed {
    logic [CtxW-1:0]    ctx;
    logic               slot;
    logic [SeqW-1:0]    seq;
    logic [StreamW-1:0] stream;
  } gft_ct_frer_t;

  // Cycles a cut-through copy waits: the wire time of the bytes its edits remove, rounded up
  function automatic logic [3:0] gft_ct_wait(logic pop, logic push, gft_rtag_op_e rtag_op);
    logic tag_removed;
    logic rtag_removed;
    tag_removed  = pop && !push;
    rtag_removed = rtag_op == RtagStrip;
    if (tag_removed && rtag_removed) return 4'd7;
    if (rtag_removed) return 4'd4;
    if (tag_removed) return 4'd3;
    return 4'd0;
  endfunction

  // Bytes a cut-through copy's edits add
  function automatic logic [3:0] gft_ct_growth(logic pop, logic push, gft_rtag_op_e rtag_op);
    logic [3:0] bytes;
    bytes = (push && !pop) ? 4'd4 : 4'd0;
    if (rtag_op == RtagInsert) bytes = bytes + 4'd6;
    return bytes;
  endfunction

endpackage
