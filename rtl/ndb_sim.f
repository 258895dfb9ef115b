-f rtl/ndb.f
dv/models/fakeram7_256x256.sv
dv/models/fakeregfile_128x64.sv
rtl/assert/ndb_ram_sp_chk.sv
rtl/assert/ndb_ram_cols_chk.sv
rtl/assert/ndb_ram_2p_chk.sv
rtl/assert/ndb_cascade_power_up.sv
rtl/assert/ndb_cascade_link_chk.sv
rtl/assert/ndb_cascade_delay_chk.sv
rtl/assert/ndb_cascade_elastic_chk.sv
rtl/assert/ndb_cascade_rx_chk.sv
rtl/assert/ndb_cascade_records_chk.sv
rtl/assert/ndb_cascade_reset_chk.sv
rtl/assert/ndb_sat_counter_chk.sv
rtl/assert/ndb_weight_bank_chk.sv
rtl/assert/ndb_beam_out_chk.sv
rtl/assert/ndb_regs_chk.sv
rtl/assert/ndb_top_chk.sv
rtl/assert/ndb_sideband_chk.sv
rtl/assert/ndb_equalizer_chk.sv
rtl/assert/ndb_combiner_chk.sv
rtl/assert/ndb_ingest_lane_chk.sv
rtl/assert/ndb_ingest_chk.sv
rtl/assert/ndb_schedule_chk.sv
rtl/assert/ndb_covariance_chk.sv
rtl/assert/ndb_capture_chk.sv
rtl/assert/ndb_adapt_chk.sv
rtl/assert/ndb_adapt_contrib_chk.sv
rtl/assert/ndb_adapt_hold_chk.sv
rtl/assert/ndb_snapshot_chk.sv
rtl/assert/ndb_cover.sv
rtl/assert/ndb_bind.sv
