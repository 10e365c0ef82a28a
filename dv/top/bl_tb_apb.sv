// APB4 master of the top-level testbench
module bl_tb_apb #(
    parameter string NAME = "apb",
    parameter int unsigned MAX_WAIT = 4
) (
    input  logic        i_clk,
    output logic        o_psel,
    output logic        o_penable,
    output logic        o_pwrite,
    output logic [11:0] o_paddr,
    output logic [31:0] o_pwdata,
    output logic [3:0]  o_pstrb,
    output logic [2:0]  o_pprot,
    input  logic [31:0] i_prdata,
    input  logic        i_pready,
    input  logic        i_pslverr
);

  int unsigned errors;
  string first_error;
  int unsigned accesses;
  int unsigned last_wait_states;

  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
    bit          slverr_expected;
  } request_t;

  // One process drives the bus, on the falling edge, so that a request made
  // at a rising edge starts its setup phase in the cycle that edge begins
  request_t        pending[$];
  request_t        active;
  longint unsigned issued;
  longint unsigned completed;
  logic [31:0]     done_rdata;
  bit              done_slverr;
  bit              access_done;
  int unsigned     wait_states;
  event            access_ended;

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  function automatic void note_error(string what);
    errors++;
    if (first_error == "") first_error = what;
    $error("%s: %s", NAME, what);
  endfunction

  // Response checks of the access on the bus
  function automatic void check_response(request_t request, logic [31:0] rdata, logic slverr);
    if ($isunknown(slverr)) note_error($sformatf("pslverr is %b at 0x%03h", slverr, request.addr));
    if (!request.write && $isunknown(rdata)) note_error($sformatf("read data %h at 0x%03h", rdata, request.addr));
    if (request.slverr_expected) begin
      if (slverr !== 1'b1)
        note_error($sformatf("%s of 0x%03h got no pslverr", request.write ? "write" : "read", request.addr));
      if (!request.write && rdata !== 32'h0)
        note_error($sformatf("read of unmapped 0x%03h returned %h", request.addr, rdata));
    end else if (slverr === 1'b1) begin
      if (request.write) note_error($sformatf("write of %h to 0x%03h got pslverr", request.wdata, request.addr));
      else note_error($sformatf("read of 0x%03h got pslverr", request.addr));
    end
  endfunction

  always @(posedge i_clk) begin
    if (o_psel && o_penable && !access_done) begin
      if (i_pready === 1'b1) begin
        done_rdata = i_prdata;
        done_slverr = i_pslverr;
        check_response(active, i_prdata, i_pslverr);
        last_wait_states = wait_states;
        access_done = 1'b1;
        accesses++;
        completed++;
        ->access_ended;
      end else begin
        if (i_pready !== 1'b0) note_error($sformatf("pready is %b at 0x%03h", i_pready, o_paddr));
        wait_states++;
        if (wait_states > MAX_WAIT) note_error($sformatf("no pready after %0d wait states at 0x%03h", wait_states,
                                                        o_paddr));
      end
    end
  end

  always @(negedge i_clk) begin
    request_t request;
    if (o_psel && !o_penable) begin
      o_penable <= 1'b1;
      wait_states = 0;
    end else if (!(o_psel && o_penable && !access_done)) begin
      access_done = 1'b0;
      if (pending.size() > 0) begin
        request = pending.pop_front();
        active = request;
        o_psel <= 1'b1;
        o_penable <= 1'b0;
        o_pwrite <= request.write;
        o_paddr <= request.addr;
        o_pwdata <= request.write ? request.wdata : 32'h0;
        o_pstrb <= request.write ? request.strb : 4'h0;
        o_pprot <= 3'($urandom);
      end else begin
        o_psel <= 1'b0;
        o_penable <= 1'b0;
      end
    end
  end

  // One transfer; its setup phase is in the cycle after the call's clock edge
  // when the bus is free, and the call returns at the edge that ends its
  // access phase. The response is checked at that edge by check_response,
  // so that each inlined copy of these tasks stays small.
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, input bit slverr_expected, output logic [31:0] rdata,
                          output bit slverr);
    longint unsigned ticket;
    pending.push_back('{write: write, addr: addr, wdata: wdata, strb: strb, slverr_expected: slverr_expected});
    ticket = ++issued;
    // Waiting on the event rather than on the ticket keeps one trigger for
    // every inlined copy of this task, which Verilator otherwise makes per copy.
    while (completed < ticket) @(access_ended);
    rdata = done_rdata;
    slverr = done_slverr;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit slverr;
    transfer(1'b1, addr, data, strb, 1'b0, rdata, slverr);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    transfer(1'b0, addr, 32'h0, 4'h0, 1'b0, data, slverr);
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask = 32'hFFFF_FFFF, input string what = "");
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask))
      note_error($sformatf("%s read 0x%03h = %h, expected %h under mask %h", what, addr, data, expected, mask));
  endtask

  // Access to an unmapped address or a write to a read-only one
  task automatic expect_slverr(input bit write, input logic [11:0] addr);
    logic [31:0] rdata;
    bit slverr;
    transfer(write, addr, 32'hA5A5_5A5A, 4'hF, 1'b1, rdata, slverr);
  endtask

  task automatic idle_cycles(int unsigned cycles);
    repeat (cycles) @(posedge i_clk);
  endtask

endmodule
