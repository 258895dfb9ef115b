[tasks]
bmc
pages
cover

[options]
bmc: mode bmc
bmc: depth 32
pages: mode prove
cover: mode cover
cover: depth 22

[engines]
bmc: abc bmc3
pages: abc pdr
cover: smtbmc bitwuzla

[script]
pages: read_slang -D FORMAL -D PAGES --top ndb_engine_prop ndb_pkg.sv ndb_regmap_pkg.sv ndb_cascade_pkg.sv ndb_snap_if.sv ndb_commit_if.sv ndb_traj_if.sv ndb_mem_if.sv ndb_page_if.sv ndb_adapt_pkg.sv ndb_engine.sv ndb_adapt.sv ndb_adapt_beams.sv ndb_adapt_seq.sv ndb_adapt_contrib.sv ndb_adapt_hold.sv ndb_adapt_decide.sv ndb_adapt_mac.sv ndb_adapt_tail.sv ndb_adapt_sums.sv ndb_adapt_norm.sv ndb_adapt_step.sv ndb_adapt_update.sv ndb_adapt_update_mul.sv ndb_recip.sv ndb_page_lock.sv ndb_cstore.sv ndb_commit.sv ndb_commit_hold.sv ndb_engine_status.sv ndb_ram_sp.sv ndb_reset_stage.sv fakeram7_256x256.sv ndb_engine_prop.sv
~pages: read_slang -D FORMAL --top ndb_engine_prop ndb_pkg.sv ndb_regmap_pkg.sv ndb_cascade_pkg.sv ndb_snap_if.sv ndb_commit_if.sv ndb_traj_if.sv ndb_mem_if.sv ndb_page_if.sv ndb_adapt_pkg.sv ndb_engine.sv ndb_adapt.sv ndb_adapt_beams.sv ndb_adapt_seq.sv ndb_adapt_contrib.sv ndb_adapt_hold.sv ndb_adapt_decide.sv ndb_adapt_mac.sv ndb_adapt_tail.sv ndb_adapt_sums.sv ndb_adapt_norm.sv ndb_adapt_step.sv ndb_adapt_update.sv ndb_adapt_update_mul.sv ndb_recip.sv ndb_page_lock.sv ndb_cstore.sv ndb_commit.sv ndb_commit_hold.sv ndb_engine_status.sv ndb_ram_sp.sv ndb_reset_stage.sv fakeram7_256x256.sv ndb_engine_prop.sv
prep -top ndb_engine_prop

# Tail cut out, its reports come from free values under the harness contract
select -assert-count 5 w:dut.u_adapt.tail_slot_release w:dut.u_adapt.tail_done_valid w:dut.u_adapt.tail_done_beam w:dut.u_adapt.tail_done_trip w:dut.u_adapt.tail_rd_wa
cutpoint w:dut.u_adapt.tail_slot_release w:dut.u_adapt.tail_done_valid w:dut.u_adapt.tail_done_beam w:dut.u_adapt.tail_done_trip w:dut.u_adapt.tail_rd_wa
opt_clean

[files]
../rtl/pkg/ndb_pkg.sv
../rtl/pkg/ndb_regmap_pkg.sv
../rtl/cascade/ndb_cascade_pkg.sv
../rtl/if/ndb_snap_if.sv
../rtl/if/ndb_commit_if.sv
../rtl/if/ndb_traj_if.sv
../rtl/if/ndb_mem_if.sv
../rtl/if/ndb_page_if.sv
../rtl/adapt/ndb_adapt_pkg.sv
../rtl/adapt/ndb_engine.sv
../rtl/adapt/ndb_adapt.sv
../rtl/adapt/ndb_adapt_beams.sv
../rtl/adapt/ndb_adapt_seq.sv
../rtl/adapt/ndb_adapt_contrib.sv
../rtl/adapt/ndb_adapt_hold.sv
../rtl/adapt/ndb_adapt_decide.sv
../rtl/adapt/ndb_adapt_mac.sv
../rtl/adapt/ndb_adapt_tail.sv
../rtl/adapt/ndb_adapt_sums.sv
../rtl/adapt/ndb_adapt_norm.sv
../rtl/adapt/ndb_adapt_step.sv
../rtl/adapt/ndb_adapt_update.sv
../rtl/adapt/ndb_adapt_update_mul.sv
../rtl/adapt/ndb_recip.sv
../rtl/adapt/ndb_page_lock.sv
../rtl/adapt/ndb_cstore.sv
../rtl/adapt/ndb_commit.sv
../rtl/adapt/ndb_commit_hold.sv
../rtl/adapt/ndb_engine_status.sv
../rtl/common/ndb_ram_sp.sv
../rtl/common/ndb_reset_stage.sv
../dv/models/fakeram7_256x256.sv
ndb_engine_prop.sv
