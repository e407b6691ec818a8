# Cells, flops and macros by unit from a hierarchical Yosys stat report
# A module's own counts exclude its submodules.

/^=== design hierarchy ===/ { done = 1 }
done { next }

/^=== .* ===$/ {
  module = $2
  order[++modules] = module
  next
}

module == "" { next }
$NF == "cells" { cells[module] = $1; area[module] = $2 + 0 }
$NF ~ /^DFF/ { flops[module] += $1 }
$NF ~ /^fake/ { macros[module] += $1 }

END {
  for (i = 1; i <= modules; i++) {
    module = order[i]
    name = module
    if (name ~ /\$/) sub(/^.*\.u_/, "", name)
    else name = "top"
    own = cells[module]
    if (name == "top" && own == 0) continue
    printf "unit %s cells %d flops %d macros %d area_um2 %.0f\n", name, own, flops[module], macros[module], area[module]
    total += own
    total_flops += flops[module]
    total_macros += macros[module]
    total_area += area[module]
  }
  printf "total cells %d flops %d macros %d area_um2 %.0f\n", total, total_flops, total_macros, total_area
}
