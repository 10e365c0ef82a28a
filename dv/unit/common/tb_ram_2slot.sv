// Random write and read streams on bl_ram_2slot against a row model
module tb_ram_2slot #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned MACRO_DEPTH = 0,
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned ROW_W = 2 * WIDTH;
  localparam int unsigned ROWS = DEPTH / 2;
  localparam int unsigned ROW_AW = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned WATCHDOG_CYCLES = 4 * CYCLES + 20000;
  localparam int unsigned RESETS = 6;

  typedef logic [ROW_W-1:0] row_t;

  // A read asked in the same cycle as a write to its row may see either value
  typedef struct packed {
    row_t              data;
    row_t              alt;
    logic              has_alt;
    logic              check;
    logic [31:0]       asked;
    logic [ROW_AW-1:0] row;
  } expect_t;

  logic              clk;
  logic              rst_n;
  logic              wr_valid;
  logic [ROW_AW-1:0] wr_row;
  row_t              wr_data;
  logic              rd_valid;
  logic [ROW_AW-1:0] rd_row;
  logic              rd_out_valid;
  row_t              rd_out_data;

  bl_ram_2slot #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_wr_valid(wr_valid),
      .i_wr_row  (wr_row),
      .i_wr_data (wr_data),
      .i_rd_valid(rd_valid),
      .i_rd_row  (rd_row),
      .o_rd_valid(rd_out_valid),
      .o_rd_data (rd_out_data)
  );

  // The macro test names the mapping it expects, so a silent fall-back to flops fails to build
