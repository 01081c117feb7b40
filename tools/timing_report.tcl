# time a synthesized netlist as it stands and list its worst endpoints
# words: top netlist sdc paths libraries..
lassign $argv top netlist sdc paths
set libraries [lrange $argv 4 end]

foreach library $libraries {
  read_liberty $library
}
read_verilog $netlist
link_design -as_written $top
read_sdc $sdc

report_checks -path_count $paths -format end -slack_max 0
report_checks -path_count 3
