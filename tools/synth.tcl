# ============================================================================
# synth.tcl : gatesyn run for one controller geometry
# ============================================================================
# Called from tools/synth.mk as
#   gatesyn tools/synth.tcl key value ..
# with the keys top, cluster, filelist, includes, liberty, lef, sdc, threads
# and out. includes is a list of folders searched ahead of the file list's.
# The optional key param names the top parameter that cluster sets (CLUSTER
# when absent), and bypass 0 leaves out the memory BIST's bypass reports.
# The optional keys stages and reference, given by tools/signoff.mk, name the
# stage folder and the reference file of the equivalence check.

# ----------------------------------------------------------------------------
# Arguments
# ----------------------------------------------------------------------------
if {[llength $argv] % 2 != 0} {
  error "synth.tcl: arguments must be key value pairs"
}
array set opt $argv
foreach key {top cluster filelist includes liberty lef sdc threads out} {
  if {![info exists opt($key)]} {
    error "synth.tcl: missing argument $key"
  }
}

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------
# Only +incdir+ lines and plain file names are expected in the list.
set sources {}
set list_includes {}
set channel [open $opt(filelist) r]
foreach line [split [read $channel] "\n"] {
  set word [string trim $line]
  if {$word eq "" || [string match "//*" $word] || [string match "#*" $word]} {
    continue
  }
  if {[string match "+incdir+*" $word]} {
    foreach folder [split [string range $word 8 end] "+"] {
      if {$folder ne ""} {
        lappend list_includes $folder
      }
    }
  } elseif {[string match "+*" $word] || [string match "-*" $word]} {
    error "synth.tcl: option '$word' in $opt(filelist) is not handled"
  } else {
    lappend sources $word
  }
}
close $channel

# ----------------------------------------------------------------------------
# Include overrides
# ----------------------------------------------------------------------------
# gatesyn searches the folder of the including file before every -include
# folder, so a source that includes a file of an override folder and sits
# beside a file of that name would still read its neighbour (SV-003/include).
# Such a source is read from a copy in the output folder instead.
set copy_dir [file join $opt(out) sources]
set read_sources {}
foreach source $sources {
  set channel [open $source r]
  set text [read $channel]
  close $channel
  set shadowed 0
  foreach folder $opt(includes) {
    foreach override [glob -nocomplain -directory $folder -tails *] {
      set neighbour [file join [file dirname $source] $override]
      if {[file exists $neighbour] && [string first "`include \"$override\"" $text] >= 0} {
        set shadowed 1
      }
    }
  }
  if {$shadowed} {
    file mkdir $copy_dir
    set copy [file join $copy_dir [file tail $source]]
    file copy -force $source $copy
    lappend read_sources $copy
  } else {
    lappend read_sources $source
  }
}

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
set_thread_count $opt(threads)
read_liberty $opt(liberty)
read_lef $opt(lef)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# The override folders come first, so their ast_cluster_cfg.vh wins.
if {![info exists opt(param)]} {
  set opt(param) CLUSTER
}
if {![info exists opt(bypass)]} {
  set opt(bypass) 1
}
set read_args [list -top $opt(top) -parameter $opt(param)=$opt(cluster) -ignore_assertions]
foreach folder [concat $opt(includes) $list_includes] {
  lappend read_args -include $folder
}
read_rtl {*}$read_args {*}$read_sources

set_design_rules -same_polarity -no_loops
read_sdc $opt(sdc)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
if {[info exists opt(stages)]} {
  synthesize -stages $opt(stages)
} else {
  synthesize
}

# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------
write_netlist $opt(out)/$opt(top).v
if {[info exists opt(reference)]} {
  write_reference -findings $opt(reference).findings $opt(reference)
}
report_results > $opt(out)/results.rpt
report_worst_slack -max > $opt(out)/worst_slack.rpt
report_tns > $opt(out)/tns.rpt
report_checks -path_count 5 > $opt(out)/paths.rpt
report_checks -slack_max 0 -path_count 100000 -format end > $opt(out)/failing_endpoints.rpt

# failing endpoints counted pin by pin, independent of any report limit
set failing 0
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  if {[get_property $pin slack_max] < 0} {
    incr failing
  }
}
set channel [open $opt(out)/failing_count.rpt w]
puts $channel "failing endpoints $failing"
close $channel
report_cell_usage -flat > $opt(out)/cells.rpt
report_design_area > $opt(out)/area.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $opt(out)/drv.rpt

# functional bypass, port to port
if {$opt(bypass)} {
set func_in [get_ports {func_req func_we func_addr func_wdata func_wmask}]
set mem_out [get_ports {mem_req mem_we mem_addr mem_wdata mem_wmask}]
report_checks -from $func_in -to $mem_out > $opt(out)/bypass_func.rpt
report_checks -from [get_ports mem_rdata] -to [get_ports func_rdata] > $opt(out)/bypass_rdata.rpt
}
