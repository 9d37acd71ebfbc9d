`verilator_config

// Macro models are simulation stand-ins for the SRAM macros and are never synthesized
lint_off -file "*rtl/lib/sim/*"

// The shared package holds constants for every unit, and no single build uses them all
lint_off -rule UNUSEDPARAM -file "*rtl/mzp_pkg.sv"

// The reset also disables the concurrent assertions, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"
