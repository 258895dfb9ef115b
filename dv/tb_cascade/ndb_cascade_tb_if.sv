// Testbench view of one chip's cascade link ports, sized for four beams

interface ndb_link_tb_if (
    input logic clk
);
  logic         in_valid;
  logic         in_marker;
  logic [ 63:0] in_index;
  logic [383:0] in_data;
  logic         in_rec_valid;
  logic [ 31:0] in_rec;
  logic         out_valid;
  logic         out_marker;
  logic [ 63:0] out_index;
  logic [383:0] out_data;
  logic         out_rec_valid;
  logic [ 31:0] out_rec;
  logic         ret_in_valid;
  logic [ 31:0] ret_in_rec;
  logic         ret_out_valid;
  logic [ 31:0] ret_out_rec;
endinterface

// Inputs of a protocol checker driven by the testbench alone, to check its reset window
interface ndb_probe_tb_if (
    input logic clk
);
  logic        enable;
  logic        rst_n;
  logic        psel;
  logic        penable;
  logic        pready;
  logic [ 3:0] tvalid;
  logic        awvalid;
  logic        rready;
  int unsigned failures;
endinterface
