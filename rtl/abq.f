pkg/abq_pkg.sv
dma/abq_dma_pkg.sv
slot/abq_slot_pkg.sv
acq/abq_acq_pkg.sv
fsync/abq_fsync_pkg.sv
decoy/abq_decoy_pkg.sv
if/abq_apb_if.sv
if/abq_axi_wr_if.sv
if/abq_bg_sample_if.sv
if/abq_dma_ctl_if.sv
if/abq_epoch_if.sv
if/abq_fsync_ctl_if.sv
if/abq_lane_if.sv
if/abq_merge_ctl_if.sv
if/abq_offset_if.sv
if/abq_raw_event_if.sv
if/abq_record_if.sv
if/abq_decoy_tap_if.sv
if/abq_fsync_verdict_if.sv
if/abq_decoy_ctl_if.sv
if/abq_residual_if.sv
if/abq_servo_ctl_if.sv
if/abq_slot_ctl_if.sv
if/abq_stats_ctl_if.sv
if/abq_gate_ctl_if.sv
if/abq_sift_ctl_if.sv
if/abq_acq_handoff_if.sv
if/abq_tdc_ctl_if.sv
if/abq_timed_event_if.sv
lib/abq_sync.sv
lib/abq_ram_sp.sv
lib/abq_ram_1r1w.sv
tdc/abq_timebase.sv
tdc/abq_ones_count.sv
tdc/abq_tdc_fe.sv
tdc/abq_tdc_table_init.sv
tdc/abq_tdc_table_window.sv
tdc/abq_tdc_table.sv
tdc/abq_tdc_lookup.sv
tdc/abq_tdc_hist.sv
tdc/abq_tdc_build_ctl.sv
tdc/abq_tdc_cal.sv
merge/abq_merge_queue.sv
merge/abq_merge_order.sv
merge/abq_merge_select.sv
merge/abq_merge.sv
servo/abq_recip.sv
servo/abq_pilot_tap.sv
servo/abq_epoch_gen.sv
servo/abq_servo_sat.sv
servo/abq_servo_mul.sv
servo/abq_servo_status.sv
servo/abq_servo_gain.sv
servo/abq_servo_photon.sv
servo/abq_servo_search.sv
servo/abq_servo_settle.sv
servo/abq_servo_detect.sv
servo/abq_servo_loop.sv
servo/abq_servo_standby.sv
servo/abq_servo_switch.sv
servo/abq_servo.sv
slot/abq_slot_queue.sv
slot/abq_slot_lane.sv
slot/abq_frame_track.sv
slot/abq_slot_out.sv
slot/abq_slot_map.sv
decoy/abq_decoy_table.sv
decoy/abq_decoy_queue.sv
decoy/abq_decoy_frame.sv
decoy/abq_decoy_events.sv
decoy/abq_decoy_judge.sv
decoy/abq_decoy.sv
dma/abq_dma_admit.sv
dma/abq_dma_pack.sv
dma/abq_dma_axi.sv
dma/abq_dma_report.sv
dma/abq_dma.sv
csr/abq_csr_irq.sv
csr/abq_csr_tdc.sv
csr/abq_csr_servo.sv
csr/abq_csr_slot.sv
csr/abq_csr_dma.sv
csr/abq_csr_stats.sv
csr/abq_csr_gate.sv
csr/abq_csr_sift.sv
csr/abq_csr_decoy.sv
csr/abq_csr.sv
fsync/abq_fsync_hist.sv
fsync/abq_fsync_corr.sv
fsync/abq_fsync_track.sv
fsync/abq_fsync_ctrl.sv
fsync/abq_frame_sync.sv
acq/abq_acq_div.sv
acq/abq_acq_mul.sv
acq/abq_acq_nco.sv
acq/abq_acq_hist.sv
acq/abq_acq_corr.sv
acq/abq_acq_scan.sv
acq/abq_acq_select.sv
acq/abq_acq_add.sv
acq/abq_acq_solve.sv
acq/abq_acq_control.sv
acq/abq_pilot_acq.sv
stats/abq_stats_hist.sv
stats/abq_stats.sv
gate/abq_gate_table.sv
gate/abq_gate_start.sv
gate/abq_gate_walker.sv
gate/abq_gate_out.sv
gate/abq_gate_count.sv
gate/abq_gate_gen.sv
sift/abq_sift_pkg.sv
sift/abq_sift_classify.sv
sift/abq_sift_group.sv
sift/abq_sift_pack.sv
sift/abq_sift_queue.sv
sift/abq_sift_count.sv
sift/abq_sift.sv
abq_top.sv
