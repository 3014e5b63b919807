// Cut-through FRER commits

module gft_ct_frer
  import gft_pkg::*;
  import gft_frer_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type ct_frer_t = gft_ct_frer_t,
    localparam int unsigned NumPorts = CFG.num_ports
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [  NumPorts-1:0] good_valid,
    input  ct_frer_t              good       [NumPorts],
    output logic                  ct_frer_valid,
    input  logic                  ct_frer_ready,
    output ct_frer_t              ct_frer,
    // Commits waiting here per context, the queue's and this cycle's report
    output logic                  waiting_valid[NumPorts][FrerCutQueued],
    output ct_frer_t              waiting      [NumPorts][FrerCutQueued]
);

  localparam int unsigned Depth = 2;
  localparam int unsigned CtxIdxW = (NumPorts > 1) ? $clog2(NumPorts) : 1;

  typedef struct packed {
    logic               valid;
    logic               slot;
    logic [SeqW-1:0]    seq;
    logic [StreamW-1:0] stream;
  } entry_t;

  // Two commits per express context, oldest first
  entry_t entries[NumPorts][Depth];

  // Reports of this cycle per context; copies of one frame carry one number
  logic [NumPorts-1:0] report;
  logic report_slot[NumPorts];
  logic [SeqW-1:0] report_seq[NumPorts];
  logic [StreamW-1:0] report_stream[NumPorts];
  logic [NumPorts-1:0] merged;
  logic [NumPorts-1:0] overflow;

  logic [NumPorts-1:0] ready_ctx;
  logic [CtxIdxW-1:0] pick;
  logic pick_valid;
  logic [CtxIdxW-1:0] next_first;
  logic take;
  entry_t picked;

  // Gather the reports by context
  always_comb begin
    report = '0;
    for (int c = 0; c < NumPorts; c++) begin
      report_slot[c] = 1'b0;
      report_seq[c] = '0;
      report_stream[c] = '0;
    end
    for (int q = 0; q < NumPorts; q++) begin
      if (good_valid[q] && (32'(good[q].ctx) < NumPorts)) begin
        report[CtxIdxW'(good[q].ctx)] = 1'b1;
        report_slot[CtxIdxW'(good[q].ctx)] = good[q].slot;
        report_seq[CtxIdxW'(good[q].ctx)] = good[q].seq;
        report_stream[CtxIdxW'(good[q].ctx)] = good[q].stream;
      end
    end
  end

  // Merge a report with a waiting commit of the same frame
  always_comb begin
    for (int c = 0; c < NumPorts; c++) begin
      merged[c] = 1'b0;
      for (int e = 0; e < Depth; e++) begin
        if (entries[c][e].valid && (entries[c][e].slot == report_slot[c]) &&
            (entries[c][e].seq == report_seq[c]) &&
            (entries[c][e].stream == report_stream[c])) begin
          merged[c] = 1'b1;
        end
      end
      overflow[c] = report[c] && !merged[c] && entries[c][Depth-1].valid &&
          !(take && pick_valid && (32'(pick) == c));
    end
  end

  // Send the oldest commit of the first context from the round-robin pointer
  always_comb begin
    logic found_later;
    for (int c = 0; c < NumPorts; c++) begin
      ready_ctx[c] = entries[c][0].valid;
    end
    pick = '0;
    found_later = 1'b0;
    for (int c = NumPorts - 1; c >= 0; c--) begin
      if (ready_ctx[c] && (c >= 32'(next_first))) begin
        pick = CtxIdxW'(c);
        found_later = 1'b1;
      end
    end
    if (!found_later) begin
      for (int c = NumPorts - 1; c >= 0; c--) begin
        if (ready_ctx[c]) pick = CtxIdxW'(c);
      end
    end
    pick_valid = (ready_ctx != '0);
  end

  // Read the picked head as an OR of one-hot selects
  always_comb begin
    picked = '0;
    for (int c = 0; c < NumPorts; c++) begin
      picked = picked | (entries[c][0] & {$bits(entry_t){32'(pick) == c}});
    end
  end

  assign take = !ct_frer_valid || ct_frer_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_frer_valid <= 1'b0;
      ct_frer <= '0;
      next_first <= '0;
      for (int c = 0; c < NumPorts; c++) begin
        for (int e = 0; e < Depth; e++) begin
          entries[c][e] <= '0;
        end
      end
    end else begin
      if (take) begin
        ct_frer_valid <= pick_valid;
        if (pick_valid) begin
          ct_frer.ctx <= CtxW'(pick);
          ct_frer.slot <= picked.slot;
          ct_frer.seq <= picked.seq;
          ct_frer.stream <= picked.stream;
          next_first <= (32'(pick) == NumPorts - 1) ? '0 : pick + 1'b1;
        end
      end

      for (int c = 0; c < NumPorts; c++) begin
        entry_t queue[Depth];
        entry_t arrival;
        logic placed;
        for (int e = 0; e < Depth; e++) begin
          queue[e] = entries[c][e];
        end

        // Pop the head that leaves
        if (take && pick_valid && (32'(pick) == c)) begin
          for (int e = 0; e < Depth - 1; e++) begin
            queue[e] = queue[e+1];
          end
          queue[Depth-1] = '0;
        end

        // Push a new frame behind the waiting ones, never over one
        arrival.valid = 1'b1;
        arrival.slot = report_slot[c];
        arrival.seq = report_seq[c];
        arrival.stream = report_stream[c];
        placed = 1'b0;
        if (report[c] && !merged[c]) begin
          for (int e = 0; e < Depth; e++) begin
            if (!placed && !queue[e].valid) begin
              queue[e] = arrival;
              placed = 1'b1;
            end
          end
        end

        for (int e = 0; e < Depth; e++) begin
          entries[c][e] <= queue[e];
        end
      end
    end
  end

  // Tell FRER which frames still have a commit to come here
  always_comb begin
    for (int c = 0; c < NumPorts; c++) begin
      for (int e = 0; e < FrerCutQueued; e++) begin
        waiting_valid[c][e] = 1'b0;
        waiting[c][e] = '0;
        waiting[c][e].ctx = CtxW'(c);
      end
      for (int e = 0; e < Depth; e++) begin
        waiting_valid[c][e] = entries[c][e].valid;
        waiting[c][e].slot = entries[c][e].slot;
        waiting[c][e].seq = entries[c][e].seq;
        waiting[c][e].stream = entries[c][e].stream;
      end
      waiting_valid[c][Depth] = report[c];
      waiting[c][Depth].slot = report_slot[c];
      waiting[c][Depth].seq = report_seq[c];
      waiting[c][Depth].stream = report_stream[c];
    end
  end

`ifndef SYNTHESIS
  if (FrerCutQueued != Depth + 1) begin : g_queued
    $error("gft_ct_frer: FRER expects %0d waiting commits a context, the queue gives %0d",
           FrerCutQueued, Depth + 1);
  end

  held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      ct_frer_valid && !ct_frer_ready |=> ct_frer_valid && $stable(ct_frer));

  for (genvar c = 0; c < NumPorts; c++) begin : g_contexts
    // A report never replaces a waiting commit, and two always have room
    one_number_waits :
    assert property (@(posedge clk) disable iff (!rst_n) !overflow[c])
    else $error("gft_ct_frer: context %0d reports a third frame while two commits wait", c);

    // Commits of one context stay in frame order behind their head
    head_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        entries[c][1].valid |-> entries[c][0].valid);
  end

  // Two commits of one context waiting at once
  second_commit :
  cover property (@(posedge clk) disable iff (!rst_n) entries[0][1].valid);
`endif

endmodule
