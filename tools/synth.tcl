# Synthesis of one top for make synth, with each report under a "== name" line

set options [dict create -top "" -out "" -sdc "" -threads 1 -paths 20 -reference 0 -seed 0 -period ""]
set libraries {}
set dont_use {}
set sources {}
set includes {}
set defines {}
set params {}

# File lists as the simulator and lint read them
proc read_file_list {path base} {
  global sources includes defines params
  set channel [open $path r]
  set text [read $channel]
  close $channel
  regsub -all {//[^\n]*} $text "" text
  regsub -all {#[^\n]*} $text "" text
  set words [regexp -all -inline {\S+} $text]
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    switch -glob -- $word {
      -f {
        incr index
        read_file_list [file join $base [lindex $words $index]] .
      }
      -F {
        incr index
        set nested [file join $base [lindex $words $index]]
        read_file_list $nested [file dirname $nested]
      }
      +incdir+* {
        foreach folder [lrange [split $word +] 2 end] {
          if {$folder ne ""} {
            lappend includes [file normalize [file join $base $folder]]
          }
        }
      }
      +define+* {
        foreach name [lrange [split $word +] 2 end] {
          if {$name ne ""} {
            lappend defines $name
          }
        }
      }
      -D* {
        lappend defines [string range $word 2 end]
      }
      -G* {
        lappend params [string range $word 2 end]
      }
      -* {
        error "file list $path: option $word is not understood"
      }
      default {
        lappend sources [file join $base $word]
      }
    }
  }
}

# Command line
for {set index 0} {$index < [llength $argv]} {incr index} {
  set key [lindex $argv $index]
  incr index
  if {$index >= [llength $argv]} {
    error "option $key needs a value"
  }
  set value [lindex $argv $index]
  switch -- $key {
    -top - -out - -sdc - -threads - -paths - -reference - -seed - -period {
      dict set options $key $value
    }
    -lib {
      lappend libraries $value
    }
    -dont_use {
      lappend dont_use $value
    }
    -f {
      read_file_list $value .
    }
    -F {
      read_file_list $value [file dirname $value]
    }
    -source {
      lappend sources $value
    }
    -define {
      lappend defines $value
    }
    -param {
      lappend params $value
    }
    default {
      error "unknown option $key"
    }
  }
}
foreach key {-top -out -sdc} {
  if {[dict get $options $key] eq ""} {
    error "option $key is required"
  }
}
if {[llength $libraries] == 0 || [llength $sources] == 0} {
  error "no Liberty file or no source given"
}
set top [dict get $options -top]
set out [dict get $options -out]
file mkdir $out

# Libraries, standard cells first because the first file sets the time unit
foreach library $libraries {
  read_liberty $library
}
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}
set_thread_count [dict get $options -threads]

# Design
set read_options [list -top $top]
foreach folder [lsort -unique $includes] {
  lappend read_options -include $folder
}
foreach name $defines {
  lappend read_options -define $name
}
foreach param $params {
  lappend read_options -parameter $param
}
read_rtl {*}$read_options {*}$sources
set_reset_inputs rst_n

# Registers keep their polarity so that the netlist can be proved against the RTL
set_design_rules -same_polarity
read_sdc [dict get $options -sdc]

# With -reference 1 the stages and the reference let eqcheck prove this netlist, or its routed
# form, against the RTL
set build_options [list -seed [dict get $options -seed]]
if {[dict get $options -period] ne ""} {
  lappend build_options -period [dict get $options -period]
}
if {[dict get $options -reference]} {
  lappend build_options -stages $out/stages
}
synthesize {*}$build_options
write_netlist $out/$top.v
if {[dict get $options -reference]} {
  write_reference -findings $out/ref.findings $out/ref.v
}

# Reports
puts "== results"
report_results
puts "== worst setup slack"
report_worst_slack
puts "== endpoints"
report_checks -path_count [dict get $options -paths] -format end
puts "== failing endpoints"
report_checks -slack_max 0 -path_count 5000 -format end
puts "== worst path"
report_checks
puts "== memories"
report_memories
puts "== design rules"
report_check_types
puts "== cells"
report_cell_usage
puts "== estimate"
report_estimate
puts "== end"
