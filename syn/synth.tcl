# ASAP7 synthesis for make synth, run as yosys -c syn/synth.tcl

set top $::env(SYNTH_TOP)
set filelist $::env(SYNTH_FILELIST)
set params $::env(SYNTH_PARAMS)
set outdir $::env(SYNTH_OUT)
set cell_libs $::env(SYNTH_CELL_LIBS)
set dff_lib $::env(SYNTH_DFF_LIB)
set macro_libs $::env(SYNTH_MACRO_LIBS)
set period $::env(SYNTH_PERIOD_PS)
set extra_map $::env(SYNTH_EXTRA_MAP)
set blackboxes $::env(SYNTH_BLACKBOXES)
set input $::env(SYNTH_INPUT)

# Same cells as the layout flow leaves out on this platform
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
foreach module $blackboxes {
  lappend gargs --blackboxed-module $module
}

# Parameters of every instance of a black-boxed module, from a dump of them
proc instance_params {module dump_file} {
  yosys tee -q -o $dump_file dump t:$module
  set sets {}
  set current {}
  set inside 0
  set channel [open $dump_file r]
  while {[gets $channel line] >= 0} {
    if {[regexp {^\s*cell \\(\S+) } $line -> type]} {
      set inside [expr {$type eq $module}]
      set current {}
    } elseif {$inside && [regexp {^\s*parameter \\(\S+) (\S+)} $line -> name value]} {
      if {[regexp {^([0-9]+)'([01]+)$} $value -> width bits]} {
        set value 0
        foreach bit [split $bits ""] {
          set value [expr {2 * $value + $bit}]
        }
      }
      lappend current "$name=$value"
    } elseif {$inside && [regexp {^\s*end$} $line]} {
      set key [lsort $current]
      if {[lsearch -exact $sets $key] < 0} {
        lappend sets $key
      }
      set inside 0
    }
  }
  close $channel
  return $sets
}

# A unit split out of the top by syn/split.tcl comes as RTLIL. The Liberty
# views are read after it, to replace the macro black boxes it carries.
if {$input ne ""} {
  yosys read_rtlil $input
}

# Cells and macros as black boxes
foreach lib [concat $cell_libs $macro_libs] {
  yosys read_liberty -overwrite -setattr liberty_cell -lib $lib
}

# A block synthesized on its own keeps its interface ports
if {$input eq ""} {
  yosys read_slang -f $filelist --top $top {*}$gargs \
    -D SYNTHESIS --ignore-assertions --keep-hierarchy \
    --allow-toplevel-iface-ports
}
# The blocks of a split unit come without declarations, and each is declared
# here at the parameters its instances share, so that hierarchy has no port
# to pad or cut. The declaration has no parameters, so they are taken off
# the instances once recorded.
set declared_sets {}
if {$input ne ""} {
  foreach module $blackboxes {
    set sets [instance_params $module [file join $outdir "dump_$module.txt"]]
    dict set declared_sets $module $sets
    if {[llength $sets] == 1} {
      set block_args {}
      foreach param [lindex $sets 0] {
        lappend block_args -G $param
      }
      yosys read_slang -f $filelist --top $module {*}$block_args \
        -D SYNTHESIS --ignore-assertions
      yosys blackbox =$module
      foreach setting [lindex $sets 0] {
        yosys setparam -unset [lindex [split $setting =] 0] t:$module
      }
    }
  }
}

yosys setattr -unset init
set hierarchy_log [file join $outdir hierarchy.txt]
yosys tee -q -o $hierarchy_log hierarchy -check -top $top
set channel [open $hierarchy_log r]
set hierarchy_text [read $channel]
close $channel
if {[string match "*Resizing cell port*" $hierarchy_text]} {
  error "instance ports of $top differ in width from their modules, see $hierarchy_log"
}
yosys tee -q -o [file join $outdir ports.txt] dump =$top/x:*

# Black-boxed modules are mapped on their own, once, so every instance must
# share one parameter set. The front end also lists the localparams of
# generate blocks on each instance. They go back in with -G as well, where
# slang ignores the names the module does not declare, and run_synth.sh
# compares the ports of both mappings to catch a mismatch.
set blackbox_params {}
set channel [open [file join $outdir blackboxes.txt] w]
foreach module $blackboxes {
  if {[dict exists $declared_sets $module]} {
    set sets [dict get $declared_sets $module]
  } else {
    set sets [instance_params $module [file join $outdir "dump_$module.txt"]]
  }
  if {[llength $sets] > 1} {
    error "$module has [llength $sets] parameter sets in $top, expected one"
  }
  if {[llength $sets] == 1} {
    puts $channel "$module [join [lindex $sets 0] { }]"
    dict set blackbox_params $module [lindex $sets 0]
  }
}
close $channel
foreach module [dict keys $blackbox_params] {
  yosys tee -q -o [file join $outdir "ports_$module.txt"] dump =$module/x:*
}

# Generic synthesis
# The front end gives every instance a module of its own, so keeping the
# hierarchy saves no work. Repeated blocks are black-boxed instead and
# mapped once on their own, which is what lets 2,048 multipliers fit.
yosys synth -top $top -noabc -booth -extra-map $extra_map
yosys chformal -remove
yosys delete {t:$print}
yosys opt -purge

# Flops are named after the register they hold, so paths read as RTL names
yosys rename -wire -suffix _reg {t:$_*DFF*}

# Flops and cells
yosys dfflibmap -liberty $dff_lib {*}$dont_use
yosys opt
yosys setundef -zero

set constr [file join $outdir abc.constr]
set channel [open $constr w]
puts $channel "set_driving_cell BUFx2_ASAP7_75t_R"
puts $channel "set_load 3.898"
close $channel

# Yosys's own ABC script with the delay target. On the multipliers it gives
# about 40% fewer cells than the layout flow's speed script, with nearly the
# same slack, in half the time.
yosys abc {*}$lib_args {*}$dont_use -constr $constr -D $period

yosys splitnets
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys insbuf -buf BUFx2_ASAP7_75t_R A Y

# Reports and netlist
yosys tee -o [file join $outdir check.txt] check -assert -mapped
yosys tee -o [file join $outdir stat.txt] stat -top $top {*}$lib_args
yosys tee -q -o [file join $outdir stat.json] stat -json -top $top {*}$lib_args

# The timing models carry no parameters
dict for {module settings} $blackbox_params {
  foreach setting $settings {
    yosys setparam -unset [lindex [split $setting =] 0] t:$module
  }
}
yosys write_verilog -noattr -noexpr -nohex -nodec [file join $outdir netlist.v]
