# Black boxes of a synthesis in parts

foreach module [env_var_or_empty SYNTH_BLACKBOXES] {
  # keep_hierarchy stops on an instanced box without a gate count. The count itself does not
  # matter because the box's parent is the top, which is always kept.
  rtlil::set_attr -mod -uint $module gate_cost_equivalent 1

  # The part is synthesized once at the parameters it is given, and OpenSTA reads no parameter
  # list on an instance, so the instances lose theirs
  set text [tee -q -s result.string dump =$module]
  foreach {line name} [regexp -all -inline -line {^\s*parameter \\(\S+)} $text] {
    setparam -unset $name t:$module
  }
}
