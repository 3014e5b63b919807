// Greenfield-TSN register map for the testbench

`ifndef GFT_REGS_SVH
`define GFT_REGS_SVH


// Identification and build
localparam int unsigned GFT_ID = 32'h0000;
localparam int unsigned GFT_ID_VALUE = 32'h47465453;
localparam int unsigned GFT_VERSION = 32'h0004;
localparam int unsigned GFT_VERSION_MINOR_SHIFT = 0;
localparam int unsigned GFT_VERSION_MINOR_MASK = 32'h000000FF;
localparam int unsigned GFT_VERSION_MAJOR_SHIFT = 8;
localparam int unsigned GFT_VERSION_MAJOR_MASK = 32'h0000FF00;
localparam int unsigned GFT_BUILD0 = 32'h0008;
localparam int unsigned GFT_BUILD0_PORTS_SHIFT = 0;
localparam int unsigned GFT_BUILD0_PORTS_MASK = 32'h0000001F;
localparam int unsigned GFT_BUILD0_CLASSES_SHIFT = 8;
localparam int unsigned GFT_BUILD0_CLASSES_MASK = 32'h00000F00;
localparam int unsigned GFT_BUILD0_HISTORY_SHIFT = 16;
localparam int unsigned GFT_BUILD0_HISTORY_MASK = 32'h007F0000;
localparam int unsigned GFT_BUILD1 = 32'h000C;
localparam int unsigned GFT_BUILD1_GCL_DEPTH_SHIFT = 0;
localparam int unsigned GFT_BUILD1_GCL_DEPTH_MASK = 32'h000007FF;
localparam int unsigned GFT_BUILD1_STREAMS_SHIFT = 16;
localparam int unsigned GFT_BUILD1_STREAMS_MASK = 32'h01FF0000;
localparam int unsigned GFT_BUILD2 = 32'h0010;
localparam int unsigned GFT_BUILD2_MERGE_SHIFT = 0;
localparam int unsigned GFT_BUILD2_MERGE_MASK = 32'h0000FFFF;
localparam int unsigned GFT_BUILD2_CELLS_SHIFT = 16;
localparam int unsigned GFT_BUILD2_CELLS_MASK = 32'h07FF0000;
localparam int unsigned GFT_BUILD3 = 32'h0014;
localparam int unsigned GFT_BUILD3_FDB_SHIFT = 0;
localparam int unsigned GFT_BUILD3_FDB_MASK = 32'h00001FFF;
localparam int unsigned GFT_BUILD3_FDB_WAYS_SHIFT = 16;
localparam int unsigned GFT_BUILD3_FDB_WAYS_MASK = 32'h000F0000;
localparam int unsigned GFT_BUILD3_RULES_SHIFT = 24;
localparam int unsigned GFT_BUILD3_RULES_MASK = 32'h1F000000;
localparam int unsigned GFT_SCRATCH = 32'h0018;

// Switch configuration
localparam int unsigned GFT_SW_TICK = 32'h0040;
localparam int unsigned GFT_SW_TICK_DIV_SHIFT = 0;
localparam int unsigned GFT_SW_TICK_DIV_MASK = 32'h0000FFFF;
localparam int unsigned GFT_SW_TICK_AGE_SHIFT = 16;
localparam int unsigned GFT_SW_TICK_AGE_MASK = 32'hFFFF0000;
localparam int unsigned GFT_SW_RESIDENCE = 32'h0044;
localparam int unsigned GFT_SW_RESIDENCE_MAX_SHIFT = 0;
localparam int unsigned GFT_SW_RESIDENCE_MAX_MASK = 32'h0000FFFF;
localparam int unsigned GFT_SW_CELLS = 32'h0048;
localparam int unsigned GFT_SW_CELLS_RESERVE_SHIFT = 0;
localparam int unsigned GFT_SW_CELLS_RESERVE_MASK = 32'h000007FF;
localparam int unsigned GFT_SW_CELLS_SHARED_SHIFT = 16;
localparam int unsigned GFT_SW_CELLS_SHARED_MASK = 32'h07FF0000;
localparam int unsigned GFT_SW_QUEUE = 32'h004C;
localparam int unsigned GFT_SW_QUEUE_LIMIT_SHIFT = 0;
localparam int unsigned GFT_SW_QUEUE_LIMIT_MASK = 32'h000000FF;
localparam int unsigned GFT_SW_FWD = 32'h0050;
localparam int unsigned GFT_SW_FWD_CT_MASK_SHIFT = 0;
localparam int unsigned GFT_SW_FWD_CT_MASK_MASK = 32'h000000FF;
localparam int unsigned GFT_SW_FWD_CT_DELAY_SHIFT = 8;
localparam int unsigned GFT_SW_FWD_CT_DELAY_MASK = 32'h0000FF00;
localparam int unsigned GFT_SW_FWD_LEARN_EN = 32'd1 << 16;
localparam int unsigned GFT_SW_FREE_CELLS = 32'h0060;
localparam int unsigned GFT_SW_FREE_CELLS_MASK = 32'h000007FF;
localparam int unsigned GFT_SW_LEARN_DROPS = 32'h0064;
localparam int unsigned GFT_SW_SPARE_CELLS = 32'h0068;
localparam int unsigned GFT_SW_SPARE_CELLS_MASK = 32'h0000003F;

