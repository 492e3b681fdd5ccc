# Synthesis at the slow corner (RVT, SS) with the fakeram macros as black boxes
#
# The hierarchy argument is flat for the netlist and its figures, or kept for a
# second build that keeps every module apart. Only the kept build names the cells
# of each unit, and it is used for the cell counts of units.tsv alone. stages is
# the flat build with its inner stages written to stages/ for eqcheck, which
# leaves the netlist as it is.
lassign $argv top source_list sdc out platform threads macros hierarchy
source [file join [file dirname [info script]] synth_units.tcl]

set lib_dir $platform/lib/NLDM
foreach name {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty $lib_dir/$name
}

# Macro libraries come last because the first library sets the time unit.
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}

# Sources in compile order
set sources {}
set channel [open $source_list]
foreach line [split [read $channel] "\n"] {
  set line [string trim $line]
  if {$line ne ""} {
    lappend sources $line
  }
}
close $channel

set_thread_count $threads
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity
if {$hierarchy eq "kept"} {
  set_keep_hierarchy -all -across
}
read_rtl -top $top {*}$sources
read_sdc $sdc
if {$hierarchy eq "stages"} {
  synthesize -stages $out/stages
} else {
  synthesize
}

report_results > $out/results.txt
report_units $out/units.tsv
if {$hierarchy ne "kept"} {
  report_checks -path_count 20 > $out/worst_paths.txt
  report_cell_usage > $out/cells.txt
  write_netlist $out/$top.v
}
