// Layout tops: one thin wrapper per unit (make pnr only)
//
// A unit laid out as the top would keep its interface ports at the
// interfaces' default widths (16 elements, 4 beams), because the flow sets
// only the top module's parameters. Each wrapper here instantiates the
// interfaces with the unit's reduced parameters, exactly as ndb_top does,
// and brings every interface signal out as a plain port of the reduced
// width. The wrappers hold no logic, only wires.
//
// Port macros: NDB_PNR_<IF>_PORTS(p, fwd, back) declares the ports of one
// interface with prefix p; fwd is the direction of the signals that flow
// from the interface's driver to its receiver, back that of the rest.
// The other macros join ports and interface signals: A``name = B``name for
// every signal of one direction (_JOIN for interfaces with one direction,
// _FWD and _BACK for the others), with A and B either "prefix_" or
// "instance.".

`define NDB_PNR_ELEM_PORTS(p, fwd, NE, NB, W) \
  fwd logic p``_valid, \
  fwd ndb_pkg::index_t p``_index, \
  fwd logic p``_frame, \
  fwd logic [ndb_pkg::SamplesPerClk-1:0][NE-1:0][2*(W)-1:0] p``_data, \
  fwd logic [ndb_pkg::SamplesPerClk-1:0][NE-1:0] p``_overrange, \
  fwd logic [ndb_pkg::SamplesPerClk-1:0][NB-1:0] p``_ev_bank, \
  fwd logic [ndb_pkg::SamplesPerClk-1:0][NB-1:0] p``_ev_engine, \
  fwd logic [ndb_pkg::SamplesPerClk-1:0] p``_ev_eq, \
  fwd logic [ndb_pkg::SamplesPerClk-1:0] p``_ev_mask, \
  fwd logic [ndb_pkg::SamplesPerClk-1:0] p``_ev_capture, \
  fwd ndb_pkg::ectl_t [NB-1:0] p``_engine_op

`define NDB_PNR_ELEM_JOIN(A, B) \
  assign A``valid = B``valid; \
  assign A``index = B``index; \
  assign A``frame = B``frame; \
  assign A``data = B``data; \
  assign A``overrange = B``overrange; \
  assign A``ev_bank = B``ev_bank; \
  assign A``ev_engine = B``ev_engine; \
  assign A``ev_eq = B``ev_eq; \
  assign A``ev_mask = B``ev_mask; \
  assign A``ev_capture = B``ev_capture; \
  assign A``engine_op = B``engine_op;

`define NDB_PNR_BEAM_PORTS(p, fwd, NB) \
  fwd logic p``_valid, \
  fwd ndb_pkg::index_t p``_index, \
  fwd logic [NB-1:0][ndb_pkg::SamplesPerClk-1:0][2*ndb_pkg::BeamWidth-1:0] p``_data, \
  fwd logic [NB-1:0][ndb_pkg::SamplesPerClk-1:0] p``_saturated, \
  fwd logic [NB-1:0][ndb_pkg::SamplesPerClk-1:0] p``_new_bank, \
  fwd logic [ndb_pkg::SamplesPerClk-1:0] p``_overrange, \
  fwd logic [ndb_pkg::SamplesPerClk-1:0] p``_ev_capture, \
  fwd logic p``_incomplete

`define NDB_PNR_BEAM_JOIN(A, B) \
  assign A``valid = B``valid; \
  assign A``index = B``index; \
  assign A``data = B``data; \
  assign A``saturated = B``saturated; \
  assign A``new_bank = B``new_bank; \
  assign A``overrange = B``overrange; \
  assign A``ev_capture = B``ev_capture; \
  assign A``incomplete = B``incomplete;

`define NDB_PNR_PART_PORTS(p, fwd, NB) \
  fwd logic p``_valid, \
  fwd ndb_pkg::index_t p``_index, \
  fwd logic p``_frame, \
  fwd logic [NB-1:0][ndb_pkg::SamplesPerClk-1:0][1:0][ndb_cascade_pkg::LinkWidth-1:0] p``_data, \
  fwd logic [NB-1:0][ndb_pkg::SamplesPerClk-1:0] p``_new_bank, \
  fwd logic [ndb_pkg::SamplesPerClk-1:0] p``_overrange, \
  fwd logic [ndb_pkg::SamplesPerClk-1:0] p``_ev_capture

`define NDB_PNR_PART_JOIN(A, B) \
  assign A``valid = B``valid; \
  assign A``index = B``index; \
  assign A``frame = B``frame; \
  assign A``data = B``data; \
  assign A``new_bank = B``new_bank; \
  assign A``overrange = B``overrange; \
  assign A``ev_capture = B``ev_capture;

`define NDB_PNR_WEIGHT_PORTS(p, fwd, NE, NB) \
  fwd logic [ndb_pkg::SamplesPerClk-1:0][NB-1:0][(NE)*ndb_pkg::StTaps-1:0][2*ndb_pkg::WeightWidth-1:0] p``_weight, \
  fwd logic [ndb_pkg::SamplesPerClk-1:0][NB-1:0] p``_new_bank

`define NDB_PNR_WEIGHT_JOIN(A, B) \
  assign A``weight = B``weight; \
  assign A``new_bank = B``new_bank;

`define NDB_PNR_COMMIT_PORTS(p, fwd, NE, NB) \
  fwd logic p``_valid, \
  fwd logic [1:0] p``_beam, \
  fwd logic p``_swap, \
  fwd logic [(NE)*ndb_pkg::StTaps-1:0][2*ndb_pkg::WeightWidth-1:0] p``_weight, \
  fwd logic [NB-1:0] p``_owned

`define NDB_PNR_COMMIT_JOIN(A, B) \
  assign A``valid = B``valid; \
  assign A``beam = B``beam; \
  assign A``swap = B``swap; \
  assign A``weight = B``weight; \
  assign A``owned = B``owned;

