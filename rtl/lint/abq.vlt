`verilator_config
// Lint waivers of the shipped build, each under a comment giving its reason

// The package holds the formats of units not built yet (calibration run,
// acquisition, frame sync, stats) and constants only the testbench uses.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/abq_pkg.sv"

// Interface members of units not built yet stay unread or tied off until
// those units exist, so the interfaces keep their final shape.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"

// pack_detection takes the full frame number and keeps its low 28 bits,
// as the record format has it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/abq_pkg.sv" -match "*frame*"
