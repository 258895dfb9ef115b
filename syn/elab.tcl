# Elaboration checks for make elab, run as yosys -c syn/elab.tcl
#
# read_slang drives an undriven bit with a constant x, so check never sees
# it. We scan the netlist for wires tied to x instead. Process lowering also
# leaves x on mux inputs, so only module-level connections are scanned, and
# RTL must not assign 'x as a don't-care value.

set top $::env(ELAB_TOP)
set build $::env(ELAB_BUILD)
set params $::env(ELAB_PARAMS)
set outdir $::env(ELAB_DIR)

proc scan_x {netlist} {
  set found {}
  set module ""
  set channel [open $netlist r]
  while {[gets $channel line] >= 0} {
    if {[regexp {^module (\S+)} $line -> name]} {
      set module $name
    } elseif {[regexp {^  connect } $line] && [regexp {[0-9]+'[01xzm-]*x} $line]} {
      lappend found "$module: [string trim $line]"
    }
  }
  close $channel
  return $found
}

set gargs {}
foreach param $params {
  lappend gargs -G $param
}
yosys log "== $top, $build build ($params)"

# Macros as black boxes
foreach lib $::env(ELAB_LIBS) {
  yosys read_liberty -lib $lib
}

yosys read_slang {*}$::env(ELAB_SOURCES) --top $top {*}$gargs
yosys hierarchy -check -top $top
yosys proc
yosys opt_clean

# Latches and initial values
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$_DLATCH*}
yosys select -assert-none a:init

# Undriven bits
set netlist [file join $outdir "$build.il"]
yosys write_rtlil $netlist
set found [scan_x $netlist]
if {[llength $found] > 0} {
  foreach item [lrange $found 0 19] {
    yosys log "undriven (x) in $item"
  }
  error "$build build: [llength $found] connections to an undriven (x) value, see $netlist"
}

# Loops, undriven and multiply driven nets
yosys check -assert
yosys tee -o [file join $outdir "$build.stat"] stat
yosys log "== $build build passed"
