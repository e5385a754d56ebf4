../../rtl/pkg/abq_pkg.sv
../../rtl/if/abq_apb_if.sv
../../rtl/if/abq_tdc_ctl_if.sv
../../rtl/if/abq_merge_ctl_if.sv
../../rtl/if/abq_servo_ctl_if.sv
../../rtl/if/abq_slot_ctl_if.sv
../../rtl/if/abq_dma_ctl_if.sv
../../rtl/if/abq_fsync_ctl_if.sv
../../rtl/if/abq_stats_ctl_if.sv
../../rtl/if/abq_gate_ctl_if.sv
../../rtl/if/abq_sift_ctl_if.sv
../../rtl/if/abq_decoy_ctl_if.sv
../../rtl/csr/abq_csr_irq.sv
../../rtl/csr/abq_csr_tdc.sv
../../rtl/csr/abq_csr_servo.sv
../../rtl/csr/abq_csr_slot.sv
../../rtl/csr/abq_csr_dma.sv
../../rtl/csr/abq_csr_stats.sv
../../rtl/csr/abq_csr_gate.sv
../../rtl/csr/abq_csr_sift.sv
../../rtl/csr/abq_csr_decoy.sv
../../rtl/csr/abq_csr.sv
../../rtl/chk/abq_chk_reset.sv
../../rtl/chk/abq_csr_chk.sv
tb_abq_csr_if.sv
tb_abq_csr.sv
