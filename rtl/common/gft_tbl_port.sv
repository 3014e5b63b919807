// Table command port of a table with one row per index

module gft_tbl_port
  import gft_pkg::*;
#(
    parameter int unsigned Rows = 256,
    parameter int unsigned RowW = 32,
    parameter type tbl_req_t = gft_tbl_req_t,
    parameter type tbl_rsp_t = gft_tbl_rsp_t
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                init_done,
    input  logic                busy,
    input  logic                tbl_req_valid,
    output logic                tbl_req_ready,
    input  tbl_req_t            tbl_req,
    output logic                tbl_rsp_valid,
    output tbl_rsp_t            tbl_rsp,
    output tbl_req_t            cmd,
    output logic                cmd_access,
    input  logic     [RowW-1:0] rd_row
);

  typedef enum logic [1:0] {
    CmdIdle,
    CmdAccess,
    CmdWait,
    CmdReply
  } cmd_state_e;

  cmd_state_e cmd_state;
  logic cmd_valid_op;

  // Read and write of a row in range, in a cycle the owner leaves free
  assign tbl_req_ready = init_done && (cmd_state == CmdIdle);
  assign cmd_valid_op = ((cmd.op == TblRead) || (cmd.op == TblWrite)) && (32'(cmd.index) < Rows);
  assign cmd_access = (cmd_state == CmdAccess) && cmd_valid_op && !busy;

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
            tbl_rsp.data[RowW-1:0] <= rd_row;
          end
          cmd_state <= CmdIdle;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  command_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tbl_req_valid && !tbl_req_ready) |=> tbl_req_valid && $stable(
      tbl_req
  ));
`endif

endmodule