`define NDB_PNR_EVENT_PORTS(p, fwd, back, NE, NB) \
  fwd logic [NB-1:0] p``_bank_armed, \
  fwd ndb_pkg::index_t [NB-1:0] p``_bank_index, \
  fwd logic [NB-1:0] p``_engine_armed, \
  fwd ndb_pkg::index_t [NB-1:0] p``_engine_index, \
  fwd ndb_pkg::ectl_t [NB-1:0] p``_engine_op, \
  fwd logic p``_eq_armed, \
  fwd ndb_pkg::index_t p``_eq_index, \
  fwd logic p``_mask_armed, \
  fwd ndb_pkg::index_t p``_mask_index, \
  fwd logic [NE-1:0] p``_mask_value, \
  fwd logic p``_capture_armed, \
  fwd ndb_pkg::index_t p``_capture_index, \
  back logic [NB-1:0] p``_bank_fired, \
  back logic [NB-1:0] p``_engine_fired, \
  back logic p``_eq_fired, \
  back logic p``_mask_fired, \
  back logic p``_capture_fired, \
  back ndb_pkg::index_t p``_index

`define NDB_PNR_EVENT_FWD(A, B) \
  assign A``bank_armed = B``bank_armed; \
  assign A``bank_index = B``bank_index; \
  assign A``engine_armed = B``engine_armed; \
  assign A``engine_index = B``engine_index; \
  assign A``engine_op = B``engine_op; \
  assign A``eq_armed = B``eq_armed; \
  assign A``eq_index = B``eq_index; \
  assign A``mask_armed = B``mask_armed; \
  assign A``mask_index = B``mask_index; \
  assign A``mask_value = B``mask_value; \
  assign A``capture_armed = B``capture_armed; \
  assign A``capture_index = B``capture_index;

`define NDB_PNR_EVENT_BACK(A, B) \
  assign A``bank_fired = B``bank_fired; \
  assign A``engine_fired = B``engine_fired; \
  assign A``eq_fired = B``eq_fired; \
  assign A``mask_fired = B``mask_fired; \
  assign A``capture_fired = B``capture_fired; \
  assign A``index = B``index;

`define NDB_PNR_MEM_PORTS(p, fwd, back) \
  fwd logic p``_req, \
  fwd logic p``_write, \
  fwd logic [ndb_regmap_pkg::AddrWidth-1:0] p``_addr, \
  fwd logic [31:0] p``_wdata, \
  fwd logic [3:0] p``_strb, \
  back logic p``_done, \
  back logic p``_error, \
  back logic [31:0] p``_rdata

`define NDB_PNR_MEM_FWD(A, B) \
  assign A``req = B``req; \
  assign A``write = B``write; \
  assign A``addr = B``addr; \
  assign A``wdata = B``wdata; \
  assign A``strb = B``strb;

`define NDB_PNR_MEM_BACK(A, B) \
  assign A``done = B``done; \
  assign A``error = B``error; \
  assign A``rdata = B``rdata;

`define NDB_PNR_PLAYBACK_PORTS(p, fwd, back, NE) \
  fwd logic p``_active, \
  fwd logic [ndb_pkg::SamplesPerClk-1:0][NE-1:0][2*ndb_pkg::RawWidth-1:0] p``_data, \
  back logic p``_take

`define NDB_PNR_PLAYBACK_FWD(A, B) \
  assign A``active = B``active; \
  assign A``data = B``data;

`define NDB_PNR_PLAYBACK_BACK(A, B) \
  assign A``take = B``take;

`define NDB_PNR_SNAP_PORTS(p, fwd, back, NE, NB) \
  fwd logic p``_valid, \
  fwd logic p``_has_data, \
  fwd logic p``_dropped, \
  fwd logic p``_buffer, \
  fwd ndb_pkg::index_t p``_index, \
  fwd logic [NB-1:0] p``_event_valid, \
  fwd ndb_pkg::ectl_t [NB-1:0] p``_event_op, \
  fwd logic [NB-1:0][1:0] p``_event_pages, \
  fwd logic [1:0][(NE)*ndb_pkg::StTaps-1:0][2*ndb_pkg::CalWidth-1:0] p``_x, \
  back logic p``_ready, \
  back logic [1:0] p``_release_buffer

`define NDB_PNR_SNAP_FWD(A, B) \
  assign A``valid = B``valid; \
  assign A``has_data = B``has_data; \
  assign A``dropped = B``dropped; \
  assign A``buffer = B``buffer; \
  assign A``index = B``index; \
  assign A``event_valid = B``event_valid; \
  assign A``event_op = B``event_op; \
  assign A``event_pages = B``event_pages; \
  assign A``x = B``x;

`define NDB_PNR_SNAP_BACK(A, B) \
  assign A``ready = B``ready; \
  assign A``release_buffer = B``release_buffer;

`define NDB_PNR_TRAJ_PORTS(p, fwd, NE) \
  fwd logic p``_valid, \
  fwd logic [1:0] p``_beam, \
  fwd logic [31:0] p``_update_count, \
  fwd ndb_pkg::index_t p``_index, \
  fwd logic [(NE)*ndb_pkg::StTaps-1:0][2*ndb_pkg::WeightWidth-1:0] p``_weight

`define NDB_PNR_TRAJ_JOIN(A, B) \
  assign A``valid = B``valid; \
  assign A``beam = B``beam; \
  assign A``update_count = B``update_count; \
  assign A``index = B``index; \
  assign A``weight = B``weight;

// Beam output: AXI4-Stream masters
module ndb_pnr_beam_out
  import ndb_pkg::*;
#(
    parameter int unsigned NumBeam = 4
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    `NDB_PNR_BEAM_PORTS(in, input, NumBeam),
    output logic [NumBeam*64-1:0] m_axis_tdata,
    output logic [NumBeam-1:0] m_axis_tvalid,
    input logic [NumBeam-1:0] m_axis_tready,
    output logic [NumBeam*TuserWidth-1:0] m_axis_tuser,
    output logic [NumBeam-1:0] drop,
    output logic [NumBeam-1:0][1:0] saturated
);
  ndb_beam_if #(.NumBeam(NumBeam)) in ();
  `NDB_PNR_BEAM_JOIN(in., in_)

  ndb_beam_out #(.NumBeam(NumBeam)) u_unit (.*);
endmodule

