[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top ndb_weight_bank_prop ndb_pkg.sv ndb_regmap_pkg.sv ndb_elem_if.sv ndb_weight_if.sv ndb_commit_if.sv ndb_mem_if.sv ndb_reset_stage.sv ndb_weight_bank.sv ndb_weight_bank_prop.sv
prep -top ndb_weight_bank_prop

[files]
../rtl/pkg/ndb_pkg.sv
../rtl/pkg/ndb_regmap_pkg.sv
../rtl/if/ndb_elem_if.sv
../rtl/if/ndb_weight_if.sv
../rtl/if/ndb_commit_if.sv
../rtl/if/ndb_mem_if.sv
../rtl/common/ndb_reset_stage.sv
../rtl/weight_bank/ndb_weight_bank.sv
ndb_weight_bank_prop.sv
