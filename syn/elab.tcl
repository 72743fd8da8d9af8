# =============================================================================
# elab.tcl
# Yosys elaboration checks of one build
# =============================================================================

set small $::env(SMALL)
set work  $::env(ELAB_DIR)

# FEC builds pass FEC=1, and the released builds leave the parameter alone
set fec_params {}
if {[info exists ::env(FEC)] && $::env(FEC) ne "0"} {
  set fec_params [list -G FEC=$::env(FEC)]
}

# -----------------------------------------------------------------------------
# Read and elaborate
# -----------------------------------------------------------------------------
# The macro models stand in for the ASAP7 macros and are kept as black
# boxes. The hierarchy is kept, so every module is checked on its own.
set models [glob syn/models/fakeram7_*.sv syn/models/fakeregfile_*.sv]
set boxes {}
foreach model $models {
  lappend boxes --blackboxed-module [file rootname [file tail $model]]
}
yosys read_slang -f rtl/snz_d2d.f {*}$models --top snz_d2d_top -G SMALL=$small {*}$fec_params \
  -D SYNTHESIS --keep-hierarchy {*}$boxes
yosys hierarchy -check -top snz_d2d_top
yosys proc
yosys opt_clean

# -----------------------------------------------------------------------------
# No latch in any module
# -----------------------------------------------------------------------------
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# -----------------------------------------------------------------------------
# Modules, deepest first
# -----------------------------------------------------------------------------
# Each instance is its own module, named after its path, so the depth is
# the number of dots in the name.
yosys tee -q -o $work/modules.txt ls
set handle [open $work/modules.txt]
set found {}
foreach line [split [read $handle] "\n"] {
  set name [string trim $line]
  if {[regexp {^(snz_\S+)$} $name]} {
    lappend found [list [regexp -all {\.} $name] $name]
  }
}
close $handle
if {[llength $found] == 0} {
  error "no modules listed in $work/modules.txt"
}
set ordered {}
foreach entry [lsort -integer -decreasing -index 0 $found] {
  lappend ordered [lindex $entry 1]
}

# -----------------------------------------------------------------------------
# No undriven or multiply driven net and no loop inside a module
# -----------------------------------------------------------------------------
# Instances with the same netlist give the same result, so each netlist is
# checked once. A module's key is its netlist with private names numbered
# afresh and each submodule replaced by that submodule's key. Loops that
# pass through ports of several modules are left to the Verilator check in
# the elab make target.
set keys    [dict create]
set checked [dict create]
set skipped 0
foreach name $ordered {
  yosys select $name
  yosys rename -enumerate
  yosys write_rtlil -selected $work/module.il
  yosys select -clear
  set handle [open $work/module.il]
  set text [read $handle]
  close $handle
  set body {}
  foreach line [split $text "\n"] {
    if {[string match "module *" $line]} {
      continue
    }
    if {[regexp {^(\s*cell )\\(\S+)( .*)$} $line -> head type tail] && [dict exists $keys $type]} {
      set line "$head[dict get $keys $type]$tail"
    }
    lappend body $line
  }
  set key [lindex [exec md5sum << [join $body "\n"]] 0]
  dict set keys $name "netlist_$key"
  if {[dict exists $checked $key]} {
    incr skipped
    continue
  }
  dict set checked $key $name
  yosys check -assert $name
}
yosys log "checked [dict size $checked] distinct module netlists, $skipped instances identical to one checked"
