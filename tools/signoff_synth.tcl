# Synthesis for sign-off

# Save the stages of the run as hints for the equivalence check
lassign $argv top llids outdir threads
set stages_dir [file normalize $outdir/stages]
file mkdir $stages_dir
rename synthesize synthesize_plain
proc synthesize {args} {
  synthesize_plain {*}$args -stages $::stages_dir
}

# Run the project synthesis script unchanged
source [file join [file dirname [file normalize [info script]]] synth.tcl]