// Event scheduler
module ndb_pnr_schedule #(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input ndb_pkg::sched_cfg_t cfg,
    output ndb_pkg::sched_stat_t stat,
    `NDB_PNR_EVENT_PORTS(events, output, input, NumElem, NumBeam)
);
  ndb_event_if #(.NumElem(NumElem), .NumBeam(NumBeam)) events ();
  `NDB_PNR_EVENT_FWD(events_, events.)
  `NDB_PNR_EVENT_BACK(events., events_)

  ndb_schedule #(.NumElem(NumElem), .NumBeam(NumBeam)) u_unit (.*);
endmodule

// Register block
module ndb_pnr_regs
  import ndb_pkg::*;
  import ndb_regmap_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [AddrWidth-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,
    output logic soft_rst,
    output ingest_cfg_t ingest_cfg,
    input ingest_stat_t ingest_stat,
    output beam_cfg_t beam_cfg,
    input beam_stat_t beam_stat,
    output sched_cfg_t sched_cfg,
    input sched_stat_t sched_stat,
    output adapt_cfg_t adapt_cfg,
    input adapt_stat_t adapt_stat,
    output cov_cfg_t cov_cfg,
    input cov_stat_t cov_stat,
    output cap_cfg_t cap_cfg,
    input cap_stat_t cap_stat,
    output ndb_cascade_pkg::cas_cfg_t cas_cfg,
    input ndb_cascade_pkg::cas_stat_t cas_stat,
    `NDB_PNR_MEM_PORTS(mem_eq, output, input),
    `NDB_PNR_MEM_PORTS(mem_weight, output, input),
    `NDB_PNR_MEM_PORTS(mem_engine, output, input),
    `NDB_PNR_MEM_PORTS(mem_cov, output, input),
    `NDB_PNR_MEM_PORTS(mem_capture, output, input),
    output logic irq
);
  ndb_mem_if mem_eq ();
  ndb_mem_if mem_weight ();
  ndb_mem_if mem_engine ();
  ndb_mem_if mem_cov ();
  ndb_mem_if mem_capture ();
  `NDB_PNR_MEM_FWD(mem_eq_, mem_eq.)
  `NDB_PNR_MEM_BACK(mem_eq., mem_eq_)
  `NDB_PNR_MEM_FWD(mem_weight_, mem_weight.)
  `NDB_PNR_MEM_BACK(mem_weight., mem_weight_)
  `NDB_PNR_MEM_FWD(mem_engine_, mem_engine.)
  `NDB_PNR_MEM_BACK(mem_engine., mem_engine_)
  `NDB_PNR_MEM_FWD(mem_cov_, mem_cov.)
  `NDB_PNR_MEM_BACK(mem_cov., mem_cov_)
  `NDB_PNR_MEM_FWD(mem_capture_, mem_capture.)
  `NDB_PNR_MEM_BACK(mem_capture., mem_capture_)

  ndb_regs #(.NumElem(NumElem), .NumBeam(NumBeam)) u_unit (.*);
endmodule

// Ingest
module ndb_pnr_ingest #(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic [NumElem*48-1:0] lane_data,
    input logic [NumElem-1:0] lane_valid,
    input logic [NumElem-1:0] lane_marker,
    input logic frame_pulse,
    input ndb_pkg::ingest_cfg_t cfg,
    output ndb_pkg::ingest_stat_t stat,
    `NDB_PNR_EVENT_PORTS(events, input, output, NumElem, NumBeam),
    `NDB_PNR_PLAYBACK_PORTS(playback, input, output, NumElem),
    `NDB_PNR_ELEM_PORTS(out, output, NumElem, NumBeam, ndb_pkg::RawWidth)
);
  ndb_event_if #(.NumElem(NumElem), .NumBeam(NumBeam)) events ();
  ndb_playback_if #(.NumElem(NumElem)) playback ();
  ndb_elem_if #(.NumElem(NumElem), .NumBeam(NumBeam), .Width(ndb_pkg::RawWidth)) out ();
  `NDB_PNR_EVENT_FWD(events., events_)
  `NDB_PNR_EVENT_BACK(events_, events.)
  `NDB_PNR_PLAYBACK_FWD(playback., playback_)
  `NDB_PNR_PLAYBACK_BACK(playback_, playback.)
  `NDB_PNR_ELEM_JOIN(out_, out.)

  ndb_ingest #(.NumElem(NumElem), .NumBeam(NumBeam)) u_unit (.*);
endmodule

// Weight banks
module ndb_pnr_weight_bank
  import ndb_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
) (
    input logic clk,
    input logic rst_async_n,
    input logic rst_sync_n,
    `NDB_PNR_ELEM_PORTS(in, input, NumElem, NumBeam, CalWidth),
    `NDB_PNR_WEIGHT_PORTS(weights, output, NumElem, NumBeam),
    `NDB_PNR_COMMIT_PORTS(commit, input, NumElem, NumBeam),
    `NDB_PNR_MEM_PORTS(mem, input, output),
    output logic [NumBeam-1:0] commit_swapped
);
  ndb_elem_if #(.NumElem(NumElem), .NumBeam(NumBeam), .Width(CalWidth)) in ();
  ndb_weight_if #(.NumElem(NumElem), .NumBeam(NumBeam)) weights ();
  ndb_commit_if #(.NumElem(NumElem), .NumBeam(NumBeam)) commit ();
  ndb_mem_if mem ();
  `NDB_PNR_ELEM_JOIN(in., in_)
  `NDB_PNR_WEIGHT_JOIN(weights_, weights.)
  `NDB_PNR_COMMIT_JOIN(commit., commit_)
  `NDB_PNR_MEM_FWD(mem., mem_)
  `NDB_PNR_MEM_BACK(mem_, mem.)

  ndb_weight_bank #(.NumElem(NumElem), .NumBeam(NumBeam)) u_unit (.*);
endmodule

// Snapshot former
module ndb_pnr_snapshot
  import ndb_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic cascade,
    `NDB_PNR_ELEM_PORTS(in, input, NumElem, NumBeam, CalWidth),
    input adapt_cfg_t cfg,
    output logic drop,
    output logic drop_lost,
    `NDB_PNR_SNAP_PORTS(snap, output, input, NumElem, NumBeam),
    output logic [NumBeam-1:0][1:0] pending_pages
);
  ndb_elem_if #(.NumElem(NumElem), .NumBeam(NumBeam), .Width(CalWidth)) in ();
  ndb_snap_if #(.NumElem(NumElem), .NumBeam(NumBeam)) snap ();
  `NDB_PNR_ELEM_JOIN(in., in_)
  `NDB_PNR_SNAP_FWD(snap_, snap.)
  `NDB_PNR_SNAP_BACK(snap., snap_)

  ndb_snapshot #(.NumElem(NumElem), .NumBeam(NumBeam)) u_unit (.*);
endmodule

