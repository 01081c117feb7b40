# synthesis as tools/synth.mk runs it, then the paths behind the slack figure
# words: top sdc netlist paths threads file_list.. -- libraries..
set split [lsearch -exact $argv --]
lassign [lrange $argv 0 4] top sdc netlist paths threads
set lists [lrange $argv 5 [expr {$split - 1}]]
set libraries [lrange $argv [expr {$split + 1}] end]

foreach library $libraries {
  read_liberty $library
}

# file lists hold one source a line
set sources {}
foreach list $lists {
  set handle [open $list]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line ne "" && [lsearch -exact $sources $line] < 0} {
      lappend sources $line
    }
  }
  close $handle
}

set_thread_count $threads
set_design_rules -same_polarity
read_rtl -top $top {*}$sources
link_design $top
read_sdc $sdc
synthesize
write_verilog $netlist

report_results
report_estimate -path_count 4
report_checks -path_count $paths -format end
report_checks -path_count 2
