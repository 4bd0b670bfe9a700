# Every instance of a module in BLACK_BOX_MODULES arrives from the frontend as
# an empty cell with its parameters. It is retyped to the timing model cell
# of the entry whose parameters it carries, so that STA times the paths
# through it from the model. A model is found in MODEL_DIR under the names of
# BOX_MODELS, with its module and parameters in a file of its own.
set models {}
foreach cell $::env(BOX_MODELS) {
  set file [open $::env(MODEL_DIR)/$cell.params]
  set words [string trim [read $file]]
  close $file
  dict set models $cell [list [lindex $words 0] [lrange $words 1 end]]
}

# instances as name and parameter list, grouped by module and parameter set
proc box_instances {module} {
  set text [tee -q -s result.string dump t:$module]
  set groups {}
  foreach block [regexp -all -inline -line "^  cell \\\\$module \[^\\n\]*\\n(?:    \[^\\n\]*\\n)*  end$" $text] {
    set parameters {}
    foreach {all name value} [regexp -all -inline -line {^    parameter \\(\S+) (\S+)$} $block] {
      lappend parameters $name $value
    }
    dict lappend groups [lsort -stride 2 -index 0 $parameters] [lindex [split $block] 4]
  }
  return $groups
}

# a listed module that the entry does not contain is passed over
set report ""
foreach module $::env(BLACK_BOX_MODULES) {
  set groups [box_instances $module]
  dict for {parameters names} $groups {
    set found {}
    dict for {cell item} $models {
      lassign $item model_module model_parameters
      if {$model_module ne $module} {
        continue
      }
      set same 1
      foreach {name value} $model_parameters {
        if {[dict exists $parameters $name] && [dict get $parameters $name] != $value} {
          set same 0
        }
      }
      if {$same} {
        lappend found $cell
      }
    }
    if {[llength $found] != 1} {
      error "black_box.tcl: [expr {[llength $found] ? {several entries} : {no entry}}] of $module\
        for [lindex $names 0] with $parameters [join $found { }]"
    }
    set cell [lindex $found 0]

    # the group is selected by its integer parameters, and must be selected whole
    set selection "t:$module"
    set unset {}
    foreach {name value} $parameters {
      if {[string is integer -strict $value]} {
        append selection " r:$name=$value %i"
      }
      lappend unset -unset $name
    }
    set count [tee -q -s result.string select -count {*}$selection]
    if {![regexp {^(\d+) } [string trim $count] -> count] || $count != [llength $names]} {
      error "black_box.tcl: the parameters of $module do not pick out [lindex $names 0] alone"
    }
    chtype -set $cell {*}$selection
    setparam {*}$unset t:$cell
    append report "$module $cell [llength $names]\n"
    puts "black box $module as $cell, [llength $names] instances"
  }
}

if {$report eq ""} {
  error "black_box.tcl: no instance of $::env(BLACK_BOX_MODULES) to box"
}

# Ports must match the model by name and width. A connection to a port that
# the model lacks stops hierarchy, and a width that differs is resized with a
# warning, which fails here. Every model input must be connected.
set log [tee -q -s result.string hierarchy -check]
set resized [regexp -all -inline -line {Resizing cell port .*$} $log]
if {[llength $resized] > 0} {
  error "black_box.tcl: port widths differ from the model: [lindex $resized 0]"
}
foreach line [split [string trim $report] "\n"] {
  set cell [lindex $line 1]
  set inputs [regexp -all -inline -line {^\s*wire (?:width \d+ )?input \d+ \\(\S+)$} \
    [tee -q -s result.string dump $cell/x:*]]
  set text [tee -q -s result.string dump t:$cell]
  foreach {all port} $inputs {
    set connected [regexp -all -line "^    connect \\\\$port " $text]
    set instances [regexp -all -line "^  cell \\\\$cell " $text]
    if {$connected != $instances} {
      error "black_box.tcl: input $port of $cell is open on [expr {$instances - $connected}] instances"
    }
  }
}

set file [open $::env(RESULTS_DIR)/boxes.txt w]
puts -nonewline $file $report
close $file