// Time base
localparam int unsigned GFT_TB_INCR_FRAC = 32'h0080;
localparam int unsigned GFT_TB_INCR_NS = 32'h0084;
localparam int unsigned GFT_TB_INCR_NS_MASK = 32'h000000FF;
localparam longint unsigned GFT_TB_INCR_RESET = 40'h0C80000000;
localparam int unsigned GFT_TB_STEP_LO = 32'h0088;
localparam int unsigned GFT_TB_STEP_HI = 32'h008C;
localparam int unsigned GFT_TB_LOAD_SEC_LO = 32'h0090;
localparam int unsigned GFT_TB_LOAD_SEC_HI = 32'h0094;
localparam int unsigned GFT_TB_LOAD_NS = 32'h0098;
localparam int unsigned GFT_TB_SLEW = 32'h009C;
localparam int unsigned GFT_TB_CTRL = 32'h00A0;
localparam int unsigned GFT_TB_CTRL_STEP = 32'd1 << 0;
localparam int unsigned GFT_TB_CTRL_LOAD = 32'd1 << 1;
localparam int unsigned GFT_TB_CTRL_SLEW = 32'd1 << 2;
localparam int unsigned GFT_TB_STATUS = 32'h00A4;
localparam int unsigned GFT_TB_STATUS_STEP_BUSY = 32'd1 << 0;
localparam int unsigned GFT_TB_STATUS_SLEW_BUSY = 32'd1 << 1;
localparam int unsigned GFT_TB_TIME_NS = 32'h00A8;
localparam int unsigned GFT_TB_TIME_SEC_LO = 32'h00AC;
localparam int unsigned GFT_TB_TIME_SEC_HI = 32'h00B0;
localparam int unsigned GFT_SEC_HI_MASK = 32'h0000FFFF;
localparam int unsigned GFT_NS_MASK = 32'h3FFFFFFF;

// Interrupts
localparam int unsigned GFT_IRQ_STATUS = 32'h00C0;
localparam int unsigned GFT_IRQ_ENABLE = 32'h00C4;
localparam int unsigned GFT_IRQ_TBL_DONE = 32'd1 << 0;
localparam int unsigned GFT_IRQ_STEP_DONE = 32'd1 << 1;
localparam int unsigned GFT_IRQ_FRER_LATENT = 32'd1 << 2;
localparam int unsigned GFT_IRQ_SWAP = 32'h00C8;
localparam int unsigned GFT_IRQ_SWAP_ENABLE = 32'h00CC;
localparam int unsigned GFT_IRQ_TS = 32'h00D0;
localparam int unsigned GFT_IRQ_TS_ENABLE = 32'h00D4;
localparam int unsigned GFT_IRQ_DROP = 32'h00D8;
localparam int unsigned GFT_IRQ_DROP_ENABLE = 32'h00DC;

