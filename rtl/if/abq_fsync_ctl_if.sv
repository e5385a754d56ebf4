// Registers of frame sync and stats
interface abq_fsync_ctl_if;
  import abq_pkg::*;

  logic fs_enable;
  logic fs_all_offsets;
  logic [7:0] fs_frames;
  logic [7:0] fs_accumulate;
  logic [15:0] fs_min_peak;
  logic [7:0] fs_ratio;
  logic [7:0] fs_track_window;
  logic [7:0] fs_track_bad;
  logic [MARKER_MAX-1:0] marker;
  logic fs_locked;
  logic fs_busy;
  logic [SLOT_W-1:0] fs_peak_offset;
  logic [15:0] fs_peak_count;
  logic fs_lock_pulse;
  logic fs_miss_pulse;
  logic fs_slip_pulse;
  logic fs_hist_drop_pulse;

  modport csr(
      output fs_enable,
      output fs_all_offsets,
      output fs_frames,
      output fs_accumulate,
      output fs_min_peak,
      output fs_ratio,
      output fs_track_window,
      output fs_track_bad,
      output marker,
      input fs_locked,
      input fs_busy,
      input fs_peak_offset,
      input fs_peak_count,
      input fs_lock_pulse,
      input fs_miss_pulse,
      input fs_slip_pulse,
      input fs_hist_drop_pulse
  );
  modport fsync(
      input fs_enable,
      input fs_all_offsets,
      input fs_frames,
      input fs_accumulate,
      input fs_min_peak,
      input fs_ratio,
      input fs_track_window,
      input fs_track_bad,
      input marker,
      output fs_locked,
      output fs_busy,
      output fs_peak_offset,
      output fs_peak_count,
      output fs_lock_pulse,
      output fs_miss_pulse,
      output fs_slip_pulse,
      output fs_hist_drop_pulse
  );
endinterface
