// Lint waivers, each with its reason
`verilator_config

// Simulation models of the platform's SRAM macros stand in for black boxes
// and are not shipped, so only the RTL around them is judged
lint_off -file "*dv/macros/*"

// The clock-gate wrapper holds its enable in a latch while the clock is low,
// which is the cell that synthesis maps it to
lint_off -rule LATCH -file "*rtl/common/tro_clock_gate.v"

// The linter renames identifiers that clash with C++ words in its own model,
// so such a port name (abort) changes nothing in the design
lint_off -rule SYMRSVDWORD

