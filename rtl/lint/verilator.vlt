`verilator_config

// The shared packages hold every build constant and type, and each unit
// reads only some of them.
lint_off -rule UNUSEDPARAM -file "rtl/pkg/*"

// Helper functions take a whole micro-op or register struct and read only
// the fields they need.
lint_off -rule UNUSEDSIGNAL -file "*" -match "Bits of function variable are not used: *"

// The load-store unit only counts write acknowledgements. A write error is
// handled inside the line buffer and reported on the status port.
lint_off -rule UNUSEDSIGNAL -file "rtl/if/kok_lbuf_if.sv" -match "Signal is not used: 'ack_error'"

// The RAM checker only checks address ranges, so its ports are unused where
// a wrapper's depth is a power of two and every address is in range.
lint_off -rule UNUSEDSIGNAL -file "rtl/common/kok_ram_check.sv"
