`verilator_config

// Waivers for the lint of the layout wrappers only (make lint, pnr-<unit>)

// Every layout top is in one file, because the flow reads one wrapper file.
lint_off -rule DECLFILENAME -file "*syn/pnr/ndb_pnr_wrap.sv"

// A unit on its own leaves unread the interface signals that only its
// neighbours in ndb_top read. The full-size lint keeps this check.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"

// Each unit uses only its own subset of the packages' constants.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
