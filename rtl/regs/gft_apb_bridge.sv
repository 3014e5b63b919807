// APB to core register bridge

module gft_apb_bridge
  import gft_pkg::*;
#(
    parameter type req_t = gft_reg_req_t,
    parameter type rsp_t = gft_reg_rsp_t,
    parameter int unsigned SyncStages = 2,
    parameter int unsigned RspCycles = 2200
) (
    input  logic        clk,
    input  logic        rst_n,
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
    output logic        pslverr,
    output logic        req_valid,
    output req_t        req,
    input  logic        rsp_valid,
    input  rsp_t        rsp
);

  localparam int unsigned WaitW = $clog2(RspCycles + 1) + 1;

  typedef enum logic [1:0] {
    ApbIdle,
    ApbWait,
    ApbDone
  } apb_state_e;

  // Either reset holds the APB half and the answer path of the core half at
  // once. The request path of the core half, which busy, req_valid and req
  // belong to, is reset asynchronously by rst_n alone and sees presetn only
  // through the synchronizer u_core_run, so presetn never changes its inputs
  // between clock edges.
  logic both_rst_n;
  logic apb_rst_n;
  logic core_rst_n;
  logic core_run;
  logic request_rst_n;

  assign both_rst_n = rst_n & presetn;

  gft_sync #(
      .Width     (1),
      .Stages    (SyncStages),
      .ResetValue(1'b0)
  ) u_apb_reset (
      .clk  (pclk),
      .rst_n(both_rst_n),
      .d    (1'b1),
      .q    (apb_rst_n)
  );

  gft_sync #(
      .Width     (1),
      .Stages    (SyncStages),
      .ResetValue(1'b0)
  ) u_core_reset (
      .clk  (clk),
      .rst_n(both_rst_n),
      .d    (1'b1),
      .q    (core_rst_n)
  );

  gft_sync #(
      .Width     (1),
      .Stages    (SyncStages),
      .ResetValue(1'b0)
  ) u_core_run (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (core_rst_n),
      .q    (core_run)
  );

  // Clear the request path just after the clock edge at which core_run
  // falls. Its reset pins are driven from a flop of clk, so recovery and
  // removal are timed like any path of clk.
  assign request_rst_n = rst_n & core_run;

  // APB half
  apb_state_e apb_state;
  logic req_toggle;
  logic ack_toggle;
  logic ack_sync;
  logic core_up;
  logic core_up_sync;
  logic apb_start;
  logic apb_refuse;
  logic apb_ack;
  req_t req_hold;
  rsp_t rsp_hold;
  logic [31:0] rdata_q;
  logic err_q;

  gft_sync #(
      .Width     (2),
      .Stages    (SyncStages),
      .ResetValue(2'b00)
  ) u_to_apb (
      .clk  (pclk),
      .rst_n(apb_rst_n),
      .d    ({core_up, ack_toggle}),
      .q    ({core_up_sync, ack_sync})
  );

  assign apb_start = psel && (apb_state == ApbIdle) && core_up_sync;
  assign apb_refuse = psel && penable && (apb_state == ApbIdle) && !core_up_sync;
  assign apb_ack = (apb_state == ApbWait) && (ack_sync == req_toggle);

  // Step the APB access
  always_ff @(posedge pclk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      apb_state <= ApbIdle;
      req_toggle <= 1'b0;
      rdata_q <= '0;
      err_q <= 1'b0;
    end else begin
      unique case (apb_state)
        ApbIdle: begin
          if (apb_start) begin
            req_toggle <= ~req_toggle;
            apb_state  <= ApbWait;
          end
        end
        ApbWait: begin
          if (apb_ack) begin
            rdata_q   <= (req_hold.write || rsp_hold.err) ? '0 : rsp_hold.rdata;
            err_q     <= rsp_hold.err;
            apb_state <= ApbDone;
          end
        end
        ApbDone: begin
          apb_state <= ApbIdle;
        end
        default: begin
          apb_state <= ApbIdle;
        end
      endcase
    end
  end

  // Hold the access for the core
  always_ff @(posedge pclk) begin
    if (apb_start) begin
      req_hold.write <= pwrite;
      req_hold.addr  <= paddr;
      req_hold.wdata <= pwdata;
      req_hold.strb  <= pwrite ? pstrb : 4'b0000;
    end
  end

  assign pready  = (apb_state == ApbDone) || apb_refuse;
  assign pslverr = (apb_state == ApbDone) ? err_q : apb_refuse;
  assign prdata  = (apb_state == ApbDone) ? rdata_q : '0;

  // Core half
  logic req_sync;
  logic req_seen;
  logic busy;
  logic abandoned;
  logic req_new;
  logic rsp_take;
  logic core_cleared;

  gft_sync #(
      .Width     (1),
      .Stages    (SyncStages),
      .ResetValue(1'b0)
  ) u_to_core (
      .clk  (clk),
      .rst_n(request_rst_n),
      .d    (req_toggle),
      .q    (req_sync)
  );

  assign req_new  = (req_sync != req_seen) && core_run && !busy;
  assign rsp_take = busy && rsp_valid && !abandoned && core_run;

  // Issue and track the request on rst_n alone. The register block keeps
  // running through a presetn, so a request issued just before it must still
  // reach the block, and its answer is then dropped. The next request waits
  // for that answer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      abandoned <= 1'b0;
      req_valid <= 1'b0;
    end else begin
      req_valid <= req_new;
      if (req_new) begin
        busy <= 1'b1;
      end else if (rsp_valid) begin
        busy <= 1'b0;
      end
      abandoned <= busy && !rsp_valid && (abandoned || !core_run);
    end
  end

  // Note the request taken
  always_ff @(posedge clk or negedge request_rst_n) begin
    if (!request_rst_n) begin
      req_seen <= 1'b0;
    end else if (req_new) begin
      req_seen <= req_sync;
    end
  end

  // Return the response. The APB half is told that the core half is up only
  // after a cycle of core_run low has cleared the request path, because
  // core_rst_n can rise before core_run has fallen.
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ack_toggle <= 1'b0;
      core_cleared <= 1'b0;
      core_up <= 1'b0;
    end else if (!core_run) begin
      ack_toggle <= 1'b0;
      core_cleared <= 1'b1;
      core_up <= 1'b0;
    end else begin
      core_up <= core_cleared;
      if (rsp_take) begin
        ack_toggle <= ~ack_toggle;
      end
    end
  end

  // Capture request and response data
  always_ff @(posedge clk) begin
    if (req_new) begin
      req <= req_hold;
    end
    if (rsp_take) begin
      rsp_hold <= rsp;
    end
  end

`ifndef SYNTHESIS
  logic [WaitW-1:0] wait_cycles;

  // Count the cycles of an outstanding request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_cycles <= '0;
    end else if (busy && !rsp_valid) begin
      wait_cycles <= wait_cycles + 1'b1;
    end else begin
      wait_cycles <= '0;
    end
  end

  response_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) wait_cycles <= WaitW'(RspCycles))
  else $error("gft_apb_bridge: no response within %0d cycles", RspCycles);

  no_stray_response :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> busy)
  else $error("gft_apb_bridge: response without a request");

  request_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |=> !req_valid);

  busy_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(busy) |-> req_valid)
  else $error("gft_apb_bridge: busy without a request");

  apb_enable_with_select :
  assert property (@(posedge pclk) disable iff (!apb_rst_n) penable |-> psel);

  apb_held_while_waiting :
  assert property (@(posedge pclk) disable iff (!apb_rst_n)
      (apb_state == ApbWait) |-> (psel && (paddr == req_hold.addr) && (pwrite == req_hold.write)))
  else $error("gft_apb_bridge: APB access changed before it completed");
`endif

endmodule