// Table commands
localparam int unsigned GFT_TBL_CMD = 32'h0100;
localparam int unsigned GFT_TBL_CMD_OP_SHIFT = 0;
localparam int unsigned GFT_TBL_CMD_OP_MASK = 32'h00000007;
localparam int unsigned GFT_TBL_CMD_TABLE_SHIFT = 4;
localparam int unsigned GFT_TBL_CMD_TABLE_MASK = 32'h00000070;
localparam int unsigned GFT_TBL_CMD_INDEX_SHIFT = 16;
localparam int unsigned GFT_TBL_CMD_INDEX_MASK = 32'hFFFF0000;
localparam int unsigned GFT_TBL_STATUS = 32'h0104;
localparam int unsigned GFT_TBL_STATUS_BUSY = 32'd1 << 0;
localparam int unsigned GFT_TBL_STATUS_ERR = 32'd1 << 1;
localparam int unsigned GFT_TBL_DATA_WORDS = 6;
localparam int unsigned GFT_TBL_FDB = 0;
localparam int unsigned GFT_TBL_VLAN = 1;
localparam int unsigned GFT_TBL_STREAM = 2;
localparam int unsigned GFT_TBL_PSFP = 3;
localparam int unsigned GFT_TBL_FRER = 4;
localparam int unsigned GFT_OP_READ = 0;
localparam int unsigned GFT_OP_WRITE = 1;
localparam int unsigned GFT_OP_ADD = 2;
localparam int unsigned GFT_OP_DELETE = 3;
localparam int unsigned GFT_OP_FLUSH = 4;

// Table indices
localparam int unsigned GFT_FRER_CNT_PASSED = 0;
localparam int unsigned GFT_FRER_CNT_DISCARDED = 1;
localparam int unsigned GFT_FRER_CNT_OUT_OF_ORDER = 2;
localparam int unsigned GFT_FRER_CNT_ROGUE = 3;
localparam int unsigned GFT_FRER_CNT_LOST = 4;
localparam int unsigned GFT_FRER_CNT_RESETS = 5;
localparam int unsigned GFT_FRER_CNT_LATENT = 6;
localparam int unsigned GFT_FRER_MODE_OFF = 0;
localparam int unsigned GFT_FRER_MODE_PASS = 1;
localparam int unsigned GFT_FRER_MODE_SPLIT = 2;
localparam int unsigned GFT_FRER_MODE_RECOVER = 3;

// FRER row fields of the latent error test, bit positions in the row
localparam int unsigned GFT_FRER_LATENT_EN_BIT = 43;
localparam int unsigned GFT_FRER_LATENT_PATHS_LSB = 44;
localparam int unsigned GFT_FRER_LATENT_DIFF_LSB = 47;
localparam int unsigned GFT_FRER_LATENT_PERIOD_LSB = 63;
localparam int unsigned GFT_FRER_LATENT_RESET_LSB = 79;

// Stream filter row fields of the meter, bit positions in the row
localparam int unsigned GFT_PSFP_CIR_LSB = 17;
localparam int unsigned GFT_PSFP_CBS_LSB = 49;
localparam int unsigned GFT_PSFP_EIR_LSB = 73;
localparam int unsigned GFT_PSFP_EBS_LSB = 97;
localparam int unsigned GFT_PSFP_METER_USED_BIT = 121;

// Port statistics
localparam int unsigned GFT_STAT_RX_BCAST = 0;
localparam int unsigned GFT_STAT_RX_MCAST = 1;
localparam int unsigned GFT_STAT_RX_UNDERSIZE = 2;
localparam int unsigned GFT_STAT_RX_FRAGMENTS = 3;
localparam int unsigned GFT_STAT_RX_LONG = 4;
localparam int unsigned GFT_STAT_RX_JABBER = 5;
localparam int unsigned GFT_STAT_TX_BCAST = 16;
localparam int unsigned GFT_STAT_TX_MCAST = 17;
localparam int unsigned GFT_STAT_MM_TX_FRAGMENTS = 40;
localparam int unsigned GFT_STAT_MM_TX_HOLDS = 41;
localparam int unsigned GFT_STAT_MM_TX_ABANDONED = 42;
localparam int unsigned GFT_STAT_MM_RX_FRAGMENTS = 44;
localparam int unsigned GFT_STAT_MM_RX_REASSEMBLED = 45;
localparam int unsigned GFT_STAT_MM_RX_DELIMITER = 46;
localparam int unsigned GFT_STAT_MM_RX_COUNT = 47;
localparam int unsigned GFT_STAT_MM_RX_LOST_END = 48;
localparam int unsigned GFT_STAT_MM_RX_BAD_MPACKET = 49;
localparam int unsigned GFT_STAT_CT_SENT = 56;
localparam int unsigned GFT_STAT_CT_STOMPED = 57;
localparam int unsigned GFT_STAT_CT_TRUNCATED = 58;
localparam int unsigned GFT_STAT_CT_STORED = 59;