`ifdef BL_RAM_MACROS
  if (MACRO_DEPTH == 256) begin : g_expect_256
    wire macro_clk = dut.u_ram.g_macro_256.g_bank[0].g_col[0].u_macro.clk;
  end else if (MACRO_DEPTH == 64) begin : g_expect_64
    wire macro_clk = dut.u_ram.g_macro_64.g_bank[0].g_col[0].u_macro.clk;
  end
`endif

  string   test_name;
  row_t    model           [ROWS];
  bit      known           [ROWS];
  expect_t pending         [   $];
  int      cycle;
  int      reads_checked;
  int      raw_fresh;
  int      raw_same_cycle;
  int      max_latency;
  int      last_write_cycle[ROWS];

  initial clk = 1'b0;
  always #1111 clk = ~clk;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, reason);
  endtask

  function automatic row_t random_row_data();
    row_t value;
    for (int i = 0; i < ROW_W; i += 32) value[i+:32] = $urandom();
    return value;
  endfunction

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > int'(WATCHDOG_CYCLES)) fail($sformatf("watchdog after %0d cycles", cycle));
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Read returns, in request order within two or three cycles. They are taken
  // at the falling edge, so that the requests made at the rising edge never race them.
  always @(negedge clk) begin
    if (rst_n === 1'b1 && $isunknown(rd_out_valid)) fail("o_rd_valid is unknown");
    if (rd_out_valid === 1'b1) begin
      expect_t head;
      int latency;
      if (pending.size() == 0) fail($sformatf("read data with no read asked, cycle %0d", cycle));
      head = pending.pop_front();
      latency = cycle - 1 - int'(head.asked);
      if (latency < 2 || latency > 3) fail($sformatf("read latency %0d cycles", latency));
      if (latency > max_latency) max_latency = latency;
      if (head.check) begin
        if (rd_out_data !== head.data && !(head.has_alt && rd_out_data === head.alt)) begin
          fail($sformatf(
               "row %0d asked in cycle %0d: got %h, expected %h",
               head.row,
               head.asked,
               rd_out_data,
               head.data
               ));
        end
        reads_checked++;
      end
    end
  end

  // One cycle of requests, the read taken against the model before this cycle's write
  task automatic request(input bit do_write, input int unsigned write_row, input bit do_read,
                         input int unsigned read_row);
    row_t data;
    data = random_row_data();
    if (do_read) begin
      expect_t entry;
      entry.data = model[read_row];
      entry.check = known[read_row];
      entry.has_alt = do_write && write_row == read_row;
      entry.alt = data;
      entry.asked = 32'(cycle);
      entry.row = ROW_AW'(read_row);
      if (entry.check && entry.has_alt) raw_same_cycle++;
      else if (entry.check && cycle - last_write_cycle[read_row] <= 3) raw_fresh++;
      pending.push_back(entry);
    end
    if (do_write) begin
      model[write_row] = data;
      known[write_row] = 1'b1;
      last_write_cycle[write_row] = cycle;
    end
    wr_valid <= do_write;
    wr_row   <= ROW_AW'(write_row);
    wr_data  <= data;
    rd_valid <= do_read;
    rd_row   <= ROW_AW'(read_row);
    @(posedge clk);
  endtask

  task automatic idle(input int unsigned count);
    repeat (count) request(1'b0, 0, 1'b0, 0);
  endtask

  // Writes that had not reached their slot when the reset came may be lost
  task automatic reset_pulse(input int unsigned length);
    for (int row = 0; row < int'(ROWS); row++) begin
      if (cycle - last_write_cycle[row] <= 2) known[row] = 1'b0;
    end
    rst_n <= 1'b0;
    idle(length);
    rst_n <= 1'b1;
    pending.delete();
  endtask

  // Access in the first cycle after a reset, then read the new row back
  task automatic first_cycle_access();
    int unsigned write_row;
    int unsigned read_row;
    write_row = $urandom_range(ROWS - 1);
    read_row  = $urandom_range(ROWS - 1);
    request(1'b1, write_row, 1'b1, read_row);
    idle(1);
    request(1'b0, 0, 1'b1, write_row);
  endtask

  // Every row once, one write every other cycle
  task automatic fill();
    for (int row = 0; row < int'(ROWS); row++) begin
      request(1'b1, row, 1'b0, 0);
      idle(1);
    end
  endtask

  // Random traffic, at most one write and one read every other cycle, rows
  // often hitting the last write
  task automatic random_traffic(input int unsigned count);
    bit          wrote;
    bit          read;
    int unsigned hot_row;
    wrote   = 1'b0;
    read    = 1'b0;
    hot_row = 0;
    repeat (count) begin
      bit          do_write;
      bit          do_read;
      int unsigned write_row;
      int unsigned read_row;
      do_write  = !wrote && ($urandom_range(99) < 70);
      do_read   = !read && ($urandom_range(99) < 70);
      write_row = ($urandom_range(3) == 0) ? hot_row : $urandom_range(ROWS - 1);
      read_row  = ($urandom_range(1) == 0) ? hot_row : $urandom_range(ROWS - 1);
      if (do_write) hot_row = write_row;
      request(do_write, write_row, do_read, read_row);
      wrote = do_write;
      read  = do_read;
    end
  endtask

  // Sustained row writes and reads every other cycle in a given phase:
  // one beat per cycle each way
  task automatic full_rate(input int unsigned count, input bit read_phase);
    for (int unsigned step = 0; step < count; step++) begin
      bit write_now;
      bit read_now;
      write_now = step[0] == 1'b0;
      read_now  = step[0] == read_phase;
      request(write_now, $urandom_range(ROWS - 1), read_now, $urandom_range(ROWS - 1));
    end
  endtask

  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "ram_2slot";
    reads_checked = 0;
    raw_fresh = 0;
    raw_same_cycle = 0;
    max_latency = 0;
    for (int row = 0; row < int'(ROWS); row++) begin
      known[row] = 1'b0;
      last_write_cycle[row] = -100;
    end
    rst_n    <= 1'b0;
    wr_valid <= 1'b0;
    rd_valid <= 1'b0;
    wr_row   <= '0;
    rd_row   <= '0;
    wr_data  <= '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    first_cycle_access();
    fill();
    for (int phase = 0; phase < 2; phase++) full_rate(400, 1'(phase));

    for (int round = 0; round < int'(RESETS); round++) begin
      random_traffic(CYCLES / RESETS);
      reset_pulse($urandom_range(1, 3));
      first_cycle_access();
      full_rate(64, 1'($urandom_range(1)));
    end
    idle(6);

    // Results
    if (pending.size() != 0) fail($sformatf("%0d reads never returned", pending.size()));
    if (raw_fresh == 0 || raw_same_cycle == 0) begin
      fail($sformatf(
           "read-after-write not exercised (%0d later, %0d same cycle)", raw_fresh, raw_same_cycle
           ));
    end
    if (reads_checked < int'(CYCLES) / 4) fail($sformatf("only %0d reads checked", reads_checked));
    $display("%0d reads checked, %0d within three cycles of a write to the row, %0d in its cycle",
             reads_checked, raw_fresh, raw_same_cycle);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
