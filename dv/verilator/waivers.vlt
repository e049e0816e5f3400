`verilator_config

// Testbench and checker arithmetic mixes widths on purpose. The RTL keeps every
// width warning, and the lint target checks it with -Wall.
lint_off -rule WIDTH -file "*dv/tb/*"
lint_off -rule WIDTH -file "*dv/unit/*"
lint_off -rule WIDTH -file "*dv/checkers/*"

// The h2d bench clears its driven signals from the reset task as well as from
// the clocked driver tasks. Both use nonblocking assignments, so the order
// between the two processes does not matter.
lint_off -rule MULTIDRIVEN -file "*dv/unit/h2d/tb_smb_h2d.sv"
