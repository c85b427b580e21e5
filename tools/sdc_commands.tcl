# commands of an SDC file with their values worked out, one a line: tclsh tools/sdc_commands.tcl SDC
# objects print as kind:name,name, so that a written SDC can be brought to the same form
set source [lindex $argv 0]

proc object_list {kind names} {
  foreach name $names {
    if {[string match -* $name]} {
      error "$kind query with option $name"
    }
  }
  return [list "$kind:[join [lsort [concat {*}$names]] ,]"]
}

foreach kind {ports pins cells nets clocks} {
  proc get_$kind {args} "object_list $kind \$args"
}
foreach kind {inputs outputs clocks} {
  proc all_$kind {args} "return [list [list $kind:*]]"
}

# no design is read, so a register query finds nothing
proc all_registers {args} {
  return {}
}

# every other command is one of the file's constraints
proc unknown {command args} {
  set words [list $command]
  foreach word $args {
    if {[llength $word] > 1} {
      set word [join $word ,]
    }
    if {$word eq "" || [regexp {\s} $word]} {
      error "cannot print argument '$word' of $command"
    }
    lappend words $word
  }
  puts [join $words " "]
}

if {[catch {source $source} message]} {
  puts stderr "$source: $message"
  exit 1
}
