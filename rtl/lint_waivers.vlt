`verilator_config

// Every unit includes the shared field and register definitions and uses only its own.
// The match on any text is needed, or the waiver holds for the first inclusion alone.
lint_off -rule UNUSEDPARAM -file "*rtl/include/om_*.vh" -match "*"

// om_acl takes the synchronized reset as data into its falling-edge reset register, which releases its own
// registers half a cycle later.
lint_off -rule SYNCASYNCNET -file "*rtl/common/om_rst_sync.v" -match "*u_rst_sync.sync_q*"
