# =============================================================================
# synth.tcl : gatesyn script, one top at one circulant size
# =============================================================================

# Paths in the file list and the constraints count from the repository top
# Words after THREADS are further macros, such as DMG_R=1
if {[llength $argv] < 5} {
  puts stderr "usage: gatesyn tools/synth.tcl FILE_LIST TOP M OUT_DIR THREADS \[NAME=VALUE ...\]"
  exit 2
}
lassign $argv file_list top size out_dir threads
set defines [lrange $argv 5 end]

set pdk_cells $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
set slow_lib  $pdk_cells/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set tech_lef  $pdk_cells/lef/sg13g2_tech.lef
set cell_lef  $pdk_cells/lef/sg13g2_stdcell.lef

file mkdir $out_dir

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
read_liberty $slow_lib

# The LEF gives the wires of the process, without it a wire-load model counts
read_lef $tech_lef $cell_lef

# Cells that the layout platform bars
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

set_tie_cells -high {sg13g2_tiehi L_HI} -low {sg13g2_tielo L_LO}
set_thread_count $threads

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
# Registers keep the polarity of the text, so equivalence checks pair them
set_design_rules -same_polarity
set_reset_inputs rst_n

# Every inferred memory is built from flops here, whatever its size, so the
# run reaches its reports and the check at the end refuses the memory.
set_memory_limit 1048576

set sources {}
set includes {}
set list_file [open $file_list r]
foreach line [split [read $list_file] \n] {
  set word [string trim $line]
  if {$word eq "" || [string match "#*" $word] || [string match "//*" $word]} {
    continue
  }
  if {[string match "+incdir+*" $word]} {
    lappend includes [string range $word 8 end]
  } else {
    lappend sources $word
  }
}
close $list_file

set read_options [list -top $top -define DMG_M=$size]
foreach define $defines {
  lappend read_options -define $define
}
foreach folder $includes {
  lappend read_options -include $folder
}
read_rtl {*}$read_options {*}$sources

read_sdc syn/dmg.sdc

# The reset net is unbuffered until placement builds its tree, so synthesis
# cuts every path from rst_n and times the data pins only.
set_false_path -from [get_ports rst_n]

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
# The stages let the equivalence check pair the netlist with the RTL
synthesize -stages $out_dir/stages

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
report_results                            > $out_dir/results.rpt
report_memories                           > $out_dir/memories.rpt
report_cell_usage -flat                   > $out_dir/cells.rpt
report_estimate -path_count 4             > $out_dir/estimate.rpt
report_checks -path_count 20              > $out_dir/paths.rpt
report_checks -path_count 200 -format end > $out_dir/endpoints.rpt
report_check_types                        > $out_dir/design_rules.rpt
report_self_check                         > $out_dir/self_check.rpt

# A pattern that names no register leaves its report empty, which fails the run
set failures {}

proc registers_of {patterns} {
  global failures
  set cells {}
  foreach pattern $patterns {
    set found [get_cells -quiet $pattern]
    if {[llength $found] == 0} {
      lappend failures "no register matches $pattern"
    }
    lappend cells {*}$found
  }
  return $cells
}

# Worst path into each stage of the row pipeline, issue read to write-back,
# over every row processor. The processors are generate instances, whose
# names hold brackets (g_processor[0]), so each bracket is matched by ?.
# Each processor must match every pattern of a stage, so a report that
# misses one of them fails the run.
set processors 2
foreach define $defines {
  if {[regexp {^DMG_R=([0-9]+)$} $define -> count]} {
    set processors $count
  }
}

set cores {}
for {set p 0} {$p < $processors} {incr p} {
  lappend cores u_core.g_processor?$p?.u_row_processor
}

set stage_patterns [list \
  issue_read    {load_post* load_state*} \
  forward_shift {g_check*.u_check.sort_q* g_check*.u_check.sort_state*} \
  minimum       {g_check*.u_check.update_*} \
  update        {result_delta* result_state*} \
]
set stages {}
foreach {stage patterns} $stage_patterns {
  set ends {}
  foreach core $cores {
    foreach pattern $patterns {
      lappend ends $core.$pattern
    }
  }
  lappend stages $stage $ends
}
lappend stages write_back [list u_core.u_llr_store.g_bank*.column_q*]

foreach {stage ends} $stages {
  report_checks -to [registers_of $ends] -path_count 1 > $out_dir/stage_$stage.rpt
}

# Worst path into the registers of each other unit, and to the outputs
set units [list \
  slotter    u_core.u_slotter.* \
  code_table u_core.u_code_table.* \
  sequencer  u_core.u_sequencer.* \
  msg_store  u_core.u_msg_store.* \
  exit       u_core.u_exit.* \
  regfile    u_regfile.* \
]
if {$top eq "dmg_codec_top"} {
  lappend units encoder u_encoder.*
}
foreach {unit ends} $units {
  report_checks -to [registers_of $ends] -path_count 1 > $out_dir/unit_$unit.rpt
}
report_checks -to [all_outputs] -path_count 1 > $out_dir/unit_outputs.rpt

write_netlist $out_dir/$top.v
write_reference -findings $out_dir/reference.findings $out_dir/reference.v

# -----------------------------------------------------------------------------
# Memory check
# -----------------------------------------------------------------------------
# The stores must be flops with explicit read multiplexers, so any array that
# was taken for a memory fails, as does any macro or memory cell.
set memories {}
set report [open $out_dir/memories.rpt r]
foreach line [split [read $report] \n] {
  if {$line ne "" && ![string match "#*" $line]} {
    lappend memories $line
  }
}
close $report

set macros [get_cells -quiet -filter "is_memory == true || is_macro == true" *]

set summary [open $out_dir/memory_check.txt w]
puts $summary "inferred memories [llength $memories]"
foreach line $memories {
  puts $summary "  $line"
}
puts $summary "memory and macro cells [llength $macros]"
foreach cell $macros {
  puts $summary "  [get_full_name $cell]"
}
close $summary

if {[llength $memories] != 0 || [llength $macros] != 0} {
  lappend failures "memory check failed, see $out_dir/memory_check.txt"
}

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
foreach failure $failures {
  puts stderr $failure
}
if {[llength $failures] != 0} {
  exit 1
}
