# Each clocked module of BLACK_BOX_MODULES is replaced by a box with its ports,
# a register on every input bit and a register on every output bit, all on clk.
# Paths into the box then end at a register and paths out of it start at one,
# as at a registered boundary. The box stays in the hierarchy, so that its
# registers keep their names. The stock black box would keep the parameter
# list of every instance, which the Verilog reader of OpenSTA does not take.
set listing [tee -q -s result.string ls]
set boxes {}
foreach name $::env(BLACK_BOX_MODULES) {
  foreach line [split $listing "\n"] {
    set module [string trim $line]
    if {$module eq $name || [string first "$name\$" $module] == 0} {
      lappend boxes $module
    }
  }
}
if {[llength $boxes] == 0} {
  error "no module of $::env(BLACK_BOX_MODULES) to black-box"
}

set text ""
set clocked {}
foreach module $boxes {
  yosys cd $module
  set ports [tee -q -s result.string dump x:*]
  yosys cd ..

  # ports as direction, width and name
  set names {}
  set declarations ""
  set inputs {}
  set outputs {}
  set out_width 0
  set in_width 0
  set clock 0
  foreach {all width direction port} [regexp -all -inline -line \
      {^\s*wire (?:width (\d+) )?(?:upto )?(?:signed )?(input|output|inout) \d+ \\(\S+)$} $ports] {
    if {$width eq ""} {
      set width 1
    }
    lappend names $port
    if {$direction eq "output"} {
      append declarations "  output reg \[[expr {$width - 1}]:0\] $port;\n"
      lappend outputs $port
      incr out_width $width
    } else {
      append declarations "  input wire \[[expr {$width - 1}]:0\] $port;\n"
      if {$port eq "clk"} {
        set clock 1
      } else {
        append declarations "  reg \[[expr {$width - 1}]:0\] box_in_$port;\n"
        lappend inputs $port
        incr in_width $width
      }
    }
  }
  if {!$clock || [llength $inputs] == 0 || $out_width == 0} {
    puts "kept $module, which has no clock"
    continue
  }
  lappend clocked $module

  # every output bit takes one input register and the parity of all of them
  set flat "{[join [lmap port $inputs {string cat box_in_$port}] {, }]}"
  append text "module \\$module ([join $names {, }]);\n$declarations"
  set copies [expr {($out_width + $in_width - 1) / $in_width}]
  append text "  wire \[[expr {$copies * $in_width - 1}]:0\] box_spread = {$copies {$flat}};\n"
  append text "  wire box_parity = ^$flat;\n"
  append text "  always @(posedge clk) begin\n"
  foreach port $inputs {
    append text "    box_in_$port <= $port;\n"
  }
  append text "    {[join $outputs {, }]} <= box_spread\[[expr {$out_width - 1}]:0\] ^ {$out_width {box_parity}};\n"
  append text "  end\nendmodule\n"
}

set path $::env(RESULTS_DIR)/black_box.v
set file [open $path w]
puts -nonewline $file $text
close $file
read_verilog -overwrite $path
foreach module $clocked {
  puts "black box $module"
  yosys cd $module
  setattr -mod -set keep_hierarchy 1
  yosys cd ..
}
