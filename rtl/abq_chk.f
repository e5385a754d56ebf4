chk/abq_chk_reset.sv
chk/abq_csr_chk.sv
chk/abq_dma_chk.sv
chk/abq_merge_chk.sv
chk/abq_servo_chk.sv
chk/abq_slot_map_chk.sv
chk/abq_tdc_cal_chk.sv
chk/abq_tdc_fe_chk.sv
chk/abq_timebase_chk.sv
chk/abq_stats_hist_chk.sv
chk/abq_stats_chk.sv
chk/abq_acq_hist_chk.sv
chk/abq_pilot_acq_chk.sv
chk/abq_servo_loop_chk.sv
chk/abq_servo_search_chk.sv
chk/abq_servo_settle_chk.sv
chk/abq_pilot_switch_chk.sv
chk/abq_frame_sync_chk.sv
chk/abq_gate_gen_chk.sv
chk/abq_sift_chk.sv
chk/abq_record_path_chk.sv
chk/abq_decoy_chk.sv
