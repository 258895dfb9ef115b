# Splits ndb_top into its units for make synth, run as yosys -c syn/split.tcl

set filelist $::env(SPLIT_FILELIST)
set params $::env(SPLIT_PARAMS)
set outdir $::env(SPLIT_OUT)
set macro_libs $::env(SPLIT_MACRO_LIBS)
set units $::env(SPLIT_UNITS)
set blocks $::env(SPLIT_BLOCKS)

set gargs {}
foreach param $params {
  lappend gargs -G $param
}
foreach module $blocks {
  lappend gargs --blackboxed-module $module
}

foreach lib $macro_libs {
  yosys read_liberty -overwrite -setattr liberty_cell -lib $lib
}

# Each unit is taken from the top's own elaboration, so its ports carry the
# interface parameters of the top (raw and calibrated element streams differ
# in width) and match its instance exactly.
yosys read_slang -f $filelist --top ndb_top {*}$gargs \
  -D SYNTHESIS --ignore-assertions --keep-hierarchy
yosys setattr -unset init

# The front end declares one black box per block, at one parameter set, and
# hierarchy would pad or cut the ports of every instance mapped at another.
# The declarations go, and each unit run declares its blocks again at the
# widths its instances use.
foreach module $blocks {
  yosys delete =$module
}
yosys hierarchy -top ndb_top
yosys design -save whole

foreach unit $units {
  set module "ndb_$unit\$ndb_top.u_$unit"
  yosys design -load whole
  yosys select -assert-mod-count 1 =$module
  yosys hierarchy -top $module
  yosys rename $module ndb_$unit
  yosys write_rtlil [file join $outdir "$unit.il"]
}

# The top keeps its own glue, with every unit as a black box
yosys design -load whole
foreach unit $units {
  set module "ndb_$unit\$ndb_top.u_$unit"
  yosys blackbox $module
  yosys rename $module ndb_$unit
  yosys chtype -map $module ndb_$unit ndb_top
}
yosys hierarchy -top ndb_top
yosys tee -q -o [file join $outdir top_cells.txt] select -list ndb_top/t:ndb_*
yosys write_rtlil [file join $outdir top.il]
