# Booth multipliers

# Bring the design to the point where the coarse script would run booth. Run
# proc without ROM inference so that the NCO quarter-wave tables stay logic,
# because the flow counts each one as a 9,472-bit memory and stops on
# SYNTH_MEMORY_MAX_BITS, which must keep guarding the RAM arrays.
yosys proc -norom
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
