# Netlist of a layout for the equivalence check, run as: laypnr -exit tools/eq_netlist.tcl
#
# Reads EQ_ODB and writes EQ_VERILOG without the cells whose pins are all power or ground (taps,
# fillers, decaps), because they have no Liberty model. A cell with a signal pin always stays.

puts "eq: reading $::env(EQ_ODB)"
read_db $::env(EQ_ODB)

# Collect the masters without a signal pin
set physical {}
foreach lib [[ord::get_db] getLibs] {
  foreach master [$lib getMasters] {
    set signals 0
    foreach mterm [$master getMTerms] {
      if {[$mterm getSigType] ni {POWER GROUND}} {
        incr signals
      }
    }
    if {$signals == 0} {
      lappend physical [$master getName]
    }
  }
}

# Count their instances
set counts [dict create]
foreach inst [[[[ord::get_db] getChip] getBlock] getInsts] {
  set name [[$inst getMaster] getName]
  if {$name in $physical} {
    dict incr counts $name
  }
}
dict for {name count} $counts {
  puts "eq: leaving out $count $name"
}

write_verilog -remove_cells $physical $::env(EQ_VERILOG)
puts "eq: wrote $::env(EQ_VERILOG)"
