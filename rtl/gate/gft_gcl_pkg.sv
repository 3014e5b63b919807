// Gate control list internals

package gft_gcl_pkg;
  import gft_pkg::*;

  localparam int unsigned GclLenW = GclIdxW + 1;

  // Low 32 bits of a linear time. Two such times are compared by their
  // signed difference, which holds while they lie within 2^31 ns.
  typedef logic [31:0] gft_gcl_ns_t;

  // Read tag; two bits because a cursor can restart twice while a read is out
  typedef logic [1:0] gft_gcl_epoch_t;

  // One list: the bank that holds it, its length and its cycle time
  typedef struct packed {
    logic               bank;
    logic [GclLenW-1:0] len;
    logic [31:0]        cycle_ns;
  } gft_gcl_list_t;

  // The pending swap, held once for every cursor. An old cycle that would
  // start after hold_from, the change time less the extension, is held off.
  typedef struct packed {
    gft_gcl_ns_t   change;
    gft_gcl_ns_t   change_end;
    gft_gcl_ns_t   hold_from;
    gft_gcl_list_t list;
  } gft_gcl_pend_t;

  // Entry 0 of the pending list, fetched ahead of the swap
  typedef struct packed {
    logic                ready;
    logic [MaxGates-1:0] gates;
    gft_gate_op_e        op;
    gft_gcl_ns_t         end_ns;
    logic                wrap;
  } gft_gcl_first_t;

  // One list entry as read from the RAM
  typedef struct packed {
    gft_gate_op_e        op;
    logic [MaxGates-1:0] gates;
    logic [31:0]         interval_ns;
  } gft_gcl_row_t;

  // Position of a tracker: the entry in force and the two after it. The
  // second one starts where the first ends, so it keeps only its row, and
  // the running cycle starts one cycle time before cycle_end.
  typedef struct packed {
    logic                active;
    gft_gcl_list_t       list;
    logic                pending;
    gft_gcl_ns_t         cycle_end;
    logic                cur_valid;
    logic [MaxGates-1:0] cur_gates;
    logic                hold;
    logic [GclIdxW-1:0]  nxt_idx;
    gft_gcl_ns_t         nxt_start;
    logic                nxt_wrap;
    logic                nxt_ready;
    logic [MaxGates-1:0] nxt_gates;
    gft_gate_op_e        nxt_op;
    gft_gcl_ns_t         nxt_end;
    logic                nxt_trunc;
    logic                aft_ready;
    logic [MaxGates-1:0] aft_gates;
    gft_gate_op_e        aft_op;
    gft_gcl_ns_t         aft_end;
    logic                aft_trunc;
  } gft_gcl_track_t;

  // Start position of a scanner
  typedef struct packed {
    logic               valid;
    gft_gcl_list_t      list;
    logic               pending;
    logic [GclIdxW-1:0] idx;
    gft_gcl_ns_t        start;
    gft_gcl_ns_t        cycle_end;
  } gft_gcl_pos_t;

  function automatic logic gcl_hold_after(gft_gate_op_e op, logic hold);
    case (op)
      GateSetHold: return 1'b1;
      GateSetRelease: return 1'b0;
      default: return hold;
    endcase
  endfunction

  // Compare two times by their low 32 bits, modulo 2^32
  function automatic logic gcl_before32(logic [31:0] a, logic [31:0] b);
    return signed'(a - b) < 0;
  endfunction

  function automatic logic gcl_reached32(logic [31:0] a, logic [31:0] b);
    return signed'(a - b) >= 0;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the top bits of the low half are read
  // Flag a time c less than 2^30 ns after the time n, or already passed
  // The high half is subtracted for both borrows of the low half at once,
  // so that no carry runs over more than 32 bits.
  function automatic logic gcl_near64(logic [63:0] c, logic [63:0] n);
    logic [32:0] low;
    logic [31:0] high_none;
    logic [31:0] high_borrow;
    logic [31:0] high;
    low = {1'b0, c[31:0]} - {1'b0, n[31:0]};
    high_none = c[63:32] - n[63:32];
    high_borrow = c[63:32] + ~n[63:32];
    high = low[32] ? high_borrow : high_none;
    return high[31] || ((high == '0) && (low[31:30] == 2'b00));
  endfunction

  // Subtract two 64-bit times with the high half worked out for both
  // borrows of the low half
  function automatic logic [63:0] gcl_sub64(logic [63:0] a, logic [63:0] b);
    logic [32:0] low;
    logic [31:0] high_none;
    logic [31:0] high_borrow;
    low = {1'b0, a[31:0]} - {1'b0, b[31:0]};
    high_none = a[63:32] - b[63:32];
    high_borrow = a[63:32] + ~b[63:32];
    return {low[32] ? high_borrow : high_none, low[31:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Compare a with the sum b + c in one three-input adder
  function automatic logic gcl_before_sum32(logic [31:0] a, logic [31:0] b, logic [31:0] c);
    return signed'(a - b - c) < 0;
  endfunction

endpackage
