// Gate-level switch for the top-level testbench

`timescale 1ns / 1ps

module gft_switch
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    localparam int unsigned NumPorts = CFG.num_ports
) (
    input logic clk,
    input logic rst_n,

    // Port words
    input  logic [NumPorts-1:0][31:0] rx_data,
    input  logic [NumPorts-1:0][ 3:0] rx_ctrl,
    input  logic [NumPorts-1:0]       rx_valid,
    output logic [NumPorts-1:0][31:0] tx_data,
    output logic [NumPorts-1:0][ 3:0] tx_ctrl,
    output logic [NumPorts-1:0]       tx_valid,

    // CPU injection
    input  logic [31:0] s_tdata,
    input  logic [ 3:0] s_tkeep,
    input  logic        s_tlast,
    input  logic        s_tvalid,
    output logic        s_tready,

    // CPU extraction
    output logic [31:0] m_tdata,
    output logic [ 3:0] m_tkeep,
    output logic        m_tlast,
    output logic        m_tvalid,
    input  logic        m_tready,

    output logic irq,
    output logic pps,

    // APB
    input  logic        pclk,
    input  logic        presetn,
    input  logic [15:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr
);

  // Cycles after the reset's release before the outputs are judged
  localparam int SettleCycles = 4;

  gft_switch_gates u_gates (
      .clk     (clk),
      .rst_n   (rst_n),
      .rx_data (rx_data),
      .rx_ctrl (rx_ctrl),
      .rx_valid(rx_valid),
      .tx_data (tx_data),
      .tx_ctrl (tx_ctrl),
      .tx_valid(tx_valid),
      .s_tdata (s_tdata),
      .s_tkeep (s_tkeep),
      .s_tlast (s_tlast),
      .s_tvalid(s_tvalid),
      .s_tready(s_tready),
      .m_tdata (m_tdata),
      .m_tkeep (m_tkeep),
      .m_tlast (m_tlast),
      .m_tvalid(m_tvalid),
      .m_tready(m_tready),
      .irq     (irq),
      .pps     (pps),
      .pclk    (pclk),
      .presetn (presetn),
      .paddr   (paddr),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr)
  );

  // Count core cycles since the last reset release
  int core_cycles = -1;
  int apb_cycles = -1;
  int unknown_count = 0;
  int checked_core = 0;
  int checked_apb = 0;
  bit core_reset_seen = 1'b0;
  bit apb_reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_cycles <= 0;
      core_reset_seen <= 1'b1;
    end else if (core_reset_seen && core_cycles < SettleCycles) begin
      core_cycles <= core_cycles + 1;
    end
  end

  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      apb_cycles <= 0;
      apb_reset_seen <= 1'b1;
    end else if (apb_reset_seen && apb_cycles < SettleCycles) begin
      apb_cycles <= apb_cycles + 1;
    end
  end

  // Check the core control outputs on every edge once out of reset
  // The extraction stream's keep and last are unreset payload, so they are
  // judged only while m_tvalid is high.
  always @(negedge clk) begin
    if (rst_n === 1'b1 && core_cycles == SettleCycles) begin
      if (checked_core == 0) begin
        $display("gls: core control outputs judged from %0t", $time);
      end
      checked_core <= checked_core + 1;
      if ($isunknown({tx_valid, tx_ctrl, s_tready, m_tvalid, irq, pps}) ||
          (m_tvalid === 1'b1 && $isunknown({m_tlast, m_tkeep}))) begin
        unknown_count <= unknown_count + 1;
        if (unknown_count < 10) begin
          $error("gls: unknown core control output at %0t: tx_valid %b tx_ctrl %b s_tready %b m_tvalid %b m_tlast %b m_tkeep %b irq %b pps %b",
                 $time, tx_valid, tx_ctrl, s_tready, m_tvalid, m_tlast, m_tkeep, irq, pps);
        end
      end
    end
  end

  // Check the APB outputs on every edge once out of reset
  always @(negedge pclk) begin
    if (presetn === 1'b1 && apb_cycles == SettleCycles) begin
      if (checked_apb == 0) begin
        $display("gls: APB control outputs judged from %0t", $time);
      end
      checked_apb <= checked_apb + 1;
      if ($isunknown({pready, pslverr})) begin
        unknown_count <= unknown_count + 1;
        if (unknown_count < 10) begin
          $error("gls: unknown APB output at %0t: pready %b pslverr %b", $time, pready, pslverr);
        end
      end
    end
  end

  // Report the judged edges, and fail where none were judged
  final begin
    $display("gls: %0d core and %0d APB edges judged, %0d with an unknown control output",
             checked_core, checked_apb, unknown_count);
    if (checked_core == 0 || checked_apb == 0) begin
      $error("gls: the control outputs were never judged");
    end
  end

endmodule
