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

  // Times far apart are compared by their seconds modulo 2^48, read as a
  // signed difference, so that a time up to 2^47 - 1 s ahead, also across the
  // wrap of the seconds, counts as ahead and any other as passed
  localparam logic signed [30:0] NsPerSecondS = 31'sd1_000_000_000;
  // 2^30 ns less one and two seconds
  localparam logic signed [30:0] NearOneS = 31'sd73_741_824;
  localparam logic signed [30:0] NearTwoS = -31'sd926_258_176;

  // Flag a time c at or before the time n
  function automatic logic gcl_ptp_reached(gft_ptp_time_t c, gft_ptp_time_t n);
    logic [47:0] sec_diff;
    logic signed [30:0] ns_diff;
    sec_diff = c.sec - n.sec;
    ns_diff = signed'({1'b0, c.ns}) - signed'({1'b0, n.ns});
    return sec_diff[47] || ((sec_diff == '0) && (ns_diff <= 0));
  endfunction

  // Flag a time c before the time n
  function automatic logic gcl_ptp_before(gft_ptp_time_t c, gft_ptp_time_t n);
    logic [47:0] sec_diff;
    logic signed [30:0] ns_diff;
    sec_diff = c.sec - n.sec;
    ns_diff = signed'({1'b0, c.ns}) - signed'({1'b0, n.ns});
    return sec_diff[47] || ((sec_diff == '0) && (ns_diff < 0));
  endfunction

  // Flag a time c less than 2^30 ns after the time n, or already passed
  function automatic logic gcl_ptp_near(gft_ptp_time_t c, gft_ptp_time_t n);
    logic [47:0] sec_diff;
    logic signed [30:0] ns_diff;
    sec_diff = c.sec - n.sec;
    ns_diff = signed'({1'b0, c.ns}) - signed'({1'b0, n.ns});
    return sec_diff[47] || (sec_diff == 48'd0) || ((sec_diff == 48'd1) && (ns_diff < NearOneS)) ||
        ((sec_diff == 48'd2) && (ns_diff < NearTwoS));
  endfunction

  // Subtract a signed move of seconds and ns from a time, modulo 2^48 s
  function automatic gft_ptp_time_t gcl_ptp_back(gft_ptp_time_t c, logic [47:0] sec,
                                                 logic [30:0] ns);
    logic signed [31:0] ns_left;
    gft_ptp_time_t result;
    ns_left = signed'({2'b00, c.ns}) - 32'(signed'(ns));
    result.sec = c.sec - sec;
    if (ns_left < 0) begin
      result.ns  = 30'(ns_left + 32'(NsPerSecondS));
      result.sec = result.sec - 48'd1;
    end else if (ns_left >= 32'(NsPerSecondS)) begin
      result.ns  = 30'(ns_left - 32'(NsPerSecondS));
      result.sec = result.sec + 48'd1;
    end else begin
      result.ns = 30'(ns_left);
    end
    return result;
  endfunction

  // Compare a with the sum b + c in one three-input adder
  function automatic logic gcl_before_sum32(logic [31:0] a, logic [31:0] b, logic [31:0] c);
    return signed'(a - b - c) < 0;
  endfunction

endpackage
