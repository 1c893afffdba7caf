source [file join [file dirname [file normalize [info script]]] .. macro_columns.tcl]

# loader RAMs on the left beside the AXI read path, the reducer's chain RAMs back to back in
# the middle, the bucket RAM and the retry slots on the right
macro_columns::place {
  left {{^u_loader\.}}
  inner_left {{^u_reduce\.u_chain_a\.}}
  inner_right {{^u_reduce\.u_chain_b\.}}
  right {{^u_buckets\.} {^u_sched\.}}
}
