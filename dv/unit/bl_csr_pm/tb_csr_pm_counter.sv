// Saturating event counter against a count of the events it was given
module tb_csr_pm_counter #(
    parameter int unsigned WIDTH  = 4,
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 1000;
  localparam logic [WIDTH-1:0] FULL = '1;

  logic             clk;
  logic             rst_n;
  logic             event_in;
  logic             clear;
  logic [WIDTH-1:0] count;

  bl_csr_pm_counter #(
      .WIDTH(WIDTH)
  ) dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_event(event_in),
      .i_clear(clear),
      .o_count(count)
  );

  string             test_name;
  int                cycle;
  bit                model_valid;
  logic  [WIDTH-1:0] expected;
  int                checks;
  int                saturated_checks;
  int                clear_with_event;

  initial clk = 1'b0;
  always #1111 clk = ~clk;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, reason);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > int'(WATCHDOG_CYCLES)) fail($sformatf("watchdog after %0d cycles", cycle));
  end

  // The count seen in a cycle holds every event of the cycles before it, since the last clear.
  // The event of a clearing cycle is counted after the clear.
  always @(posedge clk) begin
    if (model_valid && !clear) begin
      if (count !== expected) begin
        fail($sformatf("cycle %0d: count %0d, expected %0d", cycle, count, expected));
      end
      checks++;
      if (expected == FULL) saturated_checks++;
    end
    if (!rst_n) begin
      expected    = '0;
      model_valid = 1'b1;
    end else if (clear) begin
      expected = WIDTH'(event_in);
      if (event_in) clear_with_event++;
    end else if (event_in && expected != FULL) begin
      expected++;
    end
  end

  task automatic traffic(input int unsigned cycles, input int unsigned event_percent,
                         input int unsigned clear_permille);
    repeat (cycles) begin
      event_in <= $urandom_range(99) < event_percent;
      clear    <= $urandom_range(999) < clear_permille;
      @(posedge clk);
    end
  endtask

  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "csr_pm_counter";
    cycle       = 0;
    model_valid = 1'b0;
    rst_n       = 1'b0;
    event_in    = 1'b0;
    clear       = 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;

    for (int round = 0; round < 4; round++) begin
      traffic(CYCLES / 16, 90, 2);
      traffic(CYCLES / 16, 50, 50);
      traffic(CYCLES / 16, 10, 5);
      event_in <= 1'b1;
      rst_n    <= 1'b0;
      @(posedge clk);
      rst_n <= 1'b1;
      traffic(CYCLES / 16, 100, 0);
    end
    event_in <= 1'b0;
    clear    <= 1'b0;
    repeat (2) @(posedge clk);

    // Results
    if (saturated_checks == 0 || clear_with_event == 0) begin
      fail($sformatf(
           "corners missed: saturated %0d, clear with event %0d", saturated_checks, clear_with_event
           ));
    end
    $display("%0d cycles checked, %0d at saturation, %0d clears with an event", checks,
             saturated_checks, clear_with_event);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
