// Sifting registers
//
// The settings go to the slot map as written, and the slot map commits them
// with FRAME_CFG. Every SIFT_SEED write with a byte strobe toggles a mark
// next to the seed, so that the sifting unit reloads its generator when that
// write is committed, even for a seed equal to the old one. The counts are
// the unit's snapshot registers.
module abq_csr_sift (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic [abq_pkg::APB_ADDR_W-1:0] addr,
    input  logic                           write,
    input  logic [abq_pkg::APB_DATA_W-1:0] wdata,
    input  logic [abq_pkg::APB_DATA_W-1:0] wmask,
    input  logic                           write_commit,
    output logic [abq_pkg::APB_DATA_W-1:0] rdata,
    output logic                           hit,
    output logic                           error,

    abq_sift_ctl_if.csr sift,
    input logic decoy_busy,
    output abq_pkg::sift_cfg_t settings,
    output logic settings_write
);
  import abq_pkg::*;

  // SIFT_CTRL fields
  localparam int unsigned ENABLE_BIT = 0;
  localparam int unsigned MULTI_BIT = 1;
  localparam int unsigned DROP_LSB = 8;
  localparam int unsigned DROP_W = $bits(sift_drop_t);

  // Window fields
  localparam int unsigned START_LSB = 0;
  localparam int unsigned END_LSB = 16;
  localparam int unsigned END_W = PHASE_W + 1;

  // SIFT_STAT fields
  localparam int unsigned ACTIVE_BIT = 0;
  localparam int unsigned BUSY_BIT = 1;

  localparam int unsigned MAP_W = NUM_DATA_INPUTS * SIFT_MAP_W;

  // Register fields
  logic enable;
  logic squash;
  sift_drop_t drop;
  sift_input_t [NUM_DATA_INPUTS-1:0] map;
  sift_window_t early;
  sift_window_t late;
  sift_window_t accept;
  logic [SIFT_SEED_W-1:0] seed;
  logic seed_mark;

  // The fields leave the gaps of SIFT_CTRL and of the windows unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [APB_DATA_W-1:0] merged;
  /* verilator lint_on UNUSEDSIGNAL */
  logic read_only;
  logic seed_write;
  sift_window_t window_written;

  function automatic logic [APB_DATA_W-1:0] window_image(input sift_window_t window);
    logic [APB_DATA_W-1:0] image;
    image = '0;
    image[START_LSB+:PHASE_W] = window.start;
    image[END_LSB+:END_W] = window.stop;
    return image;
  endfunction

  // Read image and decode
  always_comb begin
    rdata = '0;
    hit = 1'b1;
    read_only = 1'b0;
    case (addr)
      REG_SIFT_CTRL: begin
        rdata[ENABLE_BIT] = enable;
        rdata[MULTI_BIT] = squash;
        rdata[DROP_LSB+:DROP_W] = drop;
      end
      REG_SIFT_MAP: rdata[MAP_W-1:0] = map;
      REG_SIFT_EARLY: rdata = window_image(early);
      REG_SIFT_LATE: rdata = window_image(late);
      REG_SIFT_ACCEPT: rdata = window_image(accept);
      REG_SIFT_SEED: rdata = seed;
      REG_SIFT_STAT: begin
        rdata[ACTIVE_BIT] = sift.active;
        rdata[BUSY_BIT] = sift.busy || decoy_busy;
        read_only = 1'b1;
      end
      default: hit = 1'b0;
    endcase

    for (int n = 0; n < SIFT_COUNTERS; n++) begin
      if (addr == REG_SIFT_COUNT0 + APB_ADDR_W'(4 * n)) begin
        rdata = APB_DATA_W'(sift.counts[n]);
        hit = 1'b1;
        read_only = 1'b1;
      end
    end
  end

  assign error = hit && write && read_only;
  assign merged = (rdata & ~wmask) | (wdata & wmask);

  assign window_written = '{stop: merged[END_LSB+:END_W], start: merged[START_LSB+:PHASE_W]};

  // A write with no byte strobe writes nothing, so it loads no seed
  assign seed_write = write_commit && addr == REG_SIFT_SEED && |wmask;

  // Settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= SIFT_CFG_RESET.enable;
      squash <= SIFT_CFG_RESET.squash;
      drop <= SIFT_CFG_RESET.drop;
      map <= SIFT_CFG_RESET.map;
      early <= SIFT_CFG_RESET.early;
      late <= SIFT_CFG_RESET.late;
      accept <= SIFT_CFG_RESET.accept;
      seed <= SIFT_CFG_RESET.seed;
      seed_mark <= SIFT_CFG_RESET.seed_mark;
    end else if (write_commit) begin
      case (addr)
        REG_SIFT_CTRL: begin
          enable <= merged[ENABLE_BIT];
          squash <= merged[MULTI_BIT];
          drop   <= merged[DROP_LSB+:DROP_W];
        end
        REG_SIFT_MAP: map <= merged[MAP_W-1:0];
        REG_SIFT_EARLY: early <= window_written;
        REG_SIFT_LATE: late <= window_written;
        REG_SIFT_ACCEPT: accept <= window_written;
        REG_SIFT_SEED: seed <= merged;
        default: ;
      endcase
      if (seed_write) begin
        seed_mark <= !seed_mark;
      end
    end
  end

  // Write pulse of the settings, in step with the new value
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settings_write <= 1'b0;
    end else begin
      settings_write <= write_commit && |wmask && addr inside {REG_SIFT_CTRL, REG_SIFT_MAP,
          REG_SIFT_EARLY, REG_SIFT_LATE, REG_SIFT_ACCEPT, REG_SIFT_SEED};
    end
  end

  // Settings to the slot map
  assign settings = '{
          enable: enable,
          squash: squash,
          drop: drop,
          map: map,
          early: early,
          late: late,
          accept: accept,
          seed: seed,
          seed_mark: seed_mark
      };

endmodule
