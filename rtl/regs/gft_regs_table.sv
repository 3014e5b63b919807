// Table command engine

module gft_regs_table
  import gft_pkg::*;
#(
    parameter type tbl_req_t = gft_tbl_req_t,
    parameter type tbl_rsp_t = gft_tbl_rsp_t,
    localparam int unsigned NumTables = 5
) (
    input logic clk,
    input logic rst_n,

    // Register writes
    input logic              cmd_valid,
    input logic       [ 2:0] cmd_sel,
    input logic       [ 2:0] cmd_op,
    input logic       [15:0] cmd_index,
    input logic              data_we,
    input logic       [ 2:0] data_word,
    input logic       [31:0] data_wdata,

    // Register reads
    output logic [      2:0]       op,
    output logic [      2:0]       sel,
    output logic [     15:0]       index,
    output logic [      5:0][31:0] data,
    output logic                   busy,
    output logic                   err,
    output logic                   starting,
    output logic                   done,

    // Tables
    output logic     [NumTables-1:0] tbl_req_valid,
    input  logic     [NumTables-1:0] tbl_req_ready,
    output tbl_req_t                 tbl_req      [NumTables],
    input  logic     [NumTables-1:0] tbl_rsp_valid,
    input  tbl_rsp_t                 tbl_rsp      [NumTables]
);

  logic sent;
  logic [NumTables-1:0] seen_ready;
  logic answer;
  tbl_rsp_t answer_rsp;

  // Select the answer of the table in use
  always_comb begin
    answer = 1'b0;
    answer_rsp = '0;
    for (int t = 0; t < NumTables; t++) begin
      if (32'(sel) == t) begin
        answer = sent && tbl_rsp_valid[t];
        answer_rsp = tbl_rsp[t];
      end
    end
  end

  assign done = answer;

  // Run commands. BUSY is set from reset until every table has finished
  // clearing, which each one shows by raising its ready.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op <= '0;
      sel <= '0;
      index <= '0;
      data <= '0;
      busy <= 1'b0;
      err <= 1'b0;
      sent <= 1'b0;
      seen_ready <= '0;
      starting <= 1'b1;
      tbl_req_valid <= '0;
    end else begin
      seen_ready <= seen_ready | tbl_req_ready;
      if (&seen_ready) begin
        starting <= 1'b0;
      end

      if (cmd_valid) begin
        op <= cmd_op;
        sel <= cmd_sel;
        index <= cmd_index;
        busy <= 1'b1;
        tbl_req_valid[cmd_sel] <= 1'b1;
      end else if (data_we) begin
        data[(data_word>3'd5)?3'd5 : data_word] <= data_wdata;
      end

      if ((tbl_req_valid & tbl_req_ready) != '0) begin
        tbl_req_valid <= '0;
        sent <= 1'b1;
      end

      if (answer) begin
        sent <= 1'b0;
        busy <= 1'b0;
        err  <= answer_rsp.err;
        if (op == 3'(TblRead)) begin
          data <= answer_rsp.data;
        end
      end
    end
  end

  for (genvar t = 0; t < NumTables; t++) begin : g_tbl_req
    always_comb begin
      tbl_req[t] = '0;
      tbl_req[t].op = gft_tbl_op_e'(op);
      tbl_req[t].index = index;
      tbl_req[t].data = data;
    end
  end

`ifndef SYNTHESIS
  one_table_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tbl_req_valid));

  table_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((tbl_req_valid & ~tbl_req_ready) != '0) |=> (tbl_req_valid == $past(
      tbl_req_valid
  )));

  table_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tbl_rsp_valid != '0) |-> (sent && tbl_rsp_valid == (NumTables'(1) << sel)))
  else $error("gft_regs_table: table answer without a command");
`endif

endmodule
