/^=== design hierarchy ===/ {
  module = ""
  next
}

/^=== .* ===$/ {
  module = $2
  cells[module] = 0
  flops[module] = 0
  order[++count] = module
  next
}

module != "" && $NF == "cells" {
  cells[module] = $1
}

module != "" && $NF ~ /^(DFF|SDF|ASYNC_DFF)/ {
  flops[module] += $1
}

module != "" && /Chip area for module/ {
  area[module] = $NF
}

END {
  printf "\n%-48s %10s %10s %12s\n", "module (own cells only)", "cells", "flops", "area (um2)"
  for (i = 1; i <= count; i++) {
    name = order[i]
    printf "%-48s %10d %10d %12.1f\n", name, cells[name], flops[name], area[name]
  }
}
