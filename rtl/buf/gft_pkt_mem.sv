// Packet memory on the access wheel

module gft_pkt_mem
  import gft_pkg::*;
#(
    parameter  gft_cfg_t    CFG      = GftCfgBuild,
    localparam int unsigned NumCtx   = gft_num_ctx(CFG),
    localparam int unsigned NumEgr   = CFG.num_ports + 1,
    localparam int unsigned BeatBits = gft_beat_bits(CFG),
    localparam int unsigned Bpc      = gft_beats_per_cell(CFG),
    localparam int unsigned BeatW    = (Bpc > 1) ? $clog2(Bpc) : 1
) (
    input logic clk,
    input logic rst_n,

    // Writes per ingress context
    input  logic [NumCtx-1:0]               wr_valid,
    input  logic [NumCtx-1:0][   CellW-1:0] wr_cell,
    input  logic [NumCtx-1:0][   BeatW-1:0] wr_beat,
    input  logic [NumCtx-1:0][BeatBits-1:0] wr_data,
    output logic [NumCtx-1:0]               wr_ack,

    // Reads per egress context
    input  logic [  NumEgr-1:0]            rd_valid,
    input  logic [  NumEgr-1:0][CellW-1:0] rd_cell,
    input  logic [  NumEgr-1:0][BeatW-1:0] rd_beat,
    output logic [  NumEgr-1:0]            rd_ack,
    output logic [BeatBits-1:0]            rd_data,
    output logic [  NumEgr-1:0]            rd_data_valid
);

  localparam int unsigned NumPorts = CFG.num_ports;
  localparam int unsigned Slots = gft_wheel_slots(CFG);
  localparam int unsigned Half = Slots / 2;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned HalfW = (Half > 1) ? $clog2(Half) : 1;
  localparam int unsigned Rows = gft_num_cells(CFG) * Bpc / 2;
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned CpuCtx = gft_cpu_ctx(CFG);
  localparam int unsigned CpuEgr = NumPorts;
  localparam int unsigned CtxIdxW = $clog2(NumCtx);
  localparam int unsigned EgrIdxW = $clog2(NumEgr);

  function automatic logic [RowW-1:0] row_of(logic [CellW-1:0] cell_idx,
                                             logic [BeatW-1:0] beat_idx);
    if (Bpc > 2) begin
      return RowW'({cell_idx, beat_idx} >> 1);
    end
    return RowW'(cell_idx);
  endfunction

  // Wheel position
  logic [SlotW-1:0] slot;
  logic phase;
  logic [HalfW-1:0] owner;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot <= '0;
    end else begin
      slot <= (32'(slot) == Slots - 1) ? '0 : slot + 1'b1;
    end
  end

  // Bank 0 writes in the first half of the wheel, bank 1 in the second
  assign phase = slot[SlotW-1];
  assign owner = HalfW'(slot[SlotW-2:0]);

  // Pick the writer: express, then preemptable, then the CPU
  logic wr_any;
  logic [CtxIdxW-1:0] wr_ctx;

  always_comb begin
    wr_any = 1'b0;
    wr_ctx = CtxIdxW'(CpuCtx);
    wr_ack = '0;
    if (32'(owner) < NumPorts) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (32'(owner) == p) begin
          if (wr_valid[p] && (wr_beat[p][0] == phase)) begin
            wr_any = 1'b1;
            wr_ctx = CtxIdxW'(p);
          end else if (gft_ctx_exists(
                  CFG, NumPorts + p
              ) && wr_valid[NumPorts+p] && (wr_beat[NumPorts+p][0] == phase)) begin
            wr_any = 1'b1;
            wr_ctx = CtxIdxW'(NumPorts + p);
          end
        end
      end
      if (!wr_any && wr_valid[CpuCtx] && (wr_beat[CpuCtx][0] == phase)) begin
        wr_any = 1'b1;
        wr_ctx = CtxIdxW'(CpuCtx);
      end
    end
    if (wr_any) wr_ack[wr_ctx] = 1'b1;
  end

  // Pick the reader: the owner, then the CPU
  logic rd_any;
  logic [EgrIdxW-1:0] rd_egr;

  always_comb begin
    rd_any = 1'b0;
    rd_egr = EgrIdxW'(CpuEgr);
    rd_ack = '0;
    if (32'(owner) < NumPorts) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if ((32'(owner) == p) && rd_valid[p] && (rd_beat[p][0] != phase)) begin
          rd_any = 1'b1;
          rd_egr = EgrIdxW'(p);
        end
      end
      if (!rd_any && rd_valid[CpuEgr] && (rd_beat[CpuEgr][0] != phase)) begin
        rd_any = 1'b1;
        rd_egr = EgrIdxW'(CpuEgr);
      end
    end
    if (rd_any) rd_ack[rd_egr] = 1'b1;
  end

  // Bank ports
  logic [1:0] bank_req;
  logic [1:0] bank_we;
  logic [1:0][RowW-1:0] bank_addr;
  logic [1:0][BeatBits-1:0] bank_rdata;
  logic [RowW-1:0] wr_row;
  logic [RowW-1:0] rd_row;

  // Select the writing context by a loop, because the count of contexts is not a power of two
  logic [CellW-1:0] wr_cell_win;
  logic [BeatW-1:0] wr_beat_win;
  logic [BeatBits-1:0] wr_data_win;

  always_comb begin
    wr_cell_win = '0;
    wr_beat_win = '0;
    wr_data_win = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (32'(wr_ctx) == c) begin
        wr_cell_win = wr_cell[c];
        wr_beat_win = wr_beat[c];
        wr_data_win = wr_data[c];
      end
    end
  end

  assign wr_row = row_of(wr_cell_win, wr_beat_win);

  // Select the reading port the same way
  logic [CellW-1:0] rd_cell_win;
  logic [BeatW-1:0] rd_beat_win;

  always_comb begin
    rd_cell_win = '0;
    rd_beat_win = '0;
    for (int unsigned e = 0; e < NumEgr; e++) begin
      if (32'(rd_egr) == e) begin
        rd_cell_win = rd_cell[e];
        rd_beat_win = rd_beat[e];
      end
    end
  end

  assign rd_row = row_of(rd_cell_win, rd_beat_win);

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      if (phase == b[0]) begin
        bank_req[b]  = wr_any;
        bank_we[b]   = 1'b1;
        bank_addr[b] = wr_row;
      end else begin
        bank_req[b]  = rd_any;
        bank_we[b]   = 1'b0;
        bank_addr[b] = rd_row;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    gft_ram_1p #(
        .Depth(Rows),
        .Width(BeatBits)
    ) u_bank (
        .clk  (clk),
        .req  (bank_req[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(wr_data_win),
        .rdata(bank_rdata[b])
    );
  end

  // Read pipeline: macro output registered, then handed out
  logic read_q;
  logic read_bank_q;
  logic [EgrIdxW-1:0] read_egr_q;
  logic data_q;
  logic [EgrIdxW-1:0] data_egr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q      <= 1'b0;
      read_bank_q <= 1'b0;
      read_egr_q  <= '0;
      data_q      <= 1'b0;
      data_egr_q  <= '0;
    end else begin
      read_q      <= rd_any;
      read_bank_q <= ~phase;
      read_egr_q  <= rd_egr;
      data_q      <= read_q;
      data_egr_q  <= read_egr_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      rd_data <= bank_rdata[read_bank_q];
    end
  end

  always_comb begin
    rd_data_valid = '0;
    if (data_q) rd_data_valid[data_egr_q] = 1'b1;
  end

`ifndef SYNTHESIS
  one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_ack));

  one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_ack));

  ack_is_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((wr_ack & ~wr_valid) == '0) && ((rd_ack & ~rd_valid) == '0));

  write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_valid[CpuCtx] && !wr_ack[CpuCtx]) |=> wr_valid[CpuCtx] && $stable(
      wr_cell[CpuCtx]
  ) && $stable(
      wr_beat[CpuCtx]
  ));

  read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_valid[CpuEgr] && !rd_ack[CpuEgr]) |=> rd_valid[CpuEgr] && $stable(
      rd_cell[CpuEgr]
  ) && $stable(
      rd_beat[CpuEgr]
  ));
`endif

endmodule
