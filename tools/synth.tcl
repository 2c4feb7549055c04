# Engine and beamformer synthesis on ASAP7

if {[llength $argv] < 4} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR \[THREADS\]"
  exit 2
}
lassign $argv top file_list sdc_file out_dir threads
if {$threads eq ""} {
  set threads 2
}

set platform_dir $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform_dir/lib/NLDM
set lef_dir $platform_dir/lef

# Units of the block, as placed in its core
# The engine's builds wrap ill_ste_top in u_top, and the beamformer's top is
# its core.
if {[string match ill_pwb_* $top]} {
  set core ill_pwb_top
  set unit_prefix ""
  set unit_instances {
    u_regs u_seq u_dma u_chbuf u_delay u_taps u_compound
  }
  set unit_modules {
    ill_pwb_regs ill_pwb_seq ill_pwb_dma ill_pwb_chbuf ill_pwb_delay
    ill_pwb_taps ill_pwb_compound
  }
} else {
  set core ill_ste_top
  set unit_prefix u_top/
  set unit_instances {
    u_regs u_seq u_dma u_pyramid u_tilebuf u_corr u_peak u_subpix u_strain
  }
  set unit_modules {
    ill_ste_regs ill_ste_seq ill_ste_dma ill_ste_pyramid ill_ste_tilebuf
    ill_ste_corr ill_ste_peak ill_ste_subpix ill_ste_strain
  }
  # Parts of the peak unit, kept so that its proof splits into jobs
  # The carry-save reductions stay inside their parents. Kept as modules,
  # the exact path's difference reduction carried 10,950 port bits, which
  # the router could not clear.
  lappend unit_modules \
    ill_ste_peak_tree ill_ste_peak_prep ill_ste_peak_cmp ill_ste_peak_best \
    ill_ste_peak_exact ill_ste_peak_ring ill_ste_peak_nbr ill_ste_peak_ncc \
    ill_ste_rsqrt
}
set macros {
  fakeram7_256x256 fakeram7_2048x39 fakeram7_64x256
  fakeregfile_128x64 fakeregfile_64x64
}

# Reports go to standard output, each after a line that
# tools/synth_report.py looks for.
proc section {name} {
  puts "### report $name"
}

# Read the slow-corner cells, then the macros
# The cell libraries come first because the first library sets the time unit.
puts stderr "synth: reading the SS libraries and LEF"
set_thread_count $threads
read_liberty \
    $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

# Read the wires of the process
read_lef -tech $lef_dir/asap7_tech_1x_201209.lef
read_lef -library $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef -library $lef_dir/$macro.lef
}
flow_source $platform_dir/setRC.tcl

# Bar the cells that the platform keeps out of layout
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Keep registers true to the source and the units apart
# -in_place keeps each unit's ports as the RTL declares them, so the
# equivalence check can prove the units one at a time.
set_design_rules -same_polarity
set_reset_inputs aresetn
set_keep_hierarchy -in_place [concat $core $unit_modules]

# Read the design from its file list
# A list may name further lists with -f, whose paths count from the current
# folder, or with -F, whose paths count from that list's folder.
proc read_file_list {file_list base_dir} {
  global include_dirs sources
  set list_handle [open $file_list r]
  set words {}
  foreach line [split [read $list_handle] "\n"] {
    regsub {//.*$} $line {} line
    regsub {^\s*#.*$} $line {} line
    lappend words {*}$line
  }
  close $list_handle
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f" || $word eq "-F"} {
      incr index
      set nested [file join $base_dir [lindex $words $index]]
      set nested_base [expr {$word eq "-F" ? [file dirname $nested] : "."}]
      read_file_list $nested $nested_base
    } elseif {[regexp {^\+incdir\+(.*)$} $word -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        lappend include_dirs -include [file join $base_dir $dir]
      }
    } elseif {[string match "-*" $word] || [string match "+*" $word]} {
      error "synth: option $word in $file_list is not read"
    } else {
      lappend sources [file join $base_dir $word]
    }
  }
}

set include_dirs {}
set sources {}
read_file_list $file_list .
puts stderr "synth: reading [llength $sources] sources of $top"
read_rtl -top $top {*}$include_dirs {*}$sources
read_sdc $sdc_file

# Aim 5% short of the clock
# The build trades any time it sees to spare for area, up to its own estimate
# of the layout, and the plain timing of the netlist then misses by up to a
# few per cent. The margin covers that difference and what layout loses.
set_layout_estimate -figures {derate 0.05}

# Build and write
# The stages guide the equivalence checks and leave the netlist as it is.
file mkdir $out_dir
puts stderr "synth: building $top"
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v
puts stderr "synth: wrote $out_dir/$top.v"

# Reports
section results
report_results
section worst_slack
report_worst_slack -max -digits 1
section failing
report_checks -path_count 100000 -format end -slack_max 0 -digits 1
foreach unit $unit_instances {
  section "unit_paths $unit"
  report_checks -path_count 10 -digits 1 -to [get_cells $unit_prefix$unit/*]
}
section "unit_paths ports"
report_checks -path_count 3 -digits 1 -to [all_outputs]
section estimate
report_estimate -path_count 4
section cells
report_cell_usage
section end
