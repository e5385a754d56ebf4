../../rtl/pkg/abq_pkg.sv
../../rtl/if/abq_record_if.sv
../../rtl/if/abq_offset_if.sv
../../rtl/if/abq_fsync_ctl_if.sv
../../rtl/if/abq_fsync_verdict_if.sv
../../rtl/lib/abq_ram_sp.sv
../../rtl/models/abq_sram_model.sv
../../rtl/models/fakeram7_256x256.sv
../../rtl/fsync/abq_fsync_pkg.sv
../../rtl/fsync/abq_fsync_hist.sv
../../rtl/fsync/abq_fsync_corr.sv
../../rtl/fsync/abq_fsync_track.sv
../../rtl/fsync/abq_fsync_ctrl.sv
../../rtl/fsync/abq_frame_sync.sv
../../rtl/chk/abq_chk_reset.sv
../../rtl/chk/abq_frame_sync_chk.sv
tb_abq_fsync.sv
../cover/abq_fsync_cover.sv
