# ASAP7 netlist of a reduced ndb_top for make gates, run as yosys -c syn/gates.tcl

set filelist $::env(GATES_FILELIST)
set params $::env(GATES_PARAMS)
set outdir $::env(GATES_OUT)
set cell_libs $::env(GATES_CELL_LIBS)
set dff_lib $::env(GATES_DFF_LIB)
set macro_libs $::env(GATES_MACRO_LIBS)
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

# The front end writes a module for every instance. Modules whose RTLIL is
# the same, once the modules they instantiate are merged, are merged too, so
# that each is mapped once and simulated as one module.
proc merge_identical {rtlil_file report_file} {
  set channel [open $rtlil_file r]
  set order {}
  set current ""
  while {[gets $channel line] >= 0} {
    if {[regexp {^module (\S+)$} $line -> name]} {
      set current $name
      lappend order $name
      set body($name) ""
      set types($name) {}
    } elseif {$line eq "end"} {
      set current ""
    } elseif {$current ne ""} {
      if {[regexp {^  cell (\\\S+) (\S+)$} $line -> type instance]} {
        lappend types($current) $type
        set line "  cell * $instance"
      }
      append body($current) $line "\n"
    }
  }
  close $channel

  # Repeated until no module changes its representative
  foreach name $order {
    set first($name) $name
  }
  set changed 1
  while {$changed} {
    set changed 0
    set seen [dict create]
    foreach name $order {
      set used {}
      foreach type $types($name) {
        if {[info exists first($type)]} {
          lappend used $first($type)
        } else {
          lappend used $type
        }
      }
      set key [list [lindex [split $name "\$"] 0] $used $body($name)]
      if {![dict exists $seen $key]} {
        dict set seen $key $name
      }
      if {$first($name) ne [dict get $seen $key]} {
        set first($name) [dict get $seen $key]
        set changed 1
      }
    }
  }

  foreach name $order {
    if {$first($name) ne $name} {
      yosys chtype -map $name $first($name)
    }
  }

  # Each module left is named after its RTL module, with a number where the
  # RTL module has several forms. The names go to the report.
  set forms [dict create]
  foreach name $order {
    if {$first($name) eq $name && [string first "\$" $name] >= 0} {
      dict lappend forms [string trimleft [lindex [split $name "\$"] 0] "\\"] $name
    }
  }
  set channel [open $report_file w]
  dict for {base names} $forms {
    set number 0
    foreach name $names {
      if {[llength $names] == 1} {
        set new_name "${base}_gates"
      } else {
        set new_name "${base}_gates_$number"
      }
      incr number
      yosys rename $name $new_name
      yosys chtype -map $name $new_name
      set count 0
      foreach other $order {
        if {$first($other) eq $name} {
          incr count
        }
      }
      puts $channel "$new_name $count [lindex [split $name "\$"] 1]"
    }
  }
  close $channel
}

foreach lib [concat $cell_libs $macro_libs] {
  yosys read_liberty -overwrite -setattr liberty_cell -lib $lib
}

# The hierarchy is kept, so ABC maps one module at a time. Mapped flat, the
# reduced design was still in ABC after two hours. The bound checkers are
# not in the file list, so nothing binds here.
yosys read_slang -f $filelist --top ndb_top {*}$gargs \
  -D SYNTHESIS --ignore-assertions --keep-hierarchy
yosys setattr -unset init
yosys hierarchy -check -top ndb_top

set elaborated [file join $outdir elaborated.il]
yosys write_rtlil $elaborated
merge_identical $elaborated [file join $outdir modules.txt]
yosys hierarchy -check -top ndb_top

# Generic mapping as in make synth
yosys synth -top ndb_top -noabc -booth -extra-map $extra_map
yosys chformal -remove
yosys delete {t:$print}
yosys opt -purge
yosys rename -wire -suffix _reg {t:$_*DFF*}
yosys dfflibmap -liberty $dff_lib {*}$dont_use
yosys opt
yosys setundef -zero

# This netlist is only simulated, so ABC maps without the delay target and
# its sizing steps. Timing is make synth's job.
yosys abc {*}$lib_args {*}$dont_use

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
