`verilator_config
// Lint waivers of the shipped build, each under a comment giving its reason

// pack_detection takes the full frame number and keeps its low 28 bits, as
// the record format has it
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/abq_pkg.sv" -match "*'frame'*"

// APB protection is ignored, as the port table states
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/abq_apb_if.sv" -match "*'pprot'*"

// Every burst carries the same AXI ID, so responses come back in order and
// BID tells the DMA nothing
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/abq_axi_wr_if.sv" -match "*'bid'*"

// The register formats fix the low address bits at zero (256-byte ring
// blocks, 8-byte records and pointers), and the DMA and the register file
// take only the bits above them
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/abq_dma_ctl_if.sv" -match "*'ring_base'[7:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/abq_dma_ctl_if.sv" -match "*'ring_size'[7:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/abq_dma_ctl_if.sv" -match "*'ring_rd'[2:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/abq_dma_ctl_if.sv" -match "*'ring_wr'[2:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/abq_dma_ctl_if.sv" -match "*'wb_addr'[2:0]*"

// The gate generator gathers each walker's handled and taken candidates, the
// gates taken and the running counts only for its bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/gate/abq_gate_gen.sv" -match "*'handled'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/gate/abq_gate_gen.sv" -match "*'taken_candidates'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/gate/abq_gate_gen.sv" -match "*'taken_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/gate/abq_gate_gen.sv" -match "*'live_counts'*"
// and each walker's switches and skip phase, for the checker and the cover points
lint_off -rule UNUSEDSIGNAL -file "*rtl/gate/abq_gate_gen.sv" -match "*'switched'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/gate/abq_gate_gen.sv" -match "*'skipping'*"

// The sifting unit gathers the running counts and the events of the open
// word only for its bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/sift/abq_sift.sv" -match "*'running_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sift/abq_sift.sv" -match "*'word_events'*"

// The top names the interface instance after the field it carries
lint_off -rule VARHIDDEN -file "*rtl/if/abq_fsync_verdict_if.sv" -match "*'verdict'*"
