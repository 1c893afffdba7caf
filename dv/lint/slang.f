// casts to parameter widths are no-ops at some builds and needed at others
-Wno-useless-cast

// a unique case keeps a default arm so that codes outside the enumeration drive known values
-Wno-case-redundant-default
