# Writes a copy of the package with the scheduler sizes cut down
# usage: tcl reduce.tcl <output> <name> <value> ...
set out [lindex $argv 0]
set sizes [lrange $argv 1 end]

set file [open hnd_pkg.sv r]
set text [read $file]
close $file

foreach {name value} $sizes {
  if {![regsub "($name = )\[0-9\]+;" $text "\\1$value;" text]} {
    error "reduce.tcl: $name not found in hnd_pkg.sv"
  }
}

set file [open $out w]
puts -nonewline $file $text
close $file
