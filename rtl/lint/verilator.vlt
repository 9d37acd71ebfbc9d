`verilator_config

// Macro models are simulation stand-ins for the SRAM macros and are never synthesized
lint_off -file "*rtl/lib/sim/*"

// The shared package holds constants for every unit, and no single build uses them all
lint_off -rule UNUSEDPARAM -file "*rtl/mzp_pkg.sv"

// The reset also disables the concurrent assertions, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n'*"

// The encoder and decoder replicate the data word once per check bit, which passes the default limit for the 1,174-bit commit records
lint_off -rule WIDTHCONCAT -file "*rtl/lib/mzp_secded_*.sv"


// The statistics counter map names every unit counter, and the top places some of them by range
lint_off -rule UNUSEDPARAM -file "*rtl/ctrl/mzp_stats_pkg.sv" -match "*EVT_*"

// The statistics taps read only the port fields of the cell headers
lint_off -rule UNUSEDSIGNAL -file "*rtl/ctrl/mzp_stats_tap.sv" -match "*_hdr*"

// Counting takes the whole packet record, whose group number and list block only the list reader uses
lint_off -rule UNUSEDSIGNAL -file "*rtl/resolve/mzp_resolve_pkg.sv" -match "*'pkt'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/resolve/mzp_resolve_pkg.sv" -match "*'plan'*"