// Gate control list entry window
localparam int unsigned GFT_GCL_SEL = 32'h0200;
localparam int unsigned GFT_GCL_SEL_MASK = 32'h0000001F;
localparam int unsigned GFT_GCL_INDEX = 32'h0204;
localparam int unsigned GFT_GCL_INDEX_MASK = 32'h000003FF;
localparam int unsigned GFT_GCL_GATES = 32'h0208;
localparam int unsigned GFT_GCL_GATES_MASK = 32'h0000FFFF;
localparam int unsigned GFT_GCL_INTERVAL = 32'h020C;
localparam int unsigned GFT_GCL_WRITE = 32'h0210;
localparam int unsigned GFT_GCL_READ = 32'h0214;
localparam int unsigned GFT_GCL_OP_SET = 0;
localparam int unsigned GFT_GCL_OP_SET_AND_HOLD = 1;
localparam int unsigned GFT_GCL_OP_SET_AND_RELEASE = 2;

// Gate engine e, e = N for the stream gate engine
localparam int unsigned GFT_GCL_LEN = 32'h00;
localparam int unsigned GFT_GCL_LEN_MASK = 32'h000007FF;
localparam int unsigned GFT_GCL_BASE_SEC_LO = 32'h04;
localparam int unsigned GFT_GCL_BASE_SEC_HI = 32'h08;
localparam int unsigned GFT_GCL_BASE_NS = 32'h0C;
localparam int unsigned GFT_GCL_CYCLE = 32'h10;
localparam int unsigned GFT_GCL_EXT = 32'h14;
localparam int unsigned GFT_GCL_COMMIT = 32'h18;
localparam int unsigned GFT_GCL_COMMIT_GO = 32'd1 << 0;
localparam int unsigned GFT_GCL_STATUS = 32'h1C;
localparam int unsigned GFT_GCL_STATUS_PENDING = 32'd1 << 0;
localparam int unsigned GFT_GCL_STATUS_SWAPPED = 32'd1 << 1;
localparam int unsigned GFT_GCL_STATUS_ACTIVE = 32'd1 << 2;
localparam int unsigned GFT_GCL_SWAP_SEC_LO = 32'h20;
localparam int unsigned GFT_GCL_SWAP_SEC_HI = 32'h24;
localparam int unsigned GFT_GCL_SWAP_NS = 32'h28;
localparam int unsigned GFT_GCL_GATE_STATE = 32'h2C;
localparam int unsigned GFT_GCL_GATE_STATE_MASK = 32'h0000FFFF;
localparam int unsigned GFT_GCL_GATE_STATE_HOLD = 32'd1 << 16;

