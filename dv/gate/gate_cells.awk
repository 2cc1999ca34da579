# ============================================================================
# gate_cells.awk : cell and macro counts of the elaborated netlist
# ============================================================================

# Counts every module's own cells and macros, then multiplies the units by
# their instance count in jx_top, because each unit is defined only once.
/^module / {
  name = $2
  sub(/\(.*/, "", name)
}

/^ *[A-Za-z0-9_]+_ASAP7_75t_R / { cells[name]++ }
/^ *fake(ram7|regfile)_[0-9x]+ / { macros[name, $1]++; kinds[$1] = 1 }
name == "jx_top" && $1 ~ /^jx_[a-z_]+$/ { units[$1]++ }

END {
  total = cells["jx_top"]
  for (kind in kinds) count[kind] = macros["jx_top", kind]
  for (unit in units) {
    total += units[unit] * cells[unit]
    for (kind in kinds) count[kind] += units[unit] * macros[unit, kind]
  }
  printf "%d standard cells in the elaborated netlist\n", total
  for (kind in kinds) printf "%-20s %5d instances\n", kind, count[kind]
}
