// Chain testbench: clock, resets and the flat ports of every chip
interface ndb_chain_tb_if;
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
  import ndb_regmap_pkg::AddrWidth;

  localparam int unsigned Chips = 4;
  localparam int unsigned NumElem = 16;
  localparam int unsigned NumBeam = 4;
  localparam int unsigned Entries = NumElem * StTaps;

  logic clk;

  // resets and configuration
  logic rst_n[Chips];
  logic soft_rst[Chips];
  logic outputs_live[Chips];
  adapt_cfg_t cfg[Chips];
  logic [NumBeam-1:0][1:0] pending_pages[Chips];
  cas_role_e role[Chips];
  logic [15:0] apply_lead[Chips];
  logic [15:0] timeout_merge[Chips];
  logic [15:0] timeout_hold[Chips];
  logic aligned[Chips];
  index_t offset[Chips];
  index_t index[Chips];
  logic frame[Chips];

  // engine status and outputs
  adapt_stat_t stat[Chips];
  logic update_valid[Chips];
  logic [1:0] update_beam[Chips];
  logic [Entries-1:0][2*WaWidth-1:0] update_wa[Chips];

  // snapshot descriptors
  logic snap_valid[Chips];
  logic snap_ready[Chips];
  logic snap_has_data[Chips];
  logic snap_dropped[Chips];
  logic snap_buffer[Chips];
  index_t snap_index[Chips];
  logic [NumBeam-1:0] snap_event_valid[Chips];
  ectl_t [NumBeam-1:0] snap_event_op[Chips];
  logic [NumBeam-1:0][1:0] snap_event_pages[Chips];
  logic [1:0][Entries-1:0][2*CalWidth-1:0] snap_x[Chips];
  logic [1:0] snap_release[Chips];

  // commits and trajectory records
  logic commit_valid[Chips];
  logic [1:0] commit_beam[Chips];
  logic commit_swap[Chips];
  logic [Entries-1:0][2*WeightWidth-1:0] commit_weight[Chips];
  logic [NumBeam-1:0] commit_owned[Chips];
  logic traj_valid[Chips];

  // register and window bus
  logic mem_req[Chips];
  logic mem_write[Chips];
  logic [AddrWidth-1:0] mem_addr[Chips];
  logic [31:0] mem_wdata[Chips];
  logic [3:0] mem_strb[Chips];
  logic mem_done[Chips];
  logic mem_error[Chips];
  logic [31:0] mem_rdata[Chips];

  // record words on the links
  logic cas_in_valid[Chips];
  logic [RecWidth-1:0] cas_in_rec[Chips];
  logic cas_out_valid[Chips];
  logic [RecWidth-1:0] cas_out_rec[Chips];
  logic ret_in_valid[Chips];
  logic [RecWidth-1:0] ret_in_rec[Chips];
  logic ret_out_valid[Chips];
  logic [RecWidth-1:0] ret_out_rec[Chips];

  // engine to record unit, observed
  logic contrib_valid[Chips];
  contrib_t contrib[Chips];
  logic merged_valid[Chips];
  logic merged_ready[Chips];
  contrib_t merged[Chips];
  logic decided_valid[Chips];
  update_t decided[Chips];
  logic rec_update_valid[Chips];
  update_t rec_update[Chips];
  index_t rec_update_apply[Chips];
  logic rec_update_late[Chips];

  // chain of one: the engine's record ports looped, the record unit idle
  logic loop[Chips];
  int loop_delay[Chips];

  // record unit counts
  logic seq_err[Chips];
  logic ret_seq_err[Chips];
  logic rec_drop[Chips];
  logic stale[Chips];
  logic disagree[Chips];
  logic merge_timeout[Chips];
  logic fault[Chips];
endinterface
