abq_dma_cover.sv
abq_servo_cover.sv
abq_merge_cover.sv
abq_cal_cover.sv
abq_fsync_cover.sv
abq_gate_cover.sv
abq_sift_cover.sv
abq_decoy_cover.sv
abq_pilot_switch_cover.sv