// Port p, p = N for the CPU port
localparam int unsigned GFT_PORT_CTRL = 32'h000;
localparam int unsigned GFT_PORT_CTRL_ENABLE = 32'd1 << 0;
localparam int unsigned GFT_PORT_CTRL_SOFT_RESET = 32'd1 << 1;
localparam int unsigned GFT_PORT_CTRL_INGRESS_FILTER = 32'd1 << 2;
localparam int unsigned GFT_PORT_STATUS = 32'h004;
localparam int unsigned GFT_PORT_STATUS_IN_RESET = 32'd1 << 0;
localparam int unsigned GFT_PORT_STATUS_MERGE = 32'd1 << 1;
localparam int unsigned GFT_PORT_VLAN = 32'h008;
localparam int unsigned GFT_PORT_VLAN_PVID_SHIFT = 0;
localparam int unsigned GFT_PORT_VLAN_PVID_MASK = 32'h00000FFF;
localparam int unsigned GFT_PORT_VLAN_PCP_SHIFT = 12;
localparam int unsigned GFT_PORT_VLAN_PCP_MASK = 32'h00007000;
localparam int unsigned GFT_PORT_PCP_MAP = 32'h00C;
localparam int unsigned GFT_PORT_PCP_MAP_FIELD = 32'h7;
localparam int unsigned GFT_PORT_LATENCY = 32'h010;
localparam int unsigned GFT_PORT_LATENCY_RX_SHIFT = 0;
localparam int unsigned GFT_PORT_LATENCY_RX_MASK = 32'h0000FFFF;
localparam int unsigned GFT_PORT_LATENCY_TX_SHIFT = 16;
localparam int unsigned GFT_PORT_LATENCY_TX_MASK = 32'hFFFF0000;
localparam int unsigned GFT_PORT_PREEMPT = 32'h014;
localparam int unsigned GFT_PORT_PREEMPT_EXPRESS_SHIFT = 0;
localparam int unsigned GFT_PORT_PREEMPT_EXPRESS_MASK = 32'h000000FF;
localparam int unsigned GFT_PORT_PREEMPT_EN = 32'd1 << 8;
localparam int unsigned GFT_PORT_PREEMPT_FRAG_SHIFT = 9;
localparam int unsigned GFT_PORT_PREEMPT_FRAG_MASK = 32'h00000600;
localparam int unsigned GFT_PORT_CELL_LIMIT = 32'h018;
localparam int unsigned GFT_PORT_CELLS_USED = 32'h01C;
localparam int unsigned GFT_PORT_CELLS_MASK = 32'h000007FF;
localparam int unsigned GFT_PORT_MAX_SDU0 = 32'h0E0;
localparam int unsigned GFT_PORT_MAX_SDU_FIELD = 32'h000007FF;
localparam int unsigned GFT_PORT_MAX_SDU_ODD_SHIFT = 16;

// Timestamp FIFOs
localparam int unsigned GFT_TS_RX_POP = 32'h020;
localparam int unsigned GFT_TS_RX_SEC_LO = 32'h024;
localparam int unsigned GFT_TS_RX_SEC_HI = 32'h028;
localparam int unsigned GFT_TS_RX_NS = 32'h02C;
localparam int unsigned GFT_TS_TX_POP = 32'h030;
localparam int unsigned GFT_TS_TX_SEC_LO = 32'h034;
localparam int unsigned GFT_TS_TX_SEC_HI = 32'h038;
localparam int unsigned GFT_TS_TX_NS = 32'h03C;
localparam int unsigned GFT_TS_POP_VALID = 32'd1 << 31;
localparam int unsigned GFT_TS_POP_OVERFLOW = 32'd1 << 30;
localparam int unsigned GFT_TS_POP_MSG_SHIFT = 16;
localparam int unsigned GFT_TS_POP_MSG_MASK = 32'h000F0000;
localparam int unsigned GFT_TS_POP_SEQ_SHIFT = 0;
localparam int unsigned GFT_TS_POP_SEQ_MASK = 32'h0000FFFF;

// Credit-based shaper, per class
localparam int unsigned GFT_CBS_SLOPE_MAX = 65536;
localparam int unsigned GFT_CBS_HI_CREDIT_MASK = 32'h0000FFFF;

// Counters, low word first
localparam int unsigned GFT_CNT_RX_FRAMES = 0;
localparam int unsigned GFT_CNT_RX_OCTETS = 1;
localparam int unsigned GFT_CNT_TX_FRAMES = 2;
localparam int unsigned GFT_CNT_TX_OCTETS = 3;
localparam int unsigned GFT_CNT_RX_FCS = 9;
localparam int unsigned GFT_CNT_RX_RUNT = 10;
localparam int unsigned GFT_CNT_RX_OVERSIZE = 11;
localparam int unsigned GFT_CNT_RX_CODE = 12;
localparam int unsigned GFT_CNT_RX_FRAGMENT = 13;
localparam int unsigned GFT_CNT_RX_ABORT = 14;

