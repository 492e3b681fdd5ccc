# Synthesis for the gate-level checks: the slow-corner run of synth.tcl, with the
# inner stages written for the equivalence proof
lassign $argv top source_list sdc out platform threads macros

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

# Macro libraries last, since the first library sets the time unit
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}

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
read_rtl -top $top {*}$sources
read_sdc $sdc
synthesize -stages $out/stages

report_results > $out/results.txt
report_cell_usage > $out/cells.txt
write_netlist $out/$top.v
