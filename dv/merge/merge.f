../../rtl/pkg/abq_pkg.sv
../../rtl/if/abq_timed_event_if.sv
../../rtl/if/abq_lane_if.sv
../../rtl/if/abq_merge_ctl_if.sv
../../rtl/merge/abq_merge_queue.sv
../../rtl/merge/abq_merge_order.sv
../../rtl/merge/abq_merge_select.sv
../../rtl/merge/abq_merge.sv
../../rtl/chk/abq_chk_reset.sv
../../rtl/chk/abq_merge_chk.sv
tb_abq_merge.sv
../cover/abq_merge_cover.sv