// Capture and playback
module ndb_pnr_capture
  import ndb_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4,
    parameter int unsigned CapRows = 256,
    parameter int unsigned CapCols = 16
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    `NDB_PNR_ELEM_PORTS(raw, input, NumElem, NumBeam, RawWidth),
    `NDB_PNR_ELEM_PORTS(cal, input, NumElem, NumBeam, CalWidth),
    `NDB_PNR_BEAM_PORTS(beams, input, NumBeam),
    `NDB_PNR_TRAJ_PORTS(traj, input, NumElem),
    input cap_cfg_t cfg,
    output cap_stat_t stat,
    `NDB_PNR_MEM_PORTS(mem, input, output),
    `NDB_PNR_PLAYBACK_PORTS(playback, output, input, NumElem),
    output logic soft_rst_ready,
    output logic [3:0] m_axi_awid,
    output logic [63:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic [3:0] m_axi_awqos,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [127:0] m_axi_wdata,
    output logic [15:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [3:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    output logic [3:0] m_axi_arid,
    output logic [63:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic [3:0] m_axi_arqos,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [3:0] m_axi_rid,
    input logic [127:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready
);
  ndb_elem_if #(.NumElem(NumElem), .NumBeam(NumBeam), .Width(RawWidth)) raw ();
  ndb_elem_if #(.NumElem(NumElem), .NumBeam(NumBeam), .Width(CalWidth)) cal ();
  ndb_beam_if #(.NumBeam(NumBeam)) beams ();
  ndb_traj_if #(.NumElem(NumElem), .NumBeam(NumBeam)) traj ();
  ndb_mem_if mem ();
  ndb_playback_if #(.NumElem(NumElem)) playback ();
  `NDB_PNR_ELEM_JOIN(raw., raw_)
  `NDB_PNR_ELEM_JOIN(cal., cal_)
  `NDB_PNR_BEAM_JOIN(beams., beams_)
  `NDB_PNR_TRAJ_JOIN(traj., traj_)
  `NDB_PNR_MEM_FWD(mem., mem_)
  `NDB_PNR_MEM_BACK(mem_, mem.)
  `NDB_PNR_PLAYBACK_FWD(playback_, playback.)
  `NDB_PNR_PLAYBACK_BACK(playback., playback_)

  ndb_capture #(
      .NumElem(NumElem),
      .NumBeam(NumBeam),
      .CapRows(CapRows),
      .CapCols(CapCols)
  ) u_unit (.*);
endmodule

// Covariance
module ndb_pnr_covariance
  import ndb_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
) (
    input logic clk,
    input logic rst_async_n,
    input logic rst_sync_n,
    input logic soft_rst_early,
    `NDB_PNR_ELEM_PORTS(raw, input, NumElem, NumBeam, RawWidth),
    `NDB_PNR_ELEM_PORTS(cal, input, NumElem, NumBeam, CalWidth),
    input cov_cfg_t cfg,
    output cov_stat_t stat,
    `NDB_PNR_MEM_PORTS(mem, input, output)
);
  ndb_elem_if #(.NumElem(NumElem), .NumBeam(NumBeam), .Width(RawWidth)) raw ();
  ndb_elem_if #(.NumElem(NumElem), .NumBeam(NumBeam), .Width(CalWidth)) cal ();
  ndb_mem_if mem ();
  `NDB_PNR_ELEM_JOIN(raw., raw_)
  `NDB_PNR_ELEM_JOIN(cal., cal_)
  `NDB_PNR_MEM_FWD(mem., mem_)
  `NDB_PNR_MEM_BACK(mem_, mem.)

  ndb_covariance #(.NumElem(NumElem)) u_unit (.*);
endmodule

// Channel equalizer
module ndb_pnr_equalizer
  import ndb_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4,
    parameter int unsigned Taps = EqTaps
) (
    input logic clk,
    input logic rst_async_n,
    input logic rst_sync_n,
    input logic soft_rst_early,
    `NDB_PNR_ELEM_PORTS(in, input, NumElem, NumBeam, RawWidth),
    `NDB_PNR_ELEM_PORTS(out, output, NumElem, NumBeam, CalWidth),
    `NDB_PNR_MEM_PORTS(mem, input, output),
    output logic saturated
);
  ndb_elem_if #(.NumElem(NumElem), .NumBeam(NumBeam), .Width(RawWidth)) in ();
  ndb_elem_if #(.NumElem(NumElem), .NumBeam(NumBeam), .Width(CalWidth)) out ();
  ndb_mem_if mem ();
  `NDB_PNR_ELEM_JOIN(in., in_)
  `NDB_PNR_ELEM_JOIN(out_, out.)
  `NDB_PNR_MEM_FWD(mem., mem_)
  `NDB_PNR_MEM_BACK(mem_, mem.)

  ndb_equalizer #(
      .NumElem(NumElem),
      .NumBeam(NumBeam),
      .Taps(Taps)
  ) u_unit (.*);
endmodule

// Beam combiner
module ndb_pnr_combiner
  import ndb_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4,
    parameter int unsigned Taps = StTaps
) (
    input logic clk,
    input logic rst_async_n,
    input logic rst_sync_n,
    input logic soft_rst_early,
    `NDB_PNR_ELEM_PORTS(in, input, NumElem, NumBeam, CalWidth),
    `NDB_PNR_WEIGHT_PORTS(weights, input, NumElem, NumBeam),
    input logic [NumBeam-1:0][BeamShiftWidth-1:0] shift,
    `NDB_PNR_PART_PORTS(out, output, NumBeam)
);
  ndb_elem_if #(.NumElem(NumElem), .NumBeam(NumBeam), .Width(CalWidth)) in ();
  ndb_weight_if #(.NumElem(NumElem), .NumBeam(NumBeam)) weights ();
  ndb_part_if #(.NumBeam(NumBeam)) out ();
  `NDB_PNR_ELEM_JOIN(in., in_)
  `NDB_PNR_WEIGHT_JOIN(weights., weights_)
  `NDB_PNR_PART_JOIN(out_, out.)

  ndb_combiner #(
      .NumElem(NumElem),
      .NumBeam(NumBeam),
      .Taps(Taps)
  ) u_unit (.*);
endmodule

