[tasks]
order
bmc
cover

[options]
order: mode prove
order: depth 6
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 13

[engines]
order: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
order: read_slang -D FORMAL -D ORDER_ONLY -D FREE_INDEX --top ndb_schedule_prop ndb_pkg.sv ndb_event_if.sv ndb_schedule.sv ndb_schedule_prop.sv
bmc: read_slang -D FORMAL --top ndb_schedule_prop ndb_pkg.sv ndb_event_if.sv ndb_schedule.sv ndb_schedule_prop.sv
cover: read_slang -D FORMAL --top ndb_schedule_prop ndb_pkg.sv ndb_event_if.sv ndb_schedule.sv ndb_schedule_prop.sv
prep -top ndb_schedule_prop

[files]
../rtl/pkg/ndb_pkg.sv
../rtl/if/ndb_event_if.sv
../rtl/schedule/ndb_schedule.sv
ndb_schedule_prop.sv
