[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top ndb_cascade_merge_prop ndb_pkg.sv ndb_cascade_pkg.sv ndb_cascade_rec_fifo.sv ndb_cascade_merge.sv ndb_cascade_merge_prop.sv
prep -top ndb_cascade_merge_prop

[files]
../rtl/pkg/ndb_pkg.sv
../rtl/cascade/ndb_cascade_pkg.sv
../rtl/cascade/ndb_cascade_rec_fifo.sv
../rtl/cascade/ndb_cascade_merge.sv
ndb_cascade_merge_prop.sv