// Multi-chip cascade without its record path: the alignment delay, link
// receive, elastic buffer and adder of ndb_cascade, wired as there. The role
// decode, the frame gate of the receiver and the zeroing of the link outputs
// in reset stay in ndb_cascade and come in as ports or leave ungated.
module ndb_pnr_cascade
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumBeam = 4,
    localparam int unsigned LinkDataWidth = NumBeam * SamplesPerClk * 2 * LinkWidth,
    localparam int unsigned KeyWidth = LagWidth,
    localparam int unsigned ElasticDepth = 8
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic soft_rst_early,
    input cas_role_e role,
    input logic receives,
    input logic [LagWidth-1:0] cas_lag,
    input logic early_frame,
    input logic local_frame,
    `NDB_PNR_PART_PORTS(part, input, NumBeam),
    `NDB_PNR_BEAM_PORTS(out, output, NumBeam),
    input logic cas_in_valid,
    input logic cas_in_marker,
    input logic [IndexWidth-1:0] cas_in_index,
    input logic [LinkDataWidth-1:0] cas_in_data,
    output logic tx_valid,
    output logic tx_marker,
    output index_t tx_index,
    output logic [LinkDataWidth-1:0] tx_data,
    output logic aligned,
    output logic aligned_now,
    output index_t offset,
    output logic [LagMeasWidth-1:0] lag,
    output logic lag_valid,
    output logic align_done,
    output logic late,
    output logic index_err,
    output logic marker_lost,
    output logic missing,
    output logic incomplete
);
  typedef logic [NumBeam-1:0][SamplesPerClk-1:0][1:0][LinkWidth-1:0] link_beat_t;

  ndb_part_if #(.NumBeam(NumBeam)) part ();
  ndb_beam_if #(.NumBeam(NumBeam)) out ();
  `NDB_PNR_PART_JOIN(part., part_)
  `NDB_PNR_BEAM_JOIN(out_, out.)

  // Alignment delay
  logic local_valid;
  index_t local_index;
  logic delayed_frame;
  link_beat_t local_data;
  logic [NumBeam-1:0][SamplesPerClk-1:0] local_new_bank;
  logic [SamplesPerClk-1:0] local_overrange;
  logic [SamplesPerClk-1:0] local_ev_capture;
  logic [NumBeam-1:0] flushed_new_bank;

  ndb_cascade_delay #(
      .NumBeam(NumBeam)
  ) u_delay (
      .clk             (clk),
      .rst_n           (rst_n),
      .soft_rst        (soft_rst),
      .enable          (receives),
      .lag             (cas_lag),
      .in              (part),
      .out_valid       (local_valid),
      .out_index       (local_index),
      .out_frame       (delayed_frame),
      .out_data        (local_data),
      .out_new_bank    (local_new_bank),
      .out_overrange   (local_overrange),
      .out_ev_capture  (local_ev_capture),
      .flushed_new_bank(flushed_new_bank)
  );

  // Link receive and elastic buffer
  logic write;
  logic [KeyWidth-1:0] write_key;
  link_beat_t write_data;
  logic [KeyWidth-1:0] read_key;
  logic read_hit;
  link_beat_t read_data;
  logic armed;

  ndb_cascade_rx #(
      .NumBeam (NumBeam),
      .KeyWidth(KeyWidth)
  ) u_rx (
      .clk        (clk),
      .rst_n      (rst_n),
      .soft_rst   (soft_rst),
      .enable     (receives),
      .cas_lag    (cas_lag),
      .link_valid (cas_in_valid),
      .link_marker(cas_in_marker),
      .link_index (cas_in_index),
      .link_data  (cas_in_data),
      .local_index(part.index),
      .local_frame(local_frame),
      .early_frame(early_frame),
      .write      (write),
      .write_key  (write_key),
      .write_data (write_data),
      .aligned    (aligned),
      .aligned_now(aligned_now),
      .armed      (armed),
      .offset     (offset),
      .lag        (lag),
      .lag_valid  (lag_valid),
      .align_done (align_done),
      .late       (late),
      .index_err  (index_err),
      .marker_lost(marker_lost)
  );

  ndb_cascade_elastic #(
      .NumBeam (NumBeam),
      .Depth   (ElasticDepth),
      .KeyWidth(KeyWidth)
  ) u_elastic (
      .clk       (clk),
      .rst_n     (rst_n),
      .soft_rst  (soft_rst),
      .write     (write),
      .write_key (write_key),
      .write_data(write_data),
      .read_key  (read_key),
      .read_hit  (read_hit),
      .read_data (read_data)
  );

  // Adder and link transmit
  ndb_cascade_sum #(
      .NumBeam (NumBeam),
      .KeyWidth(KeyWidth)
  ) u_sum (
      .clk             (clk),
      .rst_n           (rst_n),
      .soft_rst        (soft_rst),
      .soft_rst_early  (soft_rst_early),
      .role            (role),
      .own             (part),
      .local_valid     (local_valid),
      .local_index     (local_index),
      .local_frame     (delayed_frame),
      .local_data      (local_data),
      .local_new_bank  (local_new_bank),
      .local_overrange (local_overrange),
      .local_ev_capture(local_ev_capture),
      .flushed_new_bank(flushed_new_bank),
      .read_key        (read_key),
      .read_hit        (read_hit),
      .armed           (armed),
      .read_data       (read_data),
      .tx_valid        (tx_valid),
      .tx_marker       (tx_marker),
      .tx_index        (tx_index),
      .tx_data         (tx_data),
      .out             (out),
      .missing         (missing),
      .incomplete      (incomplete)
  );
endmodule

// Cascade record merge, laid out on its own
module ndb_pnr_cascade_merge
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned Depth = RecFifoDepth,
    localparam int unsigned AgeWidth = 16,
    localparam int unsigned FillWidth = $clog2(Depth) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic alone,
    input logic [AgeWidth-1:0] timeout,
    input logic own_push,
    input contrib_t own_rec,
    input logic up_push,
    input contrib_t up_rec,
    output logic out_valid,
    input logic out_ready,
    output contrib_t out,
    output logic own_drop,
    output logic up_drop,
    output logic stale,
    output logic disagree,
    output logic merge_timeout,
    output logic [FillWidth-1:0] own_fill,
    output logic [FillWidth-1:0] up_fill
);
  ndb_cascade_merge #(.Depth(Depth)) u_unit (.*);
endmodule

// Cascade record receive and transmit of the partial-sum link and the return
// link, side by side as in ndb_cascade_records, without the merge between them
module ndb_pnr_cascade_records
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumBeam = 4,
    localparam int unsigned PosWidth = $clog2(ContribWords)
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic soft_rst_early,
    input logic rx_check,
    input logic rx_take,
    input logic [RecPayloadWidth-1:0] rx_adjust,
    input logic rx_in_valid,
    input logic [RecWidth-1:0] rx_in_rec,
    output logic rx_seq_err,
    output logic [1:0] rx_drops,
    output logic rx_taken,
    output logic [PosWidth-1:0] rx_position,
    output logic rx_done,
    output logic [ContribWords-1:0][RecPayloadWidth-1:0] rx_words,
    input logic tx_enable,
    input logic tx_load,
    input logic [ContribWords-1:0][RecPayloadWidth-1:0] tx_words,
    input logic tx_pass_valid,
    input logic [RecWidth-1:0] tx_pass_rec,
    output logic tx_ready,
    output logic tx_out_valid,
    output logic [RecWidth-1:0] tx_out_rec,
    input cas_role_e role,
    input logic take,
    input logic send,
    input logic [15:0] apply_lead,
    input rec_index_t offset,
    input index_t index,
    input logic ret_in_valid,
    input logic [RecWidth-1:0] ret_in_rec,
    output logic ret_out_valid,
    output logic [RecWidth-1:0] ret_out_rec,
    input logic decided_valid,
    input update_t decided,
    output logic update_valid,
    output update_t update,
    output index_t update_apply,
    output logic update_late,
    output logic seq_err,
    output logic [2:0] drops
);
  ndb_cascade_rec_rx #(
      .Words(ContribWords)
  ) u_down_rx (
      .clk     (clk),
      .rst_n   (rst_n),
      .soft_rst(soft_rst),
      .check   (rx_check),
      .take    (rx_take),
      .adjust  (rx_adjust),
      .in_valid(rx_in_valid),
      .in_rec  (rx_in_rec),
      .seq_err (rx_seq_err),
      .drops   (rx_drops),
      .taken   (rx_taken),
      .position(rx_position),
      .done    (rx_done),
      .words   (rx_words)
  );

  ndb_cascade_rec_tx #(
      .Words(ContribWords)
  ) u_down_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .soft_rst      (soft_rst),
      .soft_rst_early(soft_rst_early),
      .enable        (tx_enable),
      .load          (tx_load),
      .words         (tx_words),
      .pass_valid    (tx_pass_valid),
      .pass_rec      (tx_pass_rec),
      .ready         (tx_ready),
      .out_valid     (tx_out_valid),
      .out_rec       (tx_out_rec)
  );

  ndb_cascade_ret #(.NumBeam(NumBeam)) u_ret (.*);
