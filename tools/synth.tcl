# Synthesis and timing of one build, run as: gatesyn tools/synth.tcl
#
# Every setting comes from the environment, set by the synth and pnr targets of the Makefile:
#   SYN_TOP, SYN_FILE_LIST, SYN_PARAMS (NAME=VALUE, comma-separated), SYN_LIBS, SYN_MACRO_LIBS,
#   SYN_MODEL_DIR (folder of the macros' simulation models, which are not read), SYN_BLACKBOXES
#   (modules kept as black boxes), SYN_DONT_USE, SYN_SDC, SYN_MEMORY_MAX_BITS, SYN_THREADS,
#   SYN_OUT, SYN_PATHS (paths reported), SYN_STAGES (1 writes the inner stages to SYN_OUT/stages
#   for the equivalence check, without changing the netlist)

proc setting {name {fallback ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  if {$fallback eq ""} {
    error "synth: $name is not set"
  }
  return $fallback
}

# Expand a file list, with nested -f lists, paths from the current folder
proc list_files {path} {
  set files {}
  set handle [open $path r]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*$|#.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      lappend files {*}[list_files $nested]
    } else {
      lappend files $line
    }
  }
  close $handle
  return $files
}

set top [setting SYN_TOP]
set out [setting SYN_OUT]
set path_count [setting SYN_PATHS 40]
set model_dir [setting SYN_MODEL_DIR none]
file mkdir $out

puts "synth: reading the libraries"
set_thread_count [setting SYN_THREADS 4]
foreach lib [concat [setting SYN_LIBS] [setting SYN_MACRO_LIBS none]] {
  if {$lib ne "none"} {
    read_liberty $lib
  }
}
set_dont_use [setting SYN_DONT_USE]

puts "synth: reading the design, top $top"
set_memory_limit [setting SYN_MEMORY_MAX_BITS 4096]
foreach param [split [setting SYN_PARAMS none] ","] {
  if {$param ne "none" && $param ne ""} {
    read_rtl -parameter $param
  }
}
foreach module [setting SYN_BLACKBOXES none] {
  if {$module ne "none"} {
    read_rtl -blackbox $module
  }
}
set sources {}
foreach file [list_files [setting SYN_FILE_LIST]] {
  if {[file dirname $file] ne $model_dir} {
    lappend sources $file
  }
}
read_rtl -top $top -ignore_assertions $sources
set_design_rules -same_polarity
read_sdc [setting SYN_SDC]

puts "synth: synthesizing"
if {[setting SYN_STAGES 0] eq "1"} {
  synthesize -stages $out/stages
} else {
  synthesize
}
write_verilog $out/netlist.v

puts "synth: writing the reports"
puts "== memories"
report_memories
puts "== end memories"
puts "== area"
stat
puts "== end area"
puts "== endpoints"
report_checks -path_count 20000 -format end
puts "== end endpoints"
puts "== paths"
report_checks -path_count $path_count
puts "== end paths"
puts "== reset"
set reset [get_ports -quiet i_rst_n]
if {[llength $reset] > 0} {
  report_checks -from $reset -path_count 3
}
puts "== end reset"
