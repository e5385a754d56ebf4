// Slot-map and frame-sync registers
//
// FRAME_CFG, GATE_CFG and AP_WINDOW hold the values as written. The slot map
// keeps its own working copy and takes these at its commit, so nothing here
// waits for a frame start. OFFSET_ARM is checked against the LEN written in
// FRAME_CFG and, when accepted, arms the slot map with a one-cycle pulse.
module abq_csr_slot (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic [abq_pkg::APB_ADDR_W-1:0] addr,
    input  logic                           write,
    input  logic [abq_pkg::APB_DATA_W-1:0] wdata,
    input  logic [abq_pkg::APB_DATA_W-1:0] wmask,
    input  logic                           read_sample,
    input  logic                           write_commit,
    output logic [abq_pkg::APB_DATA_W-1:0] rdata,
    output logic                           hit,
    output logic                           error,

    input logic run,
    input logic sift_write,
    abq_slot_ctl_if.csr slot,
    abq_fsync_ctl_if.csr fsync,

    // A lost frame-sync update that counts
    output logic fs_hist_drop
);
  import abq_pkg::*;

  localparam int unsigned MARKER_WORDS = MARKER_MAX / APB_DATA_W;
  localparam int unsigned MARKER_INDEX_W = $clog2(MARKER_WORDS);
  localparam int unsigned MARKER_INDEX_LSB = 2;
  localparam int unsigned MARKER_BLOCK_LSB = MARKER_INDEX_LSB + MARKER_INDEX_W;

  // Reset values
  localparam logic [PILOT_INDEX_W-1:0] LEN_PILOTS_M1_RESET = 8'hFF;
  localparam logic [MARKER_LEN_W-1:0] MARKER_LEN_RESET = 11'd1024;
  localparam logic [7:0] FRAMES_RESET = 8'd64;
  localparam logic [7:0] ACCUMULATE_RESET = 8'd8;
  localparam logic [15:0] FS_MIN_PEAK_RESET = 16'd8;
  localparam logic [7:0] FS_RATIO_RESET = 8'h20;
  localparam logic [7:0] TRACK_WINDOW_RESET = 8'd32;
  localparam logic [7:0] TRACK_BAD_RESET = 8'd9;

  // Register fields
  logic [PILOT_INDEX_W-1:0] len_pilots_m1;
  logic [MARKER_LEN_W-1:0] marker_len;
  logic [7:0] frames;
  logic [PHASE_W-1:0] gate_start;
  logic [PHASE_W-1:0] gate_end;
  logic [GAP_W-1:0] ap_window;
  logic [SLOT_W-1:0] offset;
  logic [FRAME_W-33:0] frame_high;
  logic fs_enable;
  logic fs_start;
  logic [APB_DATA_W-1:0] fs_hist_drops;
  logic fs_all_offsets;
  logic [7:0] fs_accumulate;
  logic [15:0] fs_min_peak;
  logic [7:0] fs_ratio;
  logic [7:0] fs_track_window;
  logic [7:0] fs_track_bad;
  logic [MARKER_WORDS-1:0][APB_DATA_W-1:0] marker_word;

  logic [APB_DATA_W-1:0] merged;
  logic read_only;
  logic [APB_ADDR_W-1:MARKER_BLOCK_LSB] marker_block;
  logic marker_hit;
  logic [MARKER_INDEX_W-1:0] marker_index;
  logic offset_write;
  logic offset_too_large;
  logic offset_arm_pulse;

  // Marker words sit in one aligned block of the map
  assign marker_block = REG_MARKER0[APB_ADDR_W-1:MARKER_BLOCK_LSB];
  assign marker_hit = addr[APB_ADDR_W-1:MARKER_BLOCK_LSB] == marker_block
      && addr[MARKER_INDEX_LSB-1:0] == '0;
  assign marker_index = addr[MARKER_BLOCK_LSB-1:MARKER_INDEX_LSB];

  // Read image and decode
  always_comb begin
    rdata = '0;
    hit = 1'b1;
    read_only = 1'b0;
    case (addr)
      REG_FRAME_CFG: begin
        rdata[7:0]   = len_pilots_m1;
        rdata[18:8]  = marker_len;
        rdata[31:24] = frames;
      end
      REG_GATE_CFG: begin
        rdata[11:0]  = gate_start;
        rdata[27:16] = gate_end;
      end
      REG_AP_WINDOW: rdata[15:0] = ap_window;
      REG_FRAME_OFFSET: begin
        rdata[15:0] = slot.offset_active;
        read_only   = 1'b1;
      end
      REG_FRAME_NUM_LO: begin
        rdata = slot.frame_number[31:0];
        read_only = 1'b1;
      end
      REG_FRAME_NUM_HI: begin
        rdata[15:0] = frame_high;
        read_only   = 1'b1;
      end
      REG_OFFSET_ARM: rdata[15:0] = offset;
      REG_SLOT_STAT: begin
        rdata[0]  = slot.offset_pending;
        read_only = 1'b1;
      end
      REG_FS_CTRL: begin
        rdata[0] = fs_enable;
        rdata[1] = fs_all_offsets;
        rdata[15:8] = fs_accumulate;
      end
      REG_FS_STAT: begin
        rdata[0]  = fsync.fs_locked;
        rdata[1]  = fsync.fs_busy;
        read_only = 1'b1;
      end
      REG_FS_TEST: begin
        rdata[15:0]  = fs_min_peak;
        rdata[23:16] = fs_ratio;
      end
      REG_FS_TRACK: begin
        rdata[7:0]  = fs_track_window;
        rdata[15:8] = fs_track_bad;
      end
      REG_FS_PEAK: begin
        rdata[15:0] = fsync.fs_peak_offset;
        rdata[31:16] = fsync.fs_peak_count;
        read_only = 1'b1;
      end
      REG_FS_HIST_DROP: begin
        rdata = fs_hist_drops;
        read_only = 1'b1;
      end
      default: hit = 1'b0;
    endcase

    if (marker_hit) begin
      rdata = marker_word[marker_index];
      hit   = 1'b1;
    end
  end

  assign merged = (rdata & ~wmask) | (wdata & wmask);

  // An offset must lie below LEN = 256 * (LEN_PILOTS_M1 + 1)
  assign offset_write = addr == REG_OFFSET_ARM && |wmask[SLOT_W-1:0];
  assign offset_too_large = merged[SLOT_W-1:PILOT_INDEX_W] > len_pilots_m1;
  assign error = hit && write && (read_only || (offset_write && offset_too_large));

  // Configuration
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_pilots_m1 <= LEN_PILOTS_M1_RESET;
      marker_len <= MARKER_LEN_RESET;
      frames <= FRAMES_RESET;
      gate_start <= '0;
      gate_end <= '0;
      ap_window <= '0;
      offset <= '0;
      fs_enable <= 1'b0;
      fs_all_offsets <= 1'b0;
      fs_accumulate <= ACCUMULATE_RESET;
      fs_min_peak <= FS_MIN_PEAK_RESET;
      fs_ratio <= FS_RATIO_RESET;
      fs_track_window <= TRACK_WINDOW_RESET;
      fs_track_bad <= TRACK_BAD_RESET;
      marker_word <= '0;
    end else if (write_commit) begin
      case (addr)
        REG_FRAME_CFG: begin
          len_pilots_m1 <= merged[7:0];
          marker_len <= merged[18:8];
          frames <= merged[31:24];
        end
        REG_GATE_CFG: begin
          gate_start <= merged[11:0];
          gate_end   <= merged[27:16];
        end
        REG_AP_WINDOW: ap_window <= merged[15:0];
        REG_OFFSET_ARM: offset <= merged[SLOT_W-1:0];
        REG_FS_CTRL: begin
          fs_enable <= merged[0];
          fs_all_offsets <= merged[1];
          fs_accumulate <= merged[15:8];
        end
        REG_FS_TEST: begin
          fs_min_peak <= merged[15:0];
          fs_ratio <= merged[23:16];
        end
        REG_FS_TRACK: begin
          fs_track_window <= merged[7:0];
          fs_track_bad <= merged[15:8];
        end
        default: ;
      endcase
      if (marker_hit) begin
        marker_word[marker_index] <= merged;
      end
    end
  end

  // Frame-sync histogram drops, cleared when ENABLE is set from 0. Frame
  // sync sees ENABLE one cycle later and drops what it still owes then, but
  // the pulse of that cycle was already on its way out, so we ignore it here
  // rather than through a path across the unit.
  logic fs_start_q;

  assign fs_start = write_commit && addr == REG_FS_CTRL && wmask[0] && wdata[0] && !fs_enable;
  assign fs_hist_drop = fsync.fs_hist_drop_pulse && !fs_start_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fs_start_q <= 1'b0;
    end else begin
      fs_start_q <= fs_start;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fs_hist_drops <= '0;
    end else if (fs_start) begin
      fs_hist_drops <= '0;
    end else if (fs_hist_drop && fs_hist_drops != '1) begin
      fs_hist_drops <= fs_hist_drops + 1'b1;
    end
  end

  // Offset arm pulse, with the new offset already in place
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_arm_pulse <= 1'b0;
    end else begin
      offset_arm_pulse <= write_commit && offset_write;
    end
  end

  // Write pulse of the settings that shape the records, in step with the
  // new value; a write of the same value counts too
  logic config_write;
  logic config_pulse;

  assign config_write = write_commit && |wmask
      && addr inside {REG_FRAME_CFG, REG_GATE_CFG, REG_AP_WINDOW};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      config_pulse <= 1'b0;
    end else begin
      config_pulse <= config_write;
    end
  end

  // Frame number high half, latched by a FRAME_NUM_LO read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_high <= '0;
    end else if (read_sample && addr == REG_FRAME_NUM_LO) begin
      frame_high <= slot.frame_number[FRAME_W-1:32];
    end
  end

  // Unit controls
  assign slot.run = run;
  assign slot.len_pilots_m1 = len_pilots_m1;
  assign slot.marker_len = marker_len;
  assign slot.gate_start = gate_start;
  assign slot.gate_end = gate_end;
  assign slot.ap_window = ap_window;
  assign slot.config_write = config_pulse || sift_write;
  assign slot.offset_arm = offset_arm_pulse;
  assign slot.offset = offset;

  assign fsync.fs_enable = fs_enable;
  assign fsync.fs_all_offsets = fs_all_offsets;
  assign fsync.fs_frames = frames;
  assign fsync.fs_accumulate = fs_accumulate;
  assign fsync.fs_min_peak = fs_min_peak;
  assign fsync.fs_ratio = fs_ratio;
  assign fsync.fs_track_window = fs_track_window;
  assign fsync.fs_track_bad = fs_track_bad;
  assign fsync.marker = marker_word;

endmodule