endmodule

// Engine pass sequencer, laid out on its own
module ndb_pnr_engine_seq
  import ndb_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic cascade,
    input adapt_cfg_t cfg,
    `NDB_PNR_SNAP_PORTS(snap, input, output, NumElem, NumBeam),
    output logic rd_en,
    output logic [1:0] rd_beam,
    output logic rd_page,
    output logic [5:0] rd_word,
    input logic [NumElem*StTaps-1:0][2*CoefWidth-1:0] rd_data,
    output logic page_valid,
    output logic [1:0] page_beam,
    output logic [$clog2(PageWords)-1:0] page_word_index,
    output logic page_first,
    output logic page_last,
    output logic page_do_commit,
    output logic page_swap_now,
    output logic [NumElem*StTaps-1:0][2*CoefWidth-1:0] page_word,
    output cplx24_t page_wa,
    input logic commit_done,
    input logic [1:0] commit_done_beam,
    input logic commit_done_guard,
    input logic commit_idle,
    output logic [NumBeam-1:0] frozen,
    output logic [NumBeam-1:0] page_sel,
    output logic [NumBeam-1:0] tripped,
    output logic [NumBeam-1:0] acquiring,
    output logic [NumBeam-1:0][1:0] page_held,
    output logic [NumBeam-1:0] trip_pulse,
    output index_t [NumBeam-1:0] pass_index,
    output logic [NumBeam-1:0][31:0] pass_count,
    output logic mac_in_valid,
    output logic mac_in_first,
    output logic mac_in_last,
    output logic mac_in_slot,
    output logic [5:0] mac_in_word,
    output cplx24_t mac_in_wa,
    output logic [NumElem*StTaps-1:0][2*CoefWidth-1:0] mac_in_word_data,
    output logic [NumElem*StTaps-1:0][2*CalWidth-1:0] mac_in_sample,
    output logic tail_ctx_write,
    output logic tail_ctx_slot,
    output logic [1:0] tail_ctx_beam,
    output logic [5:0] tail_ctx_num_aux,
    output logic [3:0] tail_ctx_mu,
    output logic [4:0] tail_ctx_leak,
    output logic [3:0] tail_ctx_smooth,
    output logic tail_ctx_reload,
    output logic [31:0] tail_ctx_delta,
    output logic [31:0] tail_ctx_guard,
    output logic [1:0] tail_rd_beam,
    output logic [5:0] tail_rd_entry,
    input cplx24_t tail_rd_wa,
    output logic [NumBeam-1:0] tail_clear_wa,
    input logic [1:0] tail_slot_release,
    input logic tail_done_valid,
    input logic [1:0] tail_done_beam,
    input logic tail_done_trip,
    output logic rec_push,
    output ndb_adapt_pkg::rec_kind_e rec_kind,
    output logic [1:0] rec_beam,
    output logic [27:0] rec_snap,
    output logic [7:0] rec_applied,
    output logic rec_frozen,
    input logic rec_ready,
    input logic [NumBeam-1:0] hold_release,
    input logic [NumBeam-1:0] hold_applied,
    input logic [NumBeam-1:0] hold_trip,
    input logic dec_taken,
    input logic [1:0] dec_beam,
    input logic dec_step,
    output logic [NumBeam-1:0] dec_reload,
    output logic [NumBeam-1:0] dec_commit_due,
    output logic [NumBeam-1:0] dec_acquiring
);
  ndb_snap_if #(.NumElem(NumElem), .NumBeam(NumBeam)) snap ();
  ndb_page_if #(.NumElem(NumElem), .NumBeam(NumBeam)) page ();
  `NDB_PNR_SNAP_FWD(snap., snap_)
  `NDB_PNR_SNAP_BACK(snap_, snap.)
  assign page_valid = page.valid;
  assign page_beam = page.beam;
  assign page_word_index = page.word_index;
  assign page_first = page.first;
  assign page_last = page.last;
  assign page_do_commit = page.do_commit;
  assign page_swap_now = page.swap_now;
  assign page_word = page.word;
  assign page_wa = page.wa;

  ndb_adapt_seq #(.NumElem(NumElem), .NumBeam(NumBeam)) u_unit (.*);
endmodule

// Engine constraint store, laid out on its own
module ndb_pnr_engine_cstore
  import ndb_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
) (
    input logic clk,
    input logic rst_n,
    `NDB_PNR_MEM_PORTS(mem, input, output),
    input logic rd_en,
    input logic [1:0] rd_beam,
    input logic rd_page,
    input logic [5:0] rd_word,
    output logic [NumElem*StTaps-1:0][2*CoefWidth-1:0] rd_data,
    input logic [NumBeam-1:0][1:0] page_lock
);
  ndb_mem_if mem ();
  `NDB_PNR_MEM_FWD(mem., mem_)
  `NDB_PNR_MEM_BACK(mem_, mem.)

  ndb_cstore #(.NumElem(NumElem), .NumBeam(NumBeam)) u_unit (.*);
endmodule

// Engine MAC array, laid out on its own
module ndb_pnr_engine_mac
  import ndb_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned Lanes = NumElem * StTaps
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic in_valid,
    input logic in_first,
    input logic in_last,
    input logic in_slot,
    input logic [5:0] in_word,
    input cplx24_t in_wa,
    input logic [NumElem*StTaps-1:0][2*CoefWidth-1:0] in_word_data,
    input logic [NumElem*StTaps-1:0][2*CalWidth-1:0] in_sample,
    output logic out_valid,
    output logic out_first,
    output logic out_last,
    output logic out_slot,
    output logic [5:0] out_word,
    output cplx24_t out_value,
    output cplx24_t out_wa
);
  ndb_adapt_mac #(
      .NumElem(NumElem),
      .Lanes  (Lanes)
  ) u_unit (.*);
endmodule

