// FRER stream row and pipeline types

package gft_frer_pkg;
  import gft_pkg::*;

  localparam int unsigned FrerCounters = 7;
  localparam int unsigned FrerCounterW = 64;
  localparam int unsigned FrerHistLenW = 7;

  // Counter numbers, as in the table command format
  localparam int unsigned CntPassed = 0;
  localparam int unsigned CntDiscarded = 1;
  localparam int unsigned CntOutOfOrder = 2;
  localparam int unsigned CntRogue = 3;
  localparam int unsigned CntLost = 4;
  localparam int unsigned CntResets = 5;
  localparam int unsigned CntLatent = 6;

  // Latent error periods are set in units of 1,024 ticks and timed in ticks
  localparam int unsigned LatentUnitW = 10;
  localparam int unsigned LatentTimeW = 16 + LatentUnitW;

  typedef enum logic [1:0] {
    FrerModeOff,
    FrerModePass,
    FrerModeSplit,
    FrerModeRecover
  } gft_frer_mode_e;

  // Per-stream configuration, in table field order
  typedef struct packed {
    logic                    rogue_ahead;
    logic [15:0]             latent_reset_period;
    logic [15:0]             latent_period;
    logic [15:0]             latent_difference;
    logic [2:0]              latent_paths;
    logic                    latent_en;
    logic                    keep_rtag;
    logic [15:0]             reset_ticks;
    logic [FrerHistLenW-1:0] hist_len;
    logic [MaskW-1:0]        split_mask;
    gft_frer_mode_e          mode;
  } gft_frer_cfg_t;

  localparam int unsigned FrerCfgW = $bits(gft_frer_cfg_t);

  // Stream row width for a history vector of hist bits. The header lane
  // keeps a copy of the leading part, the configuration and the recovery
  // state.
  function automatic int unsigned gft_frer_head_bits(int unsigned hist);
    return FrerCfgW + SeqW + hist + 1;
  endfunction

  function automatic int unsigned gft_frer_row_bits(int unsigned hist);
    return gft_frer_head_bits(hist) + TickW + 32 + 2 * LatentTimeW +
        FrerCounters * FrerCounterW;
  endfunction

  // Next SPLIT number of a stream
  typedef struct packed {
    logic [SeqW-1:0] seq;
  } gft_frer_split_t;

  // A port context closes a frame within this many cycles of taking its last word. The last
  // cell waits behind at most the held request, the end charge and the class charge, each
  // granted within one round of the contexts. A last beat that opens that cell can only wait
  // for its bank's slot after the answer, at most two wheels when the express context of the
  // port takes the slot first, so the two waits add up.
  function automatic int unsigned gft_close_bound(gft_cfg_t cfg);
    return 2 * gft_wheel_slots(cfg) + 3 * gft_num_ctx(cfg) + 4;
  endfunction

  // Ended frames a port context's writer holds for as long as the frame at the end stage can
  // keep the head: its close, its row write, its FRER end and done messages at the bound of the
  // outcome lane, its verdict, enqueue and release, and one cycle a step. Frames whose header
  // was taken take 8 receive words each, so the k-th ends (8k - 1) x 2.56 / 1.001 - 3 cycles
  // after the head at the earliest. The sum is scaled by 1001 / 20480 to stay in whole numbers.
  function automatic int unsigned gft_end_depth(gft_cfg_t cfg);
    int unsigned message_wait;
    int unsigned stage_hold;
    message_wait = 16 * ((2 * cfg.num_ports + 2 + 5) / 6);
    stage_hold = 8 * cfg.num_ports + 2 * message_wait + 17;
    return 1 + ((gft_close_bound(cfg) + stage_hold + 3) * 1001 + 2560) / 20480;
  endfunction

  // Records per context: a ring for every frame that the context's writer
  // can hold (the open frame, 5 closing and the end queue on a port context,
  // 2 closing and 3 ended on the CPU context). Only the express contexts of
  // the ports cut through, and each of them also has places aside for waits
  // for a cut-through commit.
  function automatic int unsigned gft_frer_rec_per_ctx(gft_cfg_t cfg);
    return 1 + 5 + gft_end_depth(cfg);
  endfunction

  localparam int unsigned FrerRecCpu = 1 + 2 + 3;
  localparam int unsigned FrerAsidePerCtx = 6;

  // Record index wide enough for every record of the largest build
  localparam int unsigned FrerMaxRecords = gft_frer_rec_per_ctx(GftCfgLarge) * 2 * MaxPorts +
      FrerRecCpu + FrerAsidePerCtx * MaxPorts;
  localparam int unsigned FrerRecIdxW = $clog2(FrerMaxRecords);

  // Cycles from a stored frame's last word that its record waits for a good
  // cut-through copy when the stored frame failed. The end message counts
  // the cycles already gone, and a count of the wait or more leaves none.
  // The wait covers the 92-cycle path to the commit queue and the second
  // commit's 99 cycles to execute on 16 ports, and with its release it ends
  // within six spacings of the shortest good frames.
  localparam int unsigned FrerCutWait = 192;
  localparam int unsigned FrerCutWaitW = $clog2(FrerCutWait + 1);

  // Commits of one express context that can wait for FRER outside the
  // outcome lane: the queue's two and the report of this cycle
  localparam int unsigned FrerCutQueued = 3;

  // Commits between the queue and the records: the queue's output and the
  // outcome lane's three stages to execute
  localparam int unsigned FrerLaneCuts = 4;

  // Pending record state: waiting for the end, passed and waiting for the
  // done message, lost to a partner copy that committed the number, or
  // stored frame failed with cut-through copies still leaving
  typedef enum logic [1:0] {
    RecWait,
    RecPassed,
    RecLost,
    RecCut
  } gft_frer_rec_state_e;

  // A copy discarded at its header keeps a record with role FrerDiscarded
  // until its end, so that only an end that is not bad is counted, in the
  // rogue counter when rogue is set and as discarded otherwise. A record
  // made before a write of its stream's row is stale and commits nothing,
  // and one made before two writes is orphan as well and has no partners.
  typedef struct packed {
    logic                valid;
    logic                stale;
    logic                orphan;
    logic [StreamW-1:0]  stream;
    logic [SeqW-1:0]     seq;
    logic                slot;
    gft_frer_role_e      role;
    gft_frer_rec_state_e state;
    logic                cut;
    logic                committed;
    logic                lost_counted;
    logic                rogue;
  } gft_frer_rec_t;

  typedef enum logic [2:0] {
    OpHeader,
    OpEnd,
    OpDone,
    OpTable,
    OpSweep,
    OpCut,
    OpExpire
  } gft_frer_op_e;

  // One operation in the update pipeline
  typedef struct packed {
    gft_frer_op_e           kind;
    logic                   has_row;
    logic [StreamW-1:0]     stream;
    logic [CtxW-1:0]        ctx;
    logic [FrerRecIdxW-1:0] rec;
    logic                   slot;
    logic                   flag;
    logic                   ended_bad;
    logic [SeqW-1:0]        seq;
    gft_frer_req_t          req;
    logic                   tbl_write;
    logic                   tbl_counter;
    logic [2:0]             tbl_select;
    logic                   tbl_err;
    gft_frer_cfg_t          tbl_cfg;
  } gft_frer_op_t;

endpackage
