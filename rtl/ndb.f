rtl/pkg/ndb_pkg.sv
rtl/pkg/ndb_regmap_pkg.sv
rtl/if/ndb_elem_if.sv
rtl/if/ndb_beam_if.sv
rtl/if/ndb_weight_if.sv
rtl/if/ndb_mem_if.sv
rtl/if/ndb_event_if.sv
rtl/if/ndb_snap_if.sv
rtl/if/ndb_page_if.sv
rtl/if/ndb_commit_if.sv
rtl/if/ndb_traj_if.sv
rtl/if/ndb_playback_if.sv