// Engine commit path, laid out on its own
module ndb_pnr_engine_commit
  import ndb_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4,
    parameter int unsigned Lanes = NumElem * StTaps
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic page_valid,
    input logic [1:0] page_beam,
    input logic [$clog2(PageWords)-1:0] page_word_index,
    input logic page_first,
    input logic page_last,
    input logic page_do_commit,
    input logic page_swap_now,
    input logic [NumElem*StTaps-1:0][2*CoefWidth-1:0] page_word,
    input cplx24_t page_wa,
    input logic [NumBeam-1:0] auto_swap,
    input logic [NumBeam-1:0] owned,
    `NDB_PNR_COMMIT_PORTS(commit, output, NumElem, NumBeam),
    output logic done_valid,
    output logic [1:0] done_beam,
    output logic done_commit,
    output logic done_guard,
    output logic idle
);
  ndb_page_if #(.NumElem(NumElem), .NumBeam(NumBeam)) page ();
  ndb_commit_if #(.NumElem(NumElem), .NumBeam(NumBeam)) commit ();
  assign page.valid = page_valid;
  assign page.beam = page_beam;
  assign page.word_index = page_word_index;
  assign page.first = page_first;
  assign page.last = page_last;
  assign page.do_commit = page_do_commit;
  assign page.swap_now = page_swap_now;
  assign page.word = page_word;
  assign page.wa = page_wa;
  `NDB_PNR_COMMIT_JOIN(commit_, commit.)

  ndb_commit #(
      .NumElem(NumElem),
      .NumBeam(NumBeam),
      .Lanes  (Lanes)
  ) u_unit (.*);
endmodule

// Engine wa update stage without its products and rounding, laid out on its own
module ndb_pnr_engine_update
  import ndb_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic rst_async_n,
    input logic rst_sync_n,
    input logic soft_rst_early,
    input logic cascade,
    input logic result_valid,
    input logic result_slot,
    input cplx24_t result_in_gain,
    input logic [5:0] result_in_exp,
    input logic [4:0] result_in_leak,
    input logic [1:0][1:0] slot_beam,
    input logic [1:0][5:0] slot_num_aux,
    input logic [1:0][4:0] slot_leak,
    input logic [1:0][31:0] slot_guard,
    input logic [NumBeam-1:0] trip_valid,
    input logic [NumBeam-1:0] trip_counted,
    output logic mul_slot,
    output logic [5:0] mul_entry,
    output cplx24_t mul_u1_wa,
    output cplx24_t mul_u1_gain,
    output logic [4:0] mul_u1_leak,
    output logic [4:0] mul_u2_leak,
    output logic [5:0] mul_u4_exp,
    output logic [5:0] mul_u5_exp,
    output logic [5:0] mul_u6_exp,
    input cplx24_t mul_new_wa,
    input logic [1:0] rd_beam,
    input logic [5:0] rd_entry,
    output cplx24_t rd_wa,
    input logic [NumBeam-1:0] clear_wa,
    output logic [1:0] slot_release,
    output logic done_valid,
    output logic [1:0] done_beam,
    output logic done_trip,
    output logic update_valid,
    output logic [1:0] update_beam,
    output logic [NumElem*StTaps-1:0][2*WaWidth-1:0] update_wa
);
  ndb_adapt_update #(.NumElem(NumElem), .NumBeam(NumBeam)) u_unit (.*);
endmodule

// Engine wa update stage's products and rounding, laid out on its own
module ndb_pnr_engine_update_mul
  import ndb_pkg::*;
#(
    parameter int unsigned NumElem = 16
) (
    input logic clk,
    input cplx24_t [1:0][NumElem*StTaps-2:0] ubuf,
    input logic slot,
    input logic [5:0] entry,
    input cplx24_t u1_wa,
    input cplx24_t u1_gain,
    input logic [4:0] u1_leak,
    input logic [4:0] u2_leak,
    input logic [5:0] u4_exp,
    input logic [5:0] u5_exp,
    input logic [5:0] u6_exp,
    output cplx24_t new_wa
);
  ndb_adapt_update_mul #(.NumElem(NumElem)) u_unit (.*);
endmodule

// Engine tail's stream store and pass sums, laid out on its own
module ndb_pnr_engine_sums
  import ndb_pkg::*;
#(
    parameter int unsigned NumElem = 16
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic st_valid,
    input logic st_first,
    input logic st_last,
    input logic st_slot,
    input logic [5:0] st_word,
    input cplx24_t st_value,
    input cplx24_t st_wa,
    output cplx24_t [1:0][NumElem*StTaps-2:0] ubuf,
    output cplx24_t [1:0] d_hold,
    output logic launch,
    output logic launch_slot,
    output logic signed [55:0] sum_a_re,
    output logic signed [55:0] sum_a_im
);
  ndb_adapt_sums #(.NumElem(NumElem)) u_unit (.*);
endmodule

// Engine tail's start norm, laid out on its own
module ndb_pnr_engine_norm
  import ndb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic st_valid,
    input logic st_first,
    input cplx24_t st_wa,
    output logic [55:0] sum_n
);
  ndb_adapt_norm u_unit (.*);
endmodule

// Engine tail's step stage, laid out on its own
module ndb_pnr_engine_step
  import ndb_pkg::*;
#(
    parameter int unsigned NumBeam = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic cascade,
    input logic ctx_write,
    input logic ctx_slot,
    input logic [1:0] ctx_beam,
    input logic [5:0] ctx_num_aux,
    input logic [3:0] ctx_mu,
    input logic [4:0] ctx_leak,
    input logic [3:0] ctx_smooth,
    input logic ctx_reload,
    input logic [31:0] ctx_delta,
    input logic [31:0] ctx_guard,
    output logic [1:0][1:0] slot_beam,
    output logic [1:0][5:0] slot_num_aux,
    output logic [1:0][4:0] slot_leak,
    output logic [1:0][31:0] slot_guard,
    input logic st_valid,
    input logic st_first,
    input cplx24_t st_value,
    input logic launch,
    input logic launch_slot,
    input logic signed [55:0] sum_a_re,
    input logic signed [55:0] sum_a_im,
    input logic [55:0] sum_n,
    input cplx24_t [1:0] d_hold,
    output logic con_valid,
    output logic signed [27:0] con_e_re,
    output logic signed [27:0] con_e_im,
    output logic [55:0] con_q,
    output logic [55:0] con_norm,
    input logic dec_valid,
    input logic [1:0] dec_beam,
    input logic signed [27:0] dec_e_re,
    input logic signed [27:0] dec_e_im,
    input logic [55:0] dec_q,
    input logic [3:0] dec_mu,
    input logic [3:0] dec_smooth,
    input logic dec_reload,
    input logic [31:0] dec_delta,
    output logic recip_valid,
    output logic [23:0] recip_mantissa,
    output logic [2*WaWidth+6:0] recip_side,
    input logic r_valid,
    input logic [23:0] r_recip,
    input logic [2*WaWidth+6:0] r_side,
    output logic result_valid,
    output logic result_slot,
    output cplx24_t result_gain,
    output logic [5:0] result_exp
);
  ndb_adapt_step #(.NumBeam(NumBeam)) u_unit (.*);
