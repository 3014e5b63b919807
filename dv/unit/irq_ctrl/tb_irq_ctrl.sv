// Interrupt controller unit test

module tb_irq_ctrl;
  import gft_pkg::*;

  localparam int unsigned NumSources = 45;
  localparam logic [NumSources-1:0] LevelMask = 45'h1f_0000_00f0;

  typedef logic [NumSources-1:0] bits_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (100000) @(posedge clk);
    $fatal(1, "tb_irq_ctrl: watchdog expired");
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_irq_ctrl: %s at %0t", what, $time);
    end
  endtask

  bits_t src;
  logic  enable_we;
  bits_t enable_mask;
  bits_t enable_wdata;
  logic  clear_we;
  bits_t clear_bits;
  bits_t status;
  bits_t enable;
  logic  irq;

  gft_irq_ctrl #(
      .NumSources(NumSources),
      .LevelMask (LevelMask)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .src         (src),
      .enable_we   (enable_we),
      .enable_mask (enable_mask),
      .enable_wdata(enable_wdata),
      .clear_we    (clear_we),
      .clear_bits  (clear_bits),
      .status      (status),
      .enable      (enable),
      .irq         (irq)
  );

  function automatic bits_t random_bits(input int unsigned density);
    bits_t value;
    for (int unsigned i = 0; i < NumSources; i++) value[i] = ($urandom_range(99) < density);
    return value;
  endfunction

  // Model: set by a source, cleared by a one written to it, set winning;
  // level bits copy their source
  bits_t status_model;
  bits_t enable_model;
  logic  irq_model;

  task automatic step_model();
    bits_t cleared;
    cleared = clear_we ? clear_bits : '0;
    for (int unsigned i = 0; i < NumSources; i++) begin
      if (LevelMask[i]) status_model[i] = src[i];
      else status_model[i] = (status_model[i] && !cleared[i]) || src[i];
    end
    if (enable_we) enable_model = (enable_model & ~enable_mask) | (enable_wdata & enable_mask);
    irq_model = |(status_model & enable_model);
  endtask

  task automatic run(input int unsigned cycles, input int unsigned density);
    for (int unsigned n = 0; n < cycles; n++) begin
      @(negedge clk);
      src = random_bits(density);
      enable_we = ($urandom_range(7) == 0);
      enable_mask = random_bits(50);
      enable_wdata = random_bits(50);
      clear_we = ($urandom_range(3) == 0);
      clear_bits = random_bits(60);
      @(posedge clk);
      step_model();
      #1;
      check(status == status_model, $sformatf("status %h, expected %h", status, status_model));
      check(enable == enable_model, $sformatf("enable %h, expected %h", enable, enable_model));
      check(irq == irq_model, $sformatf("irq %b, expected %b", irq, irq_model));
    end
  endtask

  task automatic reset_all();
    status_model = '0;
    enable_model = '0;
    irq_model = 1'b0;
  endtask

  initial begin
    src = '0;
    enable_we = 1'b0;
    enable_mask = '0;
    enable_wdata = '0;
    clear_we = 1'b0;
    clear_bits = '0;
    reset_all();
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    $display("tb_irq_ctrl: reset values");
    check(status == '0 && enable == '0 && irq == 1'b0, "reset values");

    $display("tb_irq_ctrl: sparse sources");
    run(3000, 2);
    $display("tb_irq_ctrl: dense sources");
    run(3000, 30);

    // A clear and an event on the same bit keep the bit set
    $display("tb_irq_ctrl: clear against a new event");
    for (int unsigned n = 0; n < 200; n++) begin
      int unsigned bit_index;
      bit_index = $urandom_range(NumSources - 1);
      @(negedge clk);
      src = '0;
      src[bit_index] = 1'b1;
      enable_we = 1'b1;
      enable_mask = '0;
      enable_mask[bit_index] = 1'b1;
      enable_wdata = '1;
      clear_we = 1'b1;
      clear_bits = '1;
      @(posedge clk);
      step_model();
      #1;
      check(status[bit_index] && irq, "event lost against a clear");
      if (!LevelMask[bit_index]) begin
        @(negedge clk);
        src = '0;
        enable_we = 1'b0;
        clear_we = 1'b0;
        @(posedge clk);
        step_model();
        #1;
        check(status[bit_index], "sticky bit lost after its event");
      end
      check(status == status_model, "status after clear against event");
    end

    // Asynchronous reset in the middle of activity
    $display("tb_irq_ctrl: reset under traffic");
    for (int unsigned n = 0; n < 10; n++) begin
      run(50, 20);
      #3 rst_n = 1'b0;
      reset_all();
      #1;
      check(status == '0 && enable == '0 && irq == 1'b0, "asynchronous reset");
      @(posedge clk);
      #2 rst_n = 1'b1;
      run(50, 20);
    end

    $display("tb_irq_ctrl: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_irq_ctrl: failed");
    $finish;
  end

endmodule
