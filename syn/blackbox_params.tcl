# BLACK-BOX PARAMETERS
# read_slang puts every parameter of a black-boxed unit on its instances, localparams
# included, and the Verilog reader of OpenROAD refuses a parameterized instance. They are
# dropped here. Each unit is synthesized on its own with its default parameters, which are
# the values at NUM_PE = 24.
foreach unit $::env(SYNTH_BLACKBOXES) {
  set definition [tee -q -s result.string dump =$unit]
  foreach {line name} [regexp -all -inline -line {^\s*parameter \\(\S+)} $definition] {
    setparam -unset $name t:$unit
  }
}
