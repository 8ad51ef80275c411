`verilator_config

// The shared packages hold every build constant and type, and each unit
// reads only some of them.
lint_off -rule UNUSEDPARAM -file "rtl/pkg/*"

// Helper functions take a whole micro-op or register struct and read only
// the fields they need.
lint_off -rule UNUSEDSIGNAL -file "*" -match "Bits of function variable are not used: *"
