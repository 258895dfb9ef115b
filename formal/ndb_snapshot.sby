[tasks]
prove
order
cover

[options]
prove: mode bmc
prove: depth 20
order: mode bmc
order: depth 20
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL --top ndb_snapshot_prop ndb_pkg.sv ndb_elem_if.sv ndb_snap_if.sv ndb_snapshot.sv ndb_snapshot_prop.sv
order: read_slang -D FORMAL -D ORDER --top ndb_snapshot_prop ndb_pkg.sv ndb_elem_if.sv ndb_snap_if.sv ndb_snapshot.sv ndb_snapshot_prop.sv
cover: read_slang -D FORMAL --top ndb_snapshot_prop ndb_pkg.sv ndb_elem_if.sv ndb_snap_if.sv ndb_snapshot.sv ndb_snapshot_prop.sv
prep -top ndb_snapshot_prop

[files]
../rtl/pkg/ndb_pkg.sv
../rtl/if/ndb_elem_if.sv
../rtl/if/ndb_snap_if.sv
../rtl/adapt/ndb_snapshot.sv
ndb_snapshot_prop.sv
