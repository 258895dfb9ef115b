// Internal register and memory-window bus from the register file to a unit
interface ndb_mem_if;
  import ndb_regmap_pkg::AddrWidth;

  logic req;  // held until done
  logic write;
  logic [AddrWidth-1:0] addr;  // byte address
  logic [31:0] wdata;
  logic [3:0] strb;
  logic done;  // one clock, ends the request
  logic error;  // with done
  logic [31:0] rdata;  // with done

  modport host(output req, write, addr, wdata, strb, input done, error, rdata);
  modport unit(input req, write, addr, wdata, strb, output done, error, rdata);
endinterface
