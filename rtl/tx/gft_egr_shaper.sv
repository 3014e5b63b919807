// Credit-based shaper of one port

module gft_egr_shaper
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    localparam int unsigned NumClasses = CFG.num_classes,
    localparam int unsigned ChargeW = 12
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            clear,
    input  gft_cbs_slope_t                  slope,
    input  gft_cbs_hi_t                     hi_credit,
    input  logic           [NumClasses-1:0] gate_open,
    input  logic           [NumClasses-1:0] waiting,
    input  logic           [NumClasses-1:0] charge_valid,
    input  logic           [   ChargeW-1:0] charge_bytes[NumClasses],
    output logic           [NumClasses-1:0] credit_ok
);

  // Credit in 2^-20 byte, signed, from -2,048 bytes to the largest high credit
  localparam int unsigned FracW = 20;
  localparam int unsigned CreditW = FracW + CbsHiW + 2;
  localparam logic signed [CreditW-1:0] LowCredit = -(CreditW'(2048) <<< FracW);
  localparam logic signed [CreditW-1:0] TopCredit = CreditW'((1 << CbsHiW) - 1) <<< FracW;

  logic signed [  CreditW-1:0] credit    [NumClasses];
  logic        [CbsSlopeW-1:0] slope_last[NumClasses];

  for (genvar c = 0; c < NumClasses; c++) begin : g_class
    logic signed [CreditW-1:0] increment;
    logic signed [CreditW-1:0] ceiling;
    logic signed [CreditW-1:0] charge;
    logic signed [CreditW-1:0] charged;
    logic signed [CreditW-1:0] raised;
    logic signed [CreditW-1:0] next;
    logic over_ceiling;
    logic raised_high;
    logic charged_high;
    logic raised_low;
    logic charged_low;
    logic shaped;

    // Add 25 s a cycle, which is s / 65,536 of 1.5625 bytes. The product is
    // registered, because a new slope clears the credit in its first cycle
    // and the product is needed only from the next one.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        increment <= '0;
      end else begin
        increment <= CreditW'(slope[c]) * CreditW'(25);
      end
    end

    assign ceiling = CreditW'(hi_credit[c]) <<< FracW;
    assign shaped = slope[c] != '0;
    assign charge = charge_valid[c] ? (CreditW'(charge_bytes[c]) <<< FracW) : '0;

    // Form every sum and compare from the credit at once, so that one carry
    // and the final select lie between the credit and its next value
    assign charged = credit[c] - charge;
    assign raised = credit[c] - charge + increment;
    assign over_ceiling = (credit[c] - charge + increment - ceiling) > 0;
    assign raised_high = raised > 0;
    assign charged_high = charged > 0;
    assign raised_low = (credit[c] - charge + increment - LowCredit) < 0;
    assign charged_low = (credit[c] - charge - LowCredit) < 0;

    always_comb begin
      if (!gate_open[c]) begin
        next = charged_low ? LowCredit : charged;
      end else if (waiting[c]) begin
        next = over_ceiling ? ceiling : (raised_low ? LowCredit : raised);
      end else if (charged_high || raised_high) begin
        next = '0;
      end else begin
        next = raised_low ? LowCredit : raised;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit[c] <= '0;
        slope_last[c] <= '0;
      end else begin
        slope_last[c] <= slope[c];
        if (clear || !shaped || slope[c] != slope_last[c]) begin
          credit[c] <= '0;
        end else begin
          credit[c] <= next;
        end
      end
    end

    assign credit_ok[c] = !shaped || !credit[c][CreditW-1];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_config;
  assign unused_config = ^{slope, hi_credit};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  for (genvar c = 0; c < NumClasses; c++) begin : g_check
    // A frame is charged only from a credit that allowed it
    charge_from_credit :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        charge_valid[c] && slope[c] != '0 && slope[c] == slope_last[c] |-> !credit[c][CreditW-1]);

    credit_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        credit[c] >= LowCredit && credit[c] <= TopCredit);
  end
`endif

endmodule
