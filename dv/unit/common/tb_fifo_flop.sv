// Random push and pop on bl_fifo_flop against a queue model
module tb_fifo_flop #(
    parameter int unsigned WIDTH  = 16,
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 1000;
  localparam int unsigned RESETS = 5;

  logic               clk;
  logic               rst_n;
  logic               push;
  logic [  WIDTH-1:0] push_data;
  logic               pop;
  logic [  WIDTH-1:0] head_data;
  logic               empty;
  logic               full;
  logic [COUNT_W-1:0] count;

  bl_fifo_flop #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_data (push_data),
      .i_pop  (pop),
      .o_data (head_data),
      .o_empty(empty),
      .o_full (full),
      .o_count(count)
  );

  string             test_name;
  logic  [WIDTH-1:0] model         [$];
  bit                checking;
  int                cycle;
  int                pops_checked;
  int                full_seen;
  int                push_pop_full;
  int                empty_seen;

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

  // Compare at the falling edge, then move the model by this cycle's push and pop
  always @(negedge clk) begin
    if (checking) begin
      if ({empty, full, count} !== {model.size() == 0, model.size() == DEPTH, COUNT_W'(model.size())})
      begin
        fail($sformatf(
             "cycle %0d: count %0d empty %b full %b, model holds %0d",
             cycle,
             count,
             empty,
             full,
             model.size()
             ));
      end
      if (model.size() != 0 && head_data !== model[0]) begin
        fail($sformatf("cycle %0d: head %h, expected %h", cycle, head_data, model[0]));
      end
      if (full && push && pop) push_pop_full++;
      if (full) full_seen++;
      if (empty && pops_checked > 0) empty_seen++;
      if (pop) begin
        void'(model.pop_front());
        pops_checked++;
      end
      if (push) model.push_back(push_data);
    end
    if (!rst_n) begin
      model.delete();
      checking = 1'b1;
    end
  end

  // Push and pop at random rates, always within the handshake rules
  task automatic traffic(input int unsigned count, input int unsigned push_percent,
                         input int unsigned pop_percent);
    repeat (count) begin
      bit do_pop;
      bit do_push;
      do_pop  = model.size() != 0 && $urandom_range(99) < pop_percent;
      do_push = (model.size() < DEPTH || do_pop) && $urandom_range(99) < push_percent;
      push <= do_push;
      pop <= do_pop;
      push_data <= WIDTH'($urandom());
      @(posedge clk);
    end
  endtask

  task automatic reset_pulse(input int unsigned length);
    push  <= 1'b0;
    pop   <= 1'b0;
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "fifo_flop";
    checking = 1'b0;
    push <= 1'b0;
    pop <= 1'b0;
    push_data <= '0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int round = 0; round < int'(RESETS); round++) begin
      traffic(CYCLES / (4 * RESETS), 90, 30);
      traffic(CYCLES / (4 * RESETS), 60, 60);
      traffic(CYCLES / (4 * RESETS), 100, 100);
      traffic(CYCLES / (4 * RESETS), 20, 90);
      reset_pulse($urandom_range(1, 3));
      traffic(1, 100, 0);
    end
    traffic(DEPTH + 2, 0, 100);
    push <= 1'b0;
    pop  <= 1'b0;
    repeat (2) @(posedge clk);

    // Results
    if (full_seen == 0 || push_pop_full == 0 || empty_seen == 0) begin
      fail($sformatf(
           "corners missed: full %0d, push and pop when full %0d, empty %0d",
           full_seen,
           push_pop_full,
           empty_seen
           ));
    end
    $display("%0d pops checked, full %0d cycles, push and pop when full %0d times", pops_checked,
             full_seen, push_pop_full);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
