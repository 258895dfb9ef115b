// Record path testbench: clock and the ports of ndb_cascade_records
interface ndb_records_tb_if;
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
  import ndb_records_tb_pkg::*;

  logic clk;
  logic block_rst_n;
  logic rst_n;
  logic soft_rst;
  cas_role_e role;
  logic [15:0] apply_lead;
  logic [15:0] timeout_merge;
  logic aligned;
  index_t offset;
  index_t index;
  logic frame;
  logic in_valid;
  logic [RecWidth-1:0] in_rec;
  logic out_valid;
  logic [RecWidth-1:0] out_rec;
  logic ret_in_valid;
  logic [RecWidth-1:0] ret_in_rec;
  logic ret_out_valid;
  logic [RecWidth-1:0] ret_out_rec;
  logic contrib_valid;
  contrib_t contrib;
  logic merged_valid;
  logic merged_ready;
  contrib_t merged;
  logic decided_valid;
  update_t decided;
  logic update_valid;
  update_t update;
  index_t update_apply;
  logic update_late;
  logic [Pulses-1:0] pulse;
endinterface
