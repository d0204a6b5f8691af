# =============================================================================
# sta_synth.tcl : setup slack and stream paths of the synthesized netlist
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Resets are unbuffered before placement, so reset paths into registers are
# not timed here. Reset to the gated ready and valid outputs stays timed.
set_false_path -from [get_ports i_rst_n] -to [all_registers]

# -----------------------------------------------------------------------------
# Setup slack
# -----------------------------------------------------------------------------
puts "rbl_cells [llength [get_cells -hierarchical *]]"
foreach scene $::env(CORNERS) {
  puts "rbl_wns_$scene"
  report_checks -path_delay max -scenes $scene -format slack_only -digits 3
}
report_checks -path_delay max -scenes slow -format end -group_path_count 10 -digits 3
report_checks -path_delay max -scenes slow -digits 3

# -----------------------------------------------------------------------------
# Stream handshake paths
# -----------------------------------------------------------------------------
# A ready must never depend on its own stream's valid, data, user or last, and
# the output stream must never depend on the sink's ready. Each port is looked
# up alone, because an empty -from or -to list would leave the search open.
proc rbl_stream_paths {check from_names to_names} {
  foreach name [concat $from_names $to_names] {
    if {[llength [get_ports -quiet $name]] == 0} {
      puts "rbl_stream_paths $check missing port $name"
      return
    }
  }
  set to [get_ports $to_names]

  set pairs {}
  foreach from [get_ports $from_names] {
    foreach path_end [find_timing_paths -from $from -to $to -unconstrained \
                        -group_path_count 10000 -endpoint_path_count 1] {
      set end [get_full_name [get_property $path_end endpoint]]
      lappend pairs "[get_full_name $from] $end"
    }
  }
  set pairs [lsort -unique $pairs]

  puts "rbl_stream_paths $check [llength $pairs]"
  foreach pair $pairs {
    puts "rbl_stream_path $check $pair"
  }
  if {[llength $pairs] > 0} {
    report_checks -from [get_ports $from_names] -to $to -unconstrained -digits 3
  }
}

rbl_stream_paths in \
  {i_s_axis_tvalid i_s_axis_tdata* i_s_axis_tuser* i_s_axis_tlast} \
  {o_s_axis_tready}
rbl_stream_paths out \
  {i_m_axis_tready} \
  {o_m_axis_tvalid o_m_axis_tdata* o_m_axis_tuser* o_m_axis_tlast}
