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
  bit busy;  // one transfer at a time, whichever process asks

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

  // One transfer, starting with its setup phase in the cycle after the call's
  // clock edge. Signals change just after the edge so that the slave sees them
  // settled at the next one.
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    while (busy) @(posedge i_clk);
    busy = 1'b1;
    o_psel <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite <= write;
    o_paddr <= addr;
    o_pwdata <= write ? wdata : 32'h0;
    o_pstrb <= write ? strb : 4'h0;
    o_pprot <= 3'($urandom);
    @(posedge i_clk);
    o_penable <= 1'b1;
    last_wait_states = 0;
    forever begin
      @(posedge i_clk);
      if (i_pready === 1'b1) break;
      if (i_pready !== 1'b0) note_error($sformatf("pready is %b at 0x%03h", i_pready, addr));
      last_wait_states++;
      if (last_wait_states > MAX_WAIT) begin
        note_error($sformatf("no pready after %0d wait states at 0x%03h", last_wait_states, addr));
        break;
      end
    end
    rdata = i_prdata;
    slverr = i_pslverr;
    if ($isunknown(slverr)) note_error($sformatf("pslverr is %b at 0x%03h", slverr, addr));
    if (!write && $isunknown(rdata)) note_error($sformatf("read data %h at 0x%03h", rdata, addr));
    o_psel <= 1'b0;
    o_penable <= 1'b0;
    accesses++;
    busy = 1'b0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit slverr;
    transfer(1'b1, addr, data, strb, rdata, slverr);
    if (slverr) note_error($sformatf("write of %h to 0x%03h got pslverr", data, addr));
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
    if (slverr) note_error($sformatf("read of 0x%03h got pslverr", addr));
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
    transfer(write, addr, 32'hA5A5_5A5A, 4'hF, rdata, slverr);
    if (!slverr) note_error($sformatf("%s of 0x%03h got no pslverr", write ? "write" : "read", addr));
    if (!write && rdata !== 32'h0) note_error($sformatf("read of unmapped 0x%03h returned %h", addr, rdata));
  endtask

  task automatic idle_cycles(int unsigned cycles);
    repeat (cycles) @(posedge i_clk);
  endtask

endmodule
