../../rtl/pkg/abq_pkg.sv
../../rtl/if/abq_record_if.sv
../../rtl/if/abq_sift_ctl_if.sv
../../rtl/if/abq_stats_ctl_if.sv
../../rtl/if/abq_decoy_tap_if.sv
../../rtl/sift/abq_sift_pkg.sv
../../rtl/sift/abq_sift_classify.sv
../../rtl/sift/abq_sift_group.sv
../../rtl/sift/abq_sift_pack.sv
../../rtl/sift/abq_sift_queue.sv
../../rtl/sift/abq_sift_count.sv
../../rtl/sift/abq_sift.sv
../../rtl/chk/abq_chk_reset.sv
../../rtl/chk/abq_sift_chk.sv
../cover/abq_sift_cover.sv
tb_abq_sift.sv
tb_abq_sift_narrow.sv
