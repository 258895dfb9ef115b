// APB4 firmware model
class ndb_apb_master;
  virtual ndb_apb_tb_if vif;
  int timeout;
  int accesses;
  int max_waits_seen;
  int last_waits;
  longint last_done;  // clock in which the last access completed

  function new(virtual ndb_apb_tb_if vif);
    this.vif = vif;
    timeout = 200;
    accesses = 0;
    max_waits_seen = 0;
  endfunction

  // Just after the falling edge, once the testbench tick has run
  task automatic clock();
    @(negedge vif.clk);
    #1;
  endtask

  function void idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // One transfer, from just after a falling edge to just after one, so calls
  // in a row are back to back. max_wait bounds the access clocks with PREADY
  // low, the specification's 4 unless the caller says otherwise.
  task automatic access (input bit write, input logic [17:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                         input int max_wait = ApbWaitLimit);
    int waits;
    vif.paddr = addr;
    vif.pwrite = write;
    vif.pwdata = write ? wdata : 32'h0;
    vif.pstrb = write ? strb : 4'h0;
    vif.pprot = 3'b000;
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    clock();
    vif.penable = 1'b1;
    waits = 0;
    while (!vif.pready && waits <= timeout) begin
      waits++;
      clock();
    end
    rdata = vif.prdata;
    err   = vif.pslverr;
    last_done = ndb_log::cycle;
    accesses++;
    last_waits = waits;
    if (waits > max_waits_seen) max_waits_seen = waits;
    if (waits > timeout) begin
      ndb_log::error(
          $sformatf(
          "APB %s 0x%05h timed out after %0d clocks", write ? "write" : "read", addr, waits));
      err   = 1'b1;
      rdata = '0;
    end else begin
      if (waits > max_wait)
        ndb_log::error($sformatf(
                       "APB %s 0x%05h took %0d wait states, limit %0d",
                       write ? "write" : "read",
                       addr,
                       waits,
                       max_wait
                       ));
      if (waits == 0)
        ndb_log::error(
            $sformatf("APB %s 0x%05h completed without a wait state", write ? "write" : "read", addr
            ));
      clock();
    end
    if (write) ndb_digest::observe($sformatf("apb write %h err %b waits %0d", addr, err, waits));
    else begin
      ndb_digest::observe($sformatf("apb read %h data %h err %b waits %0d", addr, rdata, err, waits
                          ));
      if (ndb_digest::enabled) ndb_digest::reads++;
    end
    idle();
  endtask

  task automatic write(input logic [17:0] addr, input logic [31:0] data, output bit err,
                       input logic [3:0] strb = 4'hF, input int max_wait = ApbWaitLimit);
    logic [31:0] unused;
    access (1'b1, addr, data, strb, unused, err, max_wait);
  endtask

  task automatic read(input logic [17:0] addr, output logic [31:0] data, output bit err,
                      input int max_wait = ApbWaitLimit);
    access (1'b0, addr, 32'h0, 4'h0, data, err, max_wait);
  endtask

  // Accesses that must complete without PSLVERR
  task automatic wr(input logic [17:0] addr, input logic [31:0] data);
    bit err;
    write(addr, data, err);
    if (err) ndb_log::error($sformatf("APB write 0x%05h = 0x%08h got PSLVERR", addr, data));
  endtask

  task automatic rd(input logic [17:0] addr, output logic [31:0] data);
    bit err;
    read(addr, data, err);
    if (err) ndb_log::error($sformatf("APB read 0x%05h got PSLVERR", addr));
  endtask

  task automatic expect_read(input logic [17:0] addr, input logic [31:0] expected,
                             input string name, input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    rd(addr, data);
    if ((data & mask) != (expected & mask))
      ndb_log::error(
          $sformatf(
          "%s (0x%05h) read 0x%08h, expected 0x%08h (mask 0x%08h)", name, addr, data, expected, mask
          ));
  endtask

  // A 64-bit register pair, low word first
  task automatic rd64(input logic [17:0] addr_lo, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    rd(addr_lo, low);
    rd(addr_lo + 18'h4, high);
    value = {high, low};
  endtask
endclass
