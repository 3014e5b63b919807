// Per-stream filter

module gft_psfp
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type psfp_req_t = gft_psfp_req_t,
    parameter type psfp_rsp_t = gft_psfp_rsp_t,
    parameter type tbl_req_t = gft_tbl_req_t,
    parameter type tbl_rsp_t = gft_tbl_rsp_t,
    parameter type charge_t = gft_meter_charge_t,
    localparam int unsigned NumCtx = gft_num_ctx(CFG)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     req_valid,
    // The class is not used by the filter
    /* verilator lint_off UNUSEDSIGNAL */
    input  psfp_req_t                req,
    /* verilator lint_on UNUSEDSIGNAL */
    output psfp_rsp_t                rsp,
    input  logic      [MaxGates-1:0] sg_open,
    input  logic      [  NumCtx-1:0] charge_valid,
    output logic      [  NumCtx-1:0] charge_ready,
    input  charge_t   [  NumCtx-1:0] charge,
    input  logic                     tbl_req_valid,
    output logic                     tbl_req_ready,
    input  tbl_req_t                 tbl_req,
    output logic                     tbl_rsp_valid,
    output tbl_rsp_t                 tbl_rsp
);

  localparam int unsigned Rows = CFG.num_streams;
  localparam int unsigned RowAddrW = $clog2(Rows);

  // Filter row, in the bit order of the table command
  typedef struct packed {
    logic        meter_used;
    logic [23:0] ebs;
    logic [23:0] eir;
    logic [23:0] cbs;
    logic [31:0] cir;
    logic        valid;
    logic        gate_used;
    logic [3:0]  gate;
    logic [10:0] max_sdu;
  } row_t;

  localparam int unsigned RowW = $bits(row_t);

  // Pad a macro RAM to the tile depth, because the wrapper cannot tile a shallower one
  localparam int unsigned RamDepth = (Rows * RowW <= 4096) ? Rows :
                                     (Rows <= 64) ? 64 :
                                     (Rows <= 256) ? 256 :
                                     (Rows <= 512) ? 512 :
                                     (Rows <= 1024) ? 1024 : Rows;
  localparam int unsigned RamAddrW = $clog2(RamDepth);

  logic ram_req;
  logic ram_we;
  logic [RowAddrW-1:0] ram_addr;
  row_t ram_wdata;
  row_t ram_rdata;

  gft_ram_1p #(
      .Depth(RamDepth),
      .Width(RowW)
  ) u_ram (
      .clk  (clk),
      .req  (ram_req),
      .we   (ram_we),
      .addr (RamAddrW'(ram_addr)),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Clear every row after reset
  logic [RowAddrW:0] init_count;
  logic rows_clear;
  logic meters_clear;
  logic init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count <= '0;
    end else if (!rows_clear) begin
      init_count <= init_count + 1'b1;
    end
  end

  assign rows_clear = init_count[RowAddrW];
  assign init_done  = rows_clear && meters_clear;

  // Commands take the cycles without a request
  tbl_req_t cmd;
  logic cmd_access;
  logic req_row_ok;

  assign req_row_ok = req.stream_valid && (32'(req.stream) < Rows);

  always_comb begin
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = RowAddrW'(req.stream);
    ram_wdata = row_t'(cmd.data[RowW-1:0]);
    if (!rows_clear) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr = init_count[RowAddrW-1:0];
      ram_wdata = '0;
    end else if (req_valid) begin
      ram_req = req_row_ok;
    end else if (cmd_access) begin
      ram_req  = 1'b1;
      ram_we   = (cmd.op == TblWrite);
      ram_addr = RowAddrW'(cmd.index);
    end
  end

  // Capture read data straight into a flop
  logic read_q;
  row_t rd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= ram_req && !ram_we;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      rd_q <= ram_rdata;
    end
  end

  // Meters, written with every row
  logic meter_used;
  logic meter_green;
  logic meter_yellow;
  // Only the meter fields of a written row go to the meters
  /* verilator lint_off UNUSEDSIGNAL */
  row_t cmd_row;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cmd_row = row_t'(cmd.data[RowW-1:0]);

  gft_psfp_meter #(
      .CFG     (CFG),
      .charge_t(charge_t)
  ) u_meter (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (meters_clear),
      .color_valid (init_done && req_valid && req_row_ok),
      .color_stream(RowAddrW'(req.stream)),
      .color_used  (meter_used),
      .color_green (meter_green),
      .color_yellow(meter_yellow),
      .cfg_valid   (cmd_access && (cmd.op == TblWrite)),
      .cfg_stream  (RowAddrW'(cmd.index)),
      .cfg_used    (cmd_row.valid && cmd_row.meter_used),
      .cfg_cir     (cmd_row.cir),
      .cfg_cbs     (cmd_row.cbs),
      .cfg_eir     (cmd_row.eir),
      .cfg_ebs     (cmd_row.ebs),
      .charge_valid(charge_valid),
      .charge_ready(charge_ready),
      .charge      (charge)
  );

  // Request stages: gate states are taken in the request cycle
  typedef struct packed {
    logic        valid;
    logic        gate_used;
    logic [3:0]  gate;
    logic [10:0] max_sdu;
  } filter_t;

  logic [PsfpLatency-1:0] row_ok_q;
  logic [MaxGates-1:0] gates_q[PsfpLatency];
  filter_t row_q[2:PsfpLatency-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_ok_q <= '0;
      for (int stage = 0; stage < PsfpLatency; stage++) gates_q[stage] <= '0;
    end else begin
      row_ok_q   <= {row_ok_q[PsfpLatency-2:0], init_done && req_valid && req_row_ok};
      gates_q[0] <= sg_open;
      for (int stage = 1; stage < PsfpLatency; stage++) gates_q[stage] <= gates_q[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    row_q[2] <= '{valid: rd_q.valid, gate_used: rd_q.gate_used, gate: rd_q.gate,
                  max_sdu: rd_q.max_sdu};
    for (int stage = 3; stage < PsfpLatency; stage++) row_q[stage] <= row_q[stage-1];
  end

  // Answer: gate first, then the meter
  logic row_active;
  filter_t row_last;

  assign row_last = row_q[PsfpLatency-1];
  assign row_active = row_ok_q[PsfpLatency-1] && row_last.valid;

  always_comb begin
    rsp = '0;
    rsp.reason = DropNone;
    if (row_active) begin
      rsp.max_sdu = row_last.max_sdu;
      if (row_last.gate_used && !gates_q[PsfpLatency-1][row_last.gate]) begin
        rsp.drop   = 1'b1;
        rsp.reason = DropStreamGate;
      end else if (meter_used && !meter_green && !meter_yellow) begin
        rsp.drop   = 1'b1;
        rsp.reason = DropMeter;
      end else if (meter_used) begin
        rsp.metered = 1'b1;
        rsp.yellow  = !meter_green;
      end
    end
  end

  // Command sequence
  gft_tbl_port #(
      .Rows     (Rows),
      .RowW     (RowW),
      .tbl_req_t(tbl_req_t),
      .tbl_rsp_t(tbl_rsp_t)
  ) u_tbl_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .busy         (req_valid),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req_ready(tbl_req_ready),
      .tbl_req      (tbl_req),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp      (tbl_rsp),
      .cmd          (cmd),
      .cmd_access   (cmd_access),
      .rd_row       (rd_q)
  );

`ifndef SYNTHESIS
  no_request_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> init_done)
  else $error("gft_psfp: request before the table is cleared");
`endif

endmodule
