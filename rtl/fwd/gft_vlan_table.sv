// VLAN membership table

module gft_vlan_table
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type tbl_req_t = gft_tbl_req_t,
    parameter type tbl_rsp_t = gft_tbl_rsp_t
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 lookup_slot,
    input  logic                 lookup_valid,
    input  logic     [ VidW-1:0] lookup_vid,
    output logic     [MaskW-1:0] lookup_member,
    output logic     [MaskW-1:0] lookup_untag,
    input  logic                 tbl_req_valid,
    output logic                 tbl_req_ready,
    input  tbl_req_t             tbl_req,
    output logic                 tbl_rsp_valid,
    output tbl_rsp_t             tbl_rsp,
    output logic                 init_done
);

  localparam int unsigned Rows = 1 << VidW;
  localparam int unsigned RowW = 2 * MaskW;
  localparam logic [MaskW-1:0] PortsMask = MaskW'((64'd1 << (CFG.num_ports + 1)) - 1);

  typedef struct packed {
    logic [MaskW-1:0] untag;
    logic [MaskW-1:0] member;
  } row_t;

  logic ram_req;
  logic ram_we;
  logic [VidW-1:0] ram_addr;
  row_t ram_wdata;
  row_t ram_rdata;

  gft_ram_1p #(
      .Depth(Rows),
      .Width(RowW)
  ) u_ram (
      .clk  (clk),
      .req  (ram_req),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Clear every row after reset
  logic [VidW:0] init_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count <= '0;
    end else if (!init_done) begin
      init_count <= init_count + 1'b1;
    end
  end

  assign init_done = init_count[VidW];

  // Commands use the odd slots
  tbl_req_t cmd;
  logic cmd_access;

  always_comb begin
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = lookup_vid;
    ram_wdata = '0;
    if (!init_done) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = init_count[VidW-1:0];
    end else if (lookup_slot) begin
      ram_req = lookup_valid;
    end else if (cmd_access) begin
      ram_req = 1'b1;
      ram_we = (cmd.op == TblWrite);
      ram_addr = VidW'(cmd.index);
      ram_wdata.member = cmd.data[MaskW-1:0] & PortsMask;
      ram_wdata.untag = cmd.data[2*MaskW-1:MaskW] & PortsMask;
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

  // Lookup result three cycles after the request
  logic [1:0] lk_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_valid_q <= '0;
      lookup_member <= '0;
      lookup_untag <= '0;
    end else begin
      lk_valid_q <= {lk_valid_q[0], init_done && lookup_slot && lookup_valid};
      lookup_member <= lk_valid_q[1] ? rd_q.member : '0;
      lookup_untag <= lk_valid_q[1] ? rd_q.untag : '0;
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
      .busy         (lookup_slot),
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
  lookup_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> lookup_slot)
  else $error("gft_vlan_table: lookup outside its slot");
`endif

endmodule
