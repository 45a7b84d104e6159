# Synthesis at the slow corner

lassign $argv top file_list sdc out threads kept macros
file mkdir $out

# Read a file list, with nested -F lists relative to their own folder
proc read_list {path} {
  set folder [file dirname $path]
  set files {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "-F *" $line]} {
      lappend files {*}[read_list [file join $folder [string trim [string range $line 3 end]]]]
    } else {
      lappend files [file join $folder $line]
    }
  }
  close $handle
  return $files
}

# Load the slow-corner cells first, so they set the time unit, then the macros
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz
               SEQ_RVT_SS_nldm_220123.lib} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach macro [split $macros ,] {
  read_liberty $lib_dir/$macro.lib
}
read_lef $::env(FLOW_HOME)/platforms/asap7/lef/asap7_tech_1x_201209.lef

# Keep to the cells that the layout flow accepts
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Keep the module of each cell for the counts by unit, and optimise across borders
set_keep_hierarchy -all -across

# Keep the named modules with the ports of their text, so each can be proved on its own
if {$kept ne ""} {
  set_keep_hierarchy -ports {*}$kept
}

# Read the design with the RAM wrapper on macros
# Every other array is built from flops and infers no memory, because those
# arrays are register files read or written at several places at once (line
# table, FIR partial sums), which no single-port macro can hold.
read_rtl -top $top -define KDB_MACROS -arrays registers {*}[read_list $file_list]
set_design_rules -same_polarity
set_thread_count $threads
read_sdc $sdc

# Build, with the inner stages that guide the equivalence check
puts "synthesizing $top"
synthesize -stages $out/stages

# Write results
report_results > $out/results.txt
report_wns -digits 1 > $out/wns.txt
report_tns -digits 1 > $out/tns.txt
report_checks -path_count 20000 -format end -digits 1 > $out/endpoints.txt
report_checks -path_count 5 -digits 1 > $out/paths.txt
report_estimate > $out/estimate.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
write_netlist -flat -paths $out/$top.v
if {$kept ne ""} {
  write_netlist $out/${top}_hier.v
}
puts "synthesis of $top done"
