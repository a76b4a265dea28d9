# Clock tree synthesis setup

source [file join [file dirname [info script]] hold_guard_set.tcl]
source [file join [file dirname [info script]] buffer_limit.tcl]
