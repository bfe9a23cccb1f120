# cells, registers and macros of each kept unit, from the cell report at the end of the log

$1 == "===" {
  module = $2
  next
}

module == "" || module == "design" || NF != 3 {
  next
}

$3 == "cells" {
  cells[module] = $1
  next
}

$2 == "-" && $3 ~ /^en_/ {
  places[$3] += $1
  next
}

$3 ~ /^(ASYNC_)?DFF|^DHL|^DLL|^SDF/ {
  registers[module] += $1
}

$3 ~ /^fake(ram|regfile)/ {
  macros[module] += $1
}

END {
  for (module in cells) {
    unit = module
    sub(/(__|\$).*/, "", unit)
    count = (module in places) ? places[module] : 1
    unit_places[unit] += count
    unit_cells[unit] += count * cells[module]
    unit_registers[unit] += count * registers[module]
    unit_macros[unit] += count * macros[module]
    listed[unit] = 1
  }

  printf "%-10s %9s %10s %10s %7s\n", "unit", "instances", "cells", "registers", "macros"
  total = split(units, order, " ")
  for (name in listed) {
    if (index(" " units " ", " " name " ") == 0) {
      order[++total] = name
    }
  }
  for (i = 1; i <= total; i++) {
    unit = order[i]
    if (!(unit in listed)) {
      continue
    }
    printf "%-10s %9d %10d %10d %7d\n", unit, unit_places[unit], unit_cells[unit],
        unit_registers[unit], unit_macros[unit]
    sum_cells += unit_cells[unit]
    sum_registers += unit_registers[unit]
    sum_macros += unit_macros[unit]
  }
  printf "%-10s %9s %10d %10d %7d\n", "total", "", sum_cells, sum_registers, sum_macros
}
