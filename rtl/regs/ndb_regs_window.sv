// Routing of the register file's window requests to the units' memory buses
module ndb_regs_window
  import ndb_regmap_pkg::*;
  import ndb_regs_pkg::*;
(
    input  port_e                          port,
    input  logic           [ NumPorts-1:0] req,
    input  logic                           write,
    input  logic           [AddrWidth-1:0] addr,
    input  logic           [         31:0] wdata,
    input  logic           [          3:0] strb,
    output logic                           done,
    output logic                           error,
    output logic           [         31:0] rdata,
           ndb_mem_if.host                 mem_eq,
           ndb_mem_if.host                 mem_weight,
           ndb_mem_if.host                 mem_engine,
           ndb_mem_if.host                 mem_cov,
           ndb_mem_if.host                 mem_capture
);

  // Answer of the addressed unit
  always_comb begin
    done  = 1'b0;
    error = 1'b0;
    rdata = '0;
    case (port)
      PortEq: begin
        done  = mem_eq.done;
        error = mem_eq.error;
        rdata = mem_eq.rdata;
      end
      PortWeight: begin
        done  = mem_weight.done;
        error = mem_weight.error;
        rdata = mem_weight.rdata;
      end
      PortEngine: begin
        done  = mem_engine.done;
        error = mem_engine.error;
        rdata = mem_engine.rdata;
      end
      PortCov: begin
        done  = mem_cov.done;
        error = mem_cov.error;
        rdata = mem_cov.rdata;
      end
      PortCapture: begin
        done  = mem_capture.done;
        error = mem_capture.error;
        rdata = mem_capture.rdata;
      end
      default: ;
    endcase
  end

  assign mem_eq.req        = req[PortEq];
  assign mem_weight.req    = req[PortWeight];
  assign mem_engine.req    = req[PortEngine];
  assign mem_cov.req       = req[PortCov];
  assign mem_capture.req   = req[PortCapture];

  assign mem_eq.write      = write;
  assign mem_weight.write  = write;
  assign mem_engine.write  = write;
  assign mem_cov.write     = write;
  assign mem_capture.write = write;

  assign mem_eq.addr       = addr;
  assign mem_weight.addr   = addr;
  assign mem_engine.addr   = addr;
  assign mem_cov.addr      = addr;
  assign mem_capture.addr  = addr;

  assign mem_eq.wdata      = wdata;
  assign mem_weight.wdata  = wdata;
  assign mem_engine.wdata  = wdata;
  assign mem_cov.wdata     = wdata;
  assign mem_capture.wdata = wdata;

  assign mem_eq.strb       = strb;
  assign mem_weight.strb   = strb;
  assign mem_engine.strb   = strb;
  assign mem_cov.strb      = strb;
  assign mem_capture.strb  = strb;

endmodule
