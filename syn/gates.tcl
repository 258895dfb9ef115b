# Flat ASAP7 netlist of a reduced ndb_top for make gates, run as yosys -c syn/gates.tcl

set filelist $::env(GATES_FILELIST)
set params $::env(GATES_PARAMS)
set outdir $::env(GATES_OUT)
set cell_libs $::env(GATES_CELL_LIBS)
set dff_lib $::env(GATES_DFF_LIB)
set macro_libs $::env(GATES_MACRO_LIBS)
set period $::env(GATES_PERIOD_PS)
set extra_map $::env(GATES_EXTRA_MAP)

set dont_use {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $cell
}

set lib_args {}
foreach lib [concat $cell_libs $macro_libs] {
  lappend lib_args -liberty $lib
}

set gargs {}
foreach param $params {
  lappend gargs -G $param
}

foreach lib [concat $cell_libs $macro_libs] {
  yosys read_liberty -overwrite -setattr liberty_cell -lib $lib
}

# The bound checkers are not in the file list, so nothing binds here
yosys read_slang -f $filelist --top ndb_top {*}$gargs \
  -D SYNTHESIS --ignore-assertions
yosys setattr -unset init
yosys hierarchy -check -top ndb_top

# Same mapping as make synth, flattened
yosys synth -top ndb_top -flatten -noabc -booth -extra-map $extra_map
yosys chformal -remove
yosys delete {t:$print}
yosys opt -purge
yosys rename -wire -suffix _reg {t:$_*DFF*}
yosys dfflibmap -liberty $dff_lib {*}$dont_use
yosys opt
yosys setundef -zero

set constr [file join $outdir abc.constr]
set channel [open $constr w]
puts $channel "set_driving_cell BUFx2_ASAP7_75t_R"
puts $channel "set_load 3.898"
close $channel
yosys abc {*}$lib_args {*}$dont_use -constr $constr -D $period

yosys splitnets
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys insbuf -buf BUFx2_ASAP7_75t_R A Y

yosys tee -o [file join $outdir check.txt] check -assert -mapped
yosys tee -o [file join $outdir stat.txt] stat -top ndb_top {*}$lib_args
# The testbench reaches the netlist through a wrapper that keeps the RTL's
# parameters, so the netlist takes another name
yosys rename ndb_top ndb_top_gates
yosys write_verilog -noattr -noexpr -nohex -nodec [file join $outdir ndb_top_gates.v]
