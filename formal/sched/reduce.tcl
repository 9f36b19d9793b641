# Writes hnd_pkg_small.sv: the package with the scheduler tables cut to the smallest
# size at which requests still collide (table, job table, in-flight limit, slot queue)
set sizes {TableDepth 4 NumJobs 4 MaxInFlight 2 ClosedSlotDepth 2}

set file [open hnd_pkg.sv r]
set text [read $file]
close $file

foreach {name value} $sizes {
  if {![regsub "($name = )\[0-9\]+;" $text "\\1$value;" text]} {
    error "reduce.tcl: $name not found in hnd_pkg.sv"
  }
}

set file [open hnd_pkg_small.sv w]
puts -nonewline $file $text
close $file