// Drop reasons, as counted
localparam int unsigned GFT_DROP_RX_ERROR = 1;
localparam int unsigned GFT_DROP_VLAN = 2;
localparam int unsigned GFT_DROP_NO_DEST = 3;
localparam int unsigned GFT_DROP_STREAM_GATE = 4;
localparam int unsigned GFT_DROP_MAX_SDU = 5;
localparam int unsigned GFT_DROP_METER = 6;
localparam int unsigned GFT_DROP_FRER_DUPLICATE = 7;
localparam int unsigned GFT_DROP_FRER_ROGUE = 8;
localparam int unsigned GFT_DROP_PORT_CELLS = 9;
localparam int unsigned GFT_DROP_CLASS_CELLS = 10;
localparam int unsigned GFT_DROP_QUEUE_FULL = 11;
localparam int unsigned GFT_DROP_RESIDENCE = 12;
localparam int unsigned GFT_DROP_TRUNCATED = 13;
localparam int unsigned GFT_DROP_SOFT_RESET = 14;
localparam int unsigned GFT_DROP_SHORT = 15;

// CPU port metadata
localparam int unsigned GFT_INJ_DIRECTED = 32'd1 << 31;
localparam int unsigned GFT_INJ_TS_REQ = 32'd1 << 24;
localparam int unsigned GFT_INJ_TC_SHIFT = 20;
localparam int unsigned GFT_INJ_TC_MASK = 32'h00700000;
localparam int unsigned GFT_INJ_DEST_MASK = 32'h0001FFFF;
localparam int unsigned GFT_EXT_LEN_MASK = 32'h000007FF;
localparam int unsigned GFT_EXT_PORT_SHIFT = 16;
localparam int unsigned GFT_EXT_PORT_MASK = 32'h001F0000;
localparam int unsigned GFT_EXT_TRAP_SHIFT = 24;
localparam int unsigned GFT_EXT_TRAP_MASK = 32'h03000000;
localparam int unsigned GFT_TRAP_NONE = 0;
localparam int unsigned GFT_TRAP_LINK_LOCAL = 1;
localparam int unsigned GFT_TRAP_PTP = 2;
localparam int unsigned GFT_TRAP_LEARN_MISS = 3;

// Indexed addresses
function automatic int unsigned GFT_TBL_DATA(int unsigned i); return 32'h110 + 4 * i; endfunction
function automatic int unsigned GFT_GATE_BASE(int unsigned e); return 32'h400 + 32'h40 * e; endfunction
function automatic int unsigned GFT_PORT_BASE(int unsigned p); return 32'h1000 + 32'h200 * p; endfunction
function automatic int unsigned GFT_COUNTER_LO(int unsigned k); return 32'h100 + 8 * k; endfunction
function automatic int unsigned GFT_COUNTER_HI(int unsigned k); return 32'h104 + 8 * k; endfunction
function automatic int unsigned GFT_CBS_SLOPE(int unsigned c); return 32'h040 + 4 * c; endfunction
function automatic int unsigned GFT_CBS_HI_CREDIT(int unsigned c); return 32'h060 + 4 * c; endfunction
function automatic int unsigned GFT_CNT_DROP(int unsigned r); return 16 + r; endfunction
function automatic int unsigned GFT_STAT_BASE(int unsigned p); return 32'h8000 + 32'h200 * p; endfunction
function automatic int unsigned GFT_STAT_LO(int unsigned k); return 8 * k; endfunction
function automatic int unsigned GFT_STAT_HI(int unsigned k); return 8 * k + 4; endfunction
function automatic int unsigned GFT_STAT_RX_BAND(int unsigned b); return 8 + b; endfunction
function automatic int unsigned GFT_STAT_TX_BAND(int unsigned b); return 24 + b; endfunction
function automatic int unsigned GFT_STAT_TX_CLASS(int unsigned c); return 32 + c; endfunction
function automatic int unsigned GFT_FRER_COUNTER(int unsigned s, int unsigned c); return 32'h8000 + 8 * s + c; endfunction
function automatic int unsigned GFT_STREAM_RULE(int unsigned r); return 32'h8000 + r; endfunction
function automatic int unsigned GFT_TBL_CMD_VALUE(int unsigned table_sel, int unsigned op, int unsigned index);
  return ((index & 32'hffff) << 16) | ((table_sel & 7) << 4) | (op & 7);
endfunction

`endif
