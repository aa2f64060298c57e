# Constant tables and Booth multipliers

# Turn processes into cells
yosys proc

# Map constant tables to logic. The front end turns each NCO quarter-wave table
# into a 9,472-bit ROM, and the flow would stop on SYNTH_MEMORY_MAX_BITS, which
# must keep guarding the RAM arrays that have write ports.
yosys memory_collect
yosys memory_map t:\$mem_v2 r:WR_PORTS=0 %i

# Reduce widths as the coarse script does before booth
yosys opt_expr
yosys opt_clean
yosys opt -nodffe -nosdff
yosys wreduce
yosys peepopt
yosys opt_clean

# List the multipliers with their operand and product widths
set report [open $::env(REPORTS_DIR)/synth_multipliers.txt w]
foreach path [split [string trim [tee -q -s result.string select -list t:\$mul]] "\n"] {
  if {$path eq ""} {
    continue
  }
  set slash [string first "/" $path]
  set module [string range $path 0 [expr {$slash - 1}]]
  set cell [string range $path [expr {$slash + 1}] end]
  set sign [expr {[rtlil::get_param -uint $module $cell A_SIGNED] ? "signed" : "unsigned"}]
  puts $report [format "%s %s %dx%d %d %s" $module [rtlil::get_attr -string $module $cell src] \
    [rtlil::get_param -uint $module $cell A_WIDTH] [rtlil::get_param -uint $module $cell B_WIDTH] \
    [rtlil::get_param -uint $module $cell Y_WIDTH] $sign]
}
close $report

# Map them all ahead of alumacc. The hierarchical flow runs its first coarse pass
# without SYNTH_ARGS, and alumacc there folds each product into a $macc that booth
# then leaves as an array multiplier.
yosys booth

# Fail on any multiplier that booth declined
yosys select -assert-none t:\$mul r:A_WIDTH>=4 %i r:B_WIDTH>=4 %i r:Y_WIDTH>=8 %i
