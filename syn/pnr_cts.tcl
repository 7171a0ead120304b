# Hook before clock tree synthesis
source [file dirname [info script]]/pnr_reset.tcl
source [file dirname [info script]]/pnr_hold_cap.tcl
