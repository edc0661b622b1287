# =============================================================================
# kkp_eq_netlist.awk : one module of a netlist, for its own check
# =============================================================================

# Variable module: the definition to keep. Every other definition is left
# out, so that the instances of other kept modules are black boxes.

/^module / {
  name = $2
  sub(/\(.*/, "", name)
  sub(/^\\/, "", name)
  skip = (name != module)
}

!skip {
  print
}

/^endmodule/ {
  skip = 1
}
