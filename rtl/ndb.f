rtl/pkg/ndb_pkg.sv
rtl/pkg/ndb_regmap_pkg.sv
rtl/cascade/ndb_cascade_pkg.sv
rtl/if/ndb_elem_if.sv
rtl/if/ndb_part_if.sv
rtl/if/ndb_beam_if.sv
rtl/if/ndb_weight_if.sv
rtl/if/ndb_mem_if.sv
rtl/if/ndb_event_if.sv
rtl/if/ndb_snap_if.sv
rtl/if/ndb_page_if.sv
rtl/if/ndb_commit_if.sv
rtl/if/ndb_traj_if.sv
rtl/if/ndb_playback_if.sv
rtl/common/ndb_ram_sp.sv
rtl/common/ndb_ram_cols.sv
rtl/common/ndb_ram_2p.sv
rtl/common/ndb_reset_sync.sv
rtl/common/ndb_reset_stage.sv
rtl/common/ndb_sat_counter.sv
rtl/combiner/ndb_cmac.sv
rtl/combiner/ndb_adder_tree.sv
rtl/equalizer/ndb_eq_fir.sv
rtl/equalizer/ndb_equalizer.sv
rtl/combiner/ndb_combiner.sv
rtl/weight_bank/ndb_weight_bank.sv
rtl/beam_out/ndb_beam_out.sv
rtl/regs/ndb_regs_pkg.sv
rtl/regs/ndb_regs_counters.sv
rtl/regs/ndb_regs_window.sv
rtl/regs/ndb_regs_config.sv
rtl/regs/ndb_regs_status.sv
rtl/regs/ndb_regs_swap_index.sv
rtl/regs/ndb_regs_cascade.sv
rtl/regs/ndb_regs.sv
rtl/ingest/ndb_ingest_lane.sv
rtl/ingest/ndb_ingest.sv
rtl/schedule/ndb_schedule.sv
rtl/covariance/ndb_covariance_lane.sv
rtl/covariance/ndb_covariance.sv
rtl/capture/ndb_capture_pack.sv
rtl/capture/ndb_capture_axi.sv
rtl/capture/ndb_capture_drain.sv
rtl/capture/ndb_capture.sv
rtl/adapt/ndb_adapt_pkg.sv
rtl/adapt/ndb_recip.sv
rtl/adapt/ndb_adapt_mac.sv
rtl/adapt/ndb_adapt_update_mul.sv
rtl/adapt/ndb_adapt_update.sv
rtl/adapt/ndb_adapt_sums.sv
rtl/adapt/ndb_adapt_norm.sv
rtl/adapt/ndb_adapt_step.sv
rtl/adapt/ndb_adapt_tail.sv
rtl/adapt/ndb_adapt_beams.sv
rtl/adapt/ndb_adapt_seq.sv
rtl/adapt/ndb_adapt_contrib.sv
rtl/adapt/ndb_adapt_hold.sv
rtl/adapt/ndb_adapt_decide.sv
rtl/adapt/ndb_adapt.sv
rtl/adapt/ndb_commit.sv
rtl/adapt/ndb_commit_hold.sv
rtl/adapt/ndb_page_lock.sv
rtl/adapt/ndb_cstore.sv
rtl/adapt/ndb_engine_status.sv
rtl/adapt/ndb_engine.sv
rtl/adapt/ndb_snapshot.sv
rtl/cascade/ndb_cascade_delay.sv
rtl/cascade/ndb_cascade_rx.sv
rtl/cascade/ndb_cascade_elastic.sv
rtl/cascade/ndb_cascade_sum.sv
rtl/cascade/ndb_cascade_rec_rx.sv
rtl/cascade/ndb_cascade_rec_tx.sv
rtl/cascade/ndb_cascade_rec_fifo.sv
rtl/cascade/ndb_cascade_merge.sv
rtl/cascade/ndb_cascade_ret.sv
rtl/cascade/ndb_cascade_records.sv
rtl/cascade/ndb_cascade.sv
rtl/top/ndb_top.sv
