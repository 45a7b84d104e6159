# Sign-off figures of the routed transmit sequencer

# Time the fault clamp's clear as a source of its own beside the reset
set clear_sources {{fault clamp} *u_fault_sync?release_chain*}

source [file join [file dirname [info script]] signoff.tcl]
