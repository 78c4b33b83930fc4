# Synthesis for sign-off

# Keep each register in its own polarity and save the stages for the equivalence check
lassign $argv top llids outdir threads
set stages_dir [file normalize $outdir/stages]
file mkdir $stages_dir
set_design_rules -same_polarity
rename synthesize synthesize_plain
proc synthesize {args} {
  synthesize_plain {*}$args -stages $::stages_dir
}

# Run the project synthesis script unchanged
source [file join [file dirname [file normalize [info script]]] synth.tcl]
