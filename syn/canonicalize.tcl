# Shared modules, constant tables and Booth multipliers

# Compare module bodies by their RTLIL with the module name and the private
# names renumbered, because those names carry design-wide counters.
proc module_text {module} {
  set text [tee -q -s result.string dump $module]

  # Number the private names in declaration order
  set names {}
  set count 0
  foreach line [split $text "\n"] {
    if {[regexp {^\s*(?:wire|memory|cell|process)\s(?:.*\s)?(\$\S+)$} $line -> name]} {
      if {![dict exists $names $name]} {
        dict set names $name "\$~[incr count]"
      }
    }
  }

  # Rename them and the module itself
  set tokens [regexp -all -inline {[^\s"]+|[\s"]+} $text]
  set renamed [lmap token $tokens {
    if {[dict exists $names $token]} {
      dict get $names $token
    } else {
      set token
    }
  }]
  set text [join $renamed ""]

  # Drop the design counter and the module name
  set text [regsub -line {^autoidx \d+$} $text ""]
  if {[regsub -line {^module \S+$} $text {module \\~self} text] != 1} {
    error "canonicalize: no single module in the dump of $module"
  }
  return $text
}

# Count instances per shared module
set ::module_instances {}
proc instances_of {module} {
  global module_instances
  if {[dict exists $module_instances $module]} {
    return [dict get $module_instances $module]
  }
  return 1
}

# Merge every module into the first one of its source module with the same body,
# and repeat so that the parents of merged modules can merge too. The slang front
# end writes one module per instance, and without this every tone of a per-tone
# unit would be synthesized again.
proc share_modules {} {
  global module_instances
  set shared 0
  while {1} {
    # Group the modules by their source module
    set groups {}
    foreach line [split [tee -q -s result.string ls] "\n"] {
      if {[regexp {^\s+(\S+)$} $line -> module]} {
        set split [string first "\$" $module]
        if {$split > 0} {
          dict lappend groups [string range $module 0 [expr {$split - 1}]] $module
        }
      }
    }

    # Map each copy to the first module of its group with the same text
    set map {}
    dict for {source modules} $groups {
      if {[llength $modules] < 2} {
        continue
      }
      set first {}
      foreach module [lsort -dictionary $modules] {
        set text [module_text $module]
        if {[dict exists $first $text]} {
          lappend map $module [dict get $first $text]
        } else {
          dict set first $text $module
        }
      }
    }
    if {[llength $map] == 0} {
      break
    }

    # Retype the instances of each copy and drop the copy
    set arguments {}
    foreach {copy original} $map {
      lappend arguments -map $copy $original
    }
    chtype {*}$arguments
    foreach {copy original} $map {
      dict set module_instances $original \
        [expr {[instances_of $original] + [instances_of $copy]}]
      delete $copy
      incr shared
    }
  }
  puts "canonicalize: shared $shared modules with an identical copy"
}

share_modules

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

# List the multipliers with their operand and product widths and instance count
set report [open $::env(REPORTS_DIR)/synth_multipliers.txt w]
foreach path [split [string trim [tee -q -s result.string select -list t:\$mul]] "\n"] {
  if {$path eq ""} {
    continue
  }
  set slash [string first "/" $path]
  set module [string range $path 0 [expr {$slash - 1}]]
  set cell [string range $path [expr {$slash + 1}] end]
  set sign [expr {[rtlil::get_param -uint $module $cell A_SIGNED] ? "signed" : "unsigned"}]
  puts $report [format "%s %s %dx%d %d %s %d" $module [rtlil::get_attr -string $module $cell src] \
    [rtlil::get_param -uint $module $cell A_WIDTH] [rtlil::get_param -uint $module $cell B_WIDTH] \
    [rtlil::get_param -uint $module $cell Y_WIDTH] $sign [instances_of $module]]
}
close $report

# Map them all ahead of alumacc. The hierarchical flow runs its first coarse pass
# without SYNTH_ARGS, and alumacc there folds each product into a $macc that booth
# then leaves as an array multiplier. Booth sums its rows in a full-adder tree
# that ends in one $add, which the flow maps to a Kogge-Stone carry lookahead.
yosys booth

# Fail on any multiplier that booth declined
yosys select -assert-none t:\$mul r:A_WIDTH>=4 %i r:B_WIDTH>=4 %i r:Y_WIDTH>=8 %i
