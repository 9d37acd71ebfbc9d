`verilator_config

// Macro models are simulation stand-ins for the SRAM macros and are never synthesized
lint_off -file "*rtl/lib/sim/*"

// The shared package holds constants for every unit, and no single build uses them all
lint_off -rule UNUSEDPARAM -file "*rtl/mzp_pkg.sv"

// The reset also disables the concurrent assertions, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n'*"

// The encoder and decoder replicate the data word once per check bit, which passes the default limit for the 1,174-bit commit records
lint_off -rule WIDTHCONCAT -file "*rtl/lib/mzp_secded_*.sv"

// Control cells and the route drain have no consumer until the rate exchange and the table-update sequencer are built
lint_off -rule UNUSEDSIGNAL -file "*rtl/mzp_top.sv" -match "*ctrl_cell_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mzp_top.sv" -match "*fab_ctrl_ready*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mzp_top.sv" -match "*route_drain_done*"

// Counting takes the whole packet record, whose group number and list block only the list reader uses
lint_off -rule UNUSEDSIGNAL -file "*rtl/resolve/mzp_resolve_pkg.sv" -match "*'pkt'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/resolve/mzp_resolve_pkg.sv" -match "*'plan'*"

// The classification tables' barriers have no consumer until the control block takes them
lint_off -rule UNUSEDSIGNAL -file "*rtl/mzp_top.sv" -match "*_barrier_done*"
