`verilator_config

// Every unit includes the shared field and register definitions and uses only its own.
// The match on any text is needed, or the waiver holds for the first inclusion alone.
lint_off -rule UNUSEDPARAM -file "*rtl/include/om_*.vh" -match "*"