endmodule

// Engine reciprocal, laid out on its own
module ndb_pnr_engine_recip #(
    parameter int unsigned SideWidth = 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic in_valid,
    input logic [23:0] in_mantissa,
    input logic [SideWidth-1:0] in_side,
    output logic out_valid,
    output logic [23:0] out_recip,
    output logic [SideWidth-1:0] out_side
);
  ndb_recip #(.SideWidth(SideWidth)) u_unit (.*);
endmodule

// Engine page locks, reset stage, trajectory record select and status
// decode of ndb_engine, laid out together
module ndb_pnr_engine_lock #(
    parameter int unsigned NumBeam = 4
) (
    input logic clk,
    input logic [NumBeam-1:0] frozen,
    input logic [NumBeam-1:0] page_sel,
    input logic [NumBeam-1:0][1:0] page_held,
    input logic [NumBeam-1:0][1:0] pending_pages,
    output logic [NumBeam-1:0][1:0] page_lock,
    input logic rst_n,
    input logic rst_sync_n,
    input logic soft_rst_early,
    output logic stage_rst_n,
    output logic stage_soft_rst,
    input logic traj_per_update,
    input logic commit_done,
    input logic [1:0] commit_done_beam,
    input logic commit_done_commit,
    input logic commit_done_guard,
    input ndb_pkg::index_t [NumBeam-1:0] pass_index,
    input logic [NumBeam-1:0][31:0] pass_count,
    output logic traj_valid,
    output logic [1:0] traj_beam,
    output logic [31:0] traj_update_count,
    output ndb_pkg::index_t traj_index,
    input logic [NumBeam-1:0] tripped,
    input logic [NumBeam-1:0] acquiring,
    input logic [NumBeam-1:0] trip_pulse,
    input logic update_valid,
    input logic [1:0] update_beam,
    input logic commit_valid,
    input logic [1:0] commit_beam,
    output ndb_pkg::adapt_stat_t stat
);
  ndb_page_lock #(.NumBeam(NumBeam)) u_unit (.*);
  ndb_reset_stage u_reset (.*);
  ndb_engine_status #(.NumBeam(NumBeam)) u_status (.*);
endmodule

// Engine contribution records, laid out on their own
module ndb_pnr_engine_contrib
  import ndb_pkg::*;
  import ndb_adapt_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumBeam = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic rec_push,
    input rec_kind_e rec_kind,
    input logic [1:0] rec_beam,
    input logic [27:0] rec_snap,
    input logic [7:0] rec_applied,
    input logic rec_frozen,
    output logic rec_ready,
    input logic con_valid,
    input logic signed [27:0] con_e_re,
    input logic signed [27:0] con_e_im,
    input logic [55:0] con_q,
    input logic [55:0] con_norm,
    input logic [NumBeam-1:0] abandon,
    output logic contrib_valid,
    output contrib_t contrib,
    output logic pass_end,
    output logic [1:0] pass_end_beam
);
  ndb_adapt_contrib #(.NumBeam(NumBeam)) u_unit (.*);
endmodule

// Engine held passes, laid out on their own
module ndb_pnr_engine_hold
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumBeam = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [15:0] hold_timeout,
    input index_t index,
    input logic hold_valid,
    input logic [1:0] hold_beam,
    input logic [27:0] hold_snap,
    input logic pass_end,
    input logic [1:0] pass_end_beam,
    input logic rec_update_valid,
    input update_t rec_update,
    input index_t rec_update_apply,
    input logic rec_update_late,
    output logic wb_valid,
    output logic [1:0] wb_beam,
    output cplx24_t wb_gain,
    output logic [5:0] wb_exp,
    output logic [4:0] wb_leak,
    output logic [NumBeam-1:0] commit_write,
    output logic [NumBeam-1:0] trip_valid,
    output logic [NumBeam-1:0] trip_counted,
    output logic [NumBeam-1:0] release_pass,
    output logic [NumBeam-1:0] applied,
    output logic late_update,
    output logic hold_expired
);
  ndb_adapt_hold #(.NumBeam(NumBeam)) u_unit (.*);
endmodule

// Engine decisions of a last chip, laid out on their own
module ndb_pnr_engine_decide
  import ndb_pkg::*;
  import ndb_adapt_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumBeam = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic last,
    input adapt_cfg_t cfg,
    input logic merged_valid,
    output logic merged_ready,
    input contrib_t merged,
    input logic [NumBeam-1:0] dec_reload,
    input logic [NumBeam-1:0] dec_commit_due,
    input logic [NumBeam-1:0] dec_acquiring,
    output logic dec_taken,
    output logic [1:0] dec_beam,
    output logic dec_step,
    input logic launch,
    output logic step_valid,
    output logic signed [27:0] step_e_re,
    output logic signed [27:0] step_e_im,
    output logic [55:0] step_q,
    output logic [3:0] step_mu,
    output logic [3:0] step_smooth,
    output logic step_reload,
    output logic [31:0] step_delta,
    input logic result_valid,
    input cplx24_t result_gain,
    input logic [5:0] result_exp,
    output logic decided_valid,
    output update_t decided
);
  ndb_adapt_decide #(.NumBeam(NumBeam)) u_unit (.*);
endmodule

// Engine held commits of cascade roles, laid out on their own
module ndb_pnr_engine_commit_hold
  import ndb_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic cascade,
    input logic capture_valid,
    input logic [1:0] capture_beam,
    input logic [NumBeam-1:0] write_req,
    output logic guard_write,
    output logic [1:0] guard_write_beam,
    `NDB_PNR_COMMIT_PORTS(formed, input, NumElem, NumBeam),
    `NDB_PNR_COMMIT_PORTS(commit, output, NumElem, NumBeam)
);
  ndb_commit_if #(.NumElem(NumElem), .NumBeam(NumBeam)) formed ();
  ndb_commit_if #(.NumElem(NumElem), .NumBeam(NumBeam)) commit ();
  `NDB_PNR_COMMIT_JOIN(formed., formed_)
  `NDB_PNR_COMMIT_JOIN(commit_, commit.)

  ndb_commit_hold #(.NumElem(NumElem), .NumBeam(NumBeam)) u_unit (.*);
endmodule
