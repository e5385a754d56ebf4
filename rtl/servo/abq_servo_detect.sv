// Phase detectors of both pilots. The active pilot's detector is searched
// around E + D_active with the loop's window, the other pilot's around
// E + D_standby, or around E in COAST. Each detector's reach ends its
// period no later than the decision point, which is the latest of the
// detectors' c + reach and comes with the errors of both pilots.
module abq_servo_detect #(
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter int unsigned OFFSET_W = 21,
    parameter int unsigned HALF_W = 17,
    parameter int unsigned ERR_W = 38
) (
    input logic clk,
    input logic rst_n,

    abq_lane_if.monitor lanes,

    input logic [abq_pkg::LANES-1:0] pilot_a,
    input logic [abq_pkg::LANES-1:0] pilot_b,
    input logic                      active,
    input logic                      active_open,
    input logic                      active_flush,
    input logic                      other_open,
    input logic                      other_flush,
    input logic                      other_hold,
    input logic                      other_centred,
    input logic                      other_measure,
    input logic                      search,
    input logic                      clear,

    input logic signed    [                       31:0] photon_offset,
    input logic signed    [abq_pkg::PILOT_OFFSET_W+1:0] offset_active,
    input logic signed    [abq_pkg::PILOT_OFFSET_W+1:0] offset_other,
    input abq_pkg::time_t                               epoch,
    input logic           [                       15:0] epoch_frac,
    input logic           [                 HALF_W-1:0] half,
    input logic           [                 HALF_W-1:0] window,
    input logic           [                 HALF_W-1:0] other_window,

    output logic                       active_ready,
    output logic                       other_ready,
    output logic                       best_valid,
    output logic signed [OFFSET_W-1:0] best_offset,
    output logic        [OFFSET_W-1:0] best_abs,
    output logic                       region_outlier,
    output logic                       active_outside,
    output logic        [         1:0] drop_count,
    output logic                       other_found,
    output logic signed [OFFSET_W-1:0] other_offset,
    output logic        [         1:0] other_drops,
    output logic signed [   ERR_W-1:0] active_error,
    output logic signed [   ERR_W-1:0] other_error,
    output logic        [    HALF_W:0] end_reach
);
  import abq_pkg::*;

  localparam int unsigned E_FRAC_W = 16;
  localparam int unsigned D_W = PILOT_OFFSET_W + 2;
  localparam int unsigned BIAS_W = D_W + 1;
  localparam int unsigned END_W = HALF_W + 2;

  logic [NUM_PILOTS-1:0] detector_open;
  logic [NUM_PILOTS-1:0] detector_flush;
  logic [NUM_PILOTS-1:0] detector_search;
  logic [LANES-1:0] detector_lanes[NUM_PILOTS];
  logic signed [D_W-1:0] detector_offset[NUM_PILOTS];
  logic signed [BIAS_W-1:0] bias[NUM_PILOTS];
  time_t centre[NUM_PILOTS];
  logic [HALF_W-1:0] reach[NUM_PILOTS];
  logic [HALF_W-1:0] detector_window[NUM_PILOTS];
  logic [NUM_PILOTS-1:0] ready;
  logic [NUM_PILOTS-1:0] found;
  logic signed [OFFSET_W-1:0] found_offset[NUM_PILOTS];
  logic [OFFSET_W-1:0] found_abs[NUM_PILOTS];
  logic [NUM_PILOTS-1:0] found_outlier;
  logic [NUM_PILOTS-1:0] outside;
  logic [1:0] drops[NUM_PILOTS];
  logic signed [ERR_W-1:0] error[NUM_PILOTS];
  logic signed [END_W-1:0] end_active;
  logic signed [END_W-1:0] end_other;

  always_comb begin
    for (int pilot = 0; pilot < NUM_PILOTS; pilot++) begin
      if (active == 1'(pilot)) begin
        detector_lanes[pilot]  = pilot == 0 ? pilot_a : pilot_b;
        detector_open[pilot]   = active_open;
        detector_flush[pilot]  = active_flush;
        detector_search[pilot] = search;
        detector_offset[pilot] = offset_active;
        detector_window[pilot] = window;
      end else begin
        detector_lanes[pilot]  = pilot == 0 ? pilot_a : pilot_b;
        detector_open[pilot]   = other_open;
        detector_flush[pilot]  = other_flush;
        detector_search[pilot] = search && !other_hold;
        detector_offset[pilot] = other_centred ? '0 : offset_other;
        detector_window[pilot] = other_window;
      end
    end
  end

  // Window centre c = E - (A - D) and reach of each detector: a positive
  // offset ends the period at the later of c + half - D and c + window, so
  // that no event waits past the decision point
  always_ff @(posedge clk) begin
    for (int pilot = 0; pilot < NUM_PILOTS; pilot++) begin
      bias[pilot]   <= BIAS_W'(photon_offset) - BIAS_W'(detector_offset[pilot]);
      centre[pilot] <= epoch - TIME_W'(bias[pilot] >>> E_FRAC_W);
      if (detector_offset[pilot][D_W-1]) begin
        reach[pilot] <= half;
      end else if (half - HALF_W'(detector_offset[pilot] >>> E_FRAC_W) > detector_window[pilot]) begin
        reach[pilot] <= half - HALF_W'(detector_offset[pilot] >>> E_FRAC_W);
      end else begin
        reach[pilot] <= detector_window[pilot];
      end
    end
  end

  for (genvar pilot = 0; pilot < NUM_PILOTS; pilot++) begin : g_detector
    abq_servo_search #(
        .QUEUE_DEPTH(QUEUE_DEPTH),
        .OFFSET_W   (OFFSET_W),
        .HALF_W     (HALF_W)
    ) u_search (
        .clk           (clk),
        .rst_n         (rst_n),
        .lanes         (lanes),
        .pilot         (detector_lanes[pilot]),
        .open          (detector_open[pilot]),
        .flush         (detector_flush[pilot]),
        .search        (detector_search[pilot]),
        .clear         (clear),
        .centre        (centre[pilot]),
        .half          (half),
        .reach         (reach[pilot]),
        .window        (detector_window[pilot]),
        .ready         (ready[pilot]),
        .best_valid    (found[pilot]),
        .best_offset   (found_offset[pilot]),
        .best_abs      (found_abs[pilot]),
        .region_outlier(found_outlier[pilot]),
        .outside       (outside[pilot]),
        .drop_count    (drops[pilot])
    );

    assign error[pilot] = (ERR_W'(found_offset[pilot]) <<< E_FRAC_W)
        + ERR_W'({1'b0, bias[pilot][E_FRAC_W-1:0]}) - ERR_W'({1'b0, epoch_frac});
  end

  assign active_ready = ready[active];
  assign other_ready = ready[!active];
  assign best_valid = found[active];
  assign best_offset = found_offset[active];
  assign best_abs = found_abs[active];
  assign region_outlier = found_outlier[active];
  assign active_outside = outside[active];
  assign drop_count = drops[active];
  assign other_found = found[!active];
  assign other_offset = found_offset[!active];
  assign other_drops = drops[!active];
  assign active_error = error[active];
  assign other_error = error[!active];

  // The decision point is the latest of c + reach over the detectors in use
  always_ff @(posedge clk) begin
    end_active <= END_W'(detector_window[active]) + END_W'(detector_offset[active] >>> E_FRAC_W);
    end_other <= other_measure ? END_W'(other_window)
        + END_W'(detector_offset[!active] >>> E_FRAC_W) : '0;
    if (end_active > $signed(END_W'(half)) && end_active >= end_other) begin
      end_reach <= (END_W - 1)'(end_active);
    end else if (end_other > $signed(END_W'(half))) begin
      end_reach <= (END_W - 1)'(end_other);
    end else begin
      end_reach <= (END_W - 1)'(half);
    end
  end


endmodule
