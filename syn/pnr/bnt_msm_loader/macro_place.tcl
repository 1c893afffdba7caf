source [file join [file dirname [file normalize [info script]]] .. macro_columns.tcl]

# coordinate RAMs at the edges, the scalar RAM's eight columns in the middle
macro_columns::place {
  left {{^u_x_ram\.}}
  inner_left {{^u_scalar_ram\..*g_column\\?\[[0-3]\\?\]}}
  inner_right {{^u_scalar_ram\..*g_column\\?\[[4-7]\\?\]}}
  right {{^u_y_ram\.}}
}
