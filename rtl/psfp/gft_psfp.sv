// Per-stream filter

module gft_psfp
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type psfp_req_t = gft_psfp_req_t,
    parameter type psfp_rsp_t = gft_psfp_rsp_t,
    parameter type tbl_req_t = gft_tbl_req_t,
    parameter type tbl_rsp_t = gft_tbl_rsp_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     req_valid,
    // The class is reserved for the meters
    /* verilator lint_off UNUSEDSIGNAL */
    input  psfp_req_t                req,
    /* verilator lint_on UNUSEDSIGNAL */
    output psfp_rsp_t                rsp,
    input  logic      [MaxGates-1:0] sg_open,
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

  typedef enum logic [1:0] {
    CmdIdle,
    CmdAccess,
    CmdWait,
    CmdReply
  } cmd_state_e;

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
  logic init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count <= '0;
    end else if (!init_done) begin
      init_count <= init_count + 1'b1;
    end
  end

  assign init_done = init_count[RowAddrW];

  // Commands take the cycles without a request
  cmd_state_e cmd_state;
  tbl_req_t cmd;
  logic cmd_valid_op;
  logic cmd_access;
  logic req_row_ok;

  assign tbl_req_ready = init_done && (cmd_state == CmdIdle);
  assign cmd_valid_op = ((cmd.op == TblRead) || (cmd.op == TblWrite)) && (32'(cmd.index) < Rows);
  assign cmd_access = (cmd_state == CmdAccess) && cmd_valid_op && !req_valid;
  assign req_row_ok = req.stream_valid && (32'(req.stream) < Rows);

  always_comb begin
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = RowAddrW'(req.stream);
    ram_wdata = row_t'(cmd.data[RowW-1:0]);
    if (!init_done) begin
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

  // Request stages: gate states are taken in the request cycle
  logic [1:0] row_ok_q;
  logic [MaxGates-1:0] gates_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_ok_q   <= '0;
      gates_q[0] <= '0;
      gates_q[1] <= '0;
    end else begin
      row_ok_q   <= {row_ok_q[0], init_done && req_valid && req_row_ok};
      gates_q[0] <= sg_open;
      gates_q[1] <= gates_q[0];
    end
  end

  // Answer
  logic row_active;

  assign row_active = row_ok_q[1] && rd_q.valid;

  always_comb begin
    rsp = '0;
    rsp.reason = DropNone;
    if (row_active) begin
      rsp.max_sdu = rd_q.max_sdu;
      if (rd_q.gate_used && !gates_q[1][rd_q.gate]) begin
        rsp.drop   = 1'b1;
        rsp.reason = DropStreamGate;
      end
    end
  end

  // Command sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state <= CmdIdle;
      cmd <= '0;
      tbl_rsp_valid <= 1'b0;
      tbl_rsp <= '0;
    end else begin
      tbl_rsp_valid <= 1'b0;
      unique case (cmd_state)
        CmdIdle: begin
          if (tbl_req_valid && tbl_req_ready) begin
            cmd <= tbl_req;
            cmd_state <= CmdAccess;
          end
        end
        CmdAccess: begin
          if (!cmd_valid_op) begin
            tbl_rsp_valid <= 1'b1;
            tbl_rsp <= '{err: 1'b1, data: '0};
            cmd_state <= CmdIdle;
          end else if (cmd_access) begin
            cmd_state <= (cmd.op == TblWrite) ? CmdReply : CmdWait;
          end
        end
        CmdWait: begin
          cmd_state <= CmdReply;
        end
        default: begin
          tbl_rsp_valid <= 1'b1;
          tbl_rsp.err   <= 1'b0;
          tbl_rsp.data  <= '0;
          if (cmd.op == TblRead) begin
            tbl_rsp.data[RowW-1:0] <= rd_q;
          end
          cmd_state <= CmdIdle;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  requests_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |=> !req_valid)
  else $error("gft_psfp: requests in consecutive cycles");

  no_request_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> init_done)
  else $error("gft_psfp: request before the table is cleared");

  command_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tbl_req_valid && !tbl_req_ready) |=> tbl_req_valid && $stable(
      tbl_req
  ));
`endif

endmodule
