// Record statistics: detection counts, residual-phase histograms and event
// counters, read by the host from an atomic snapshot
//
// Every detection record on either lane counts for its input, and in its
// histogram bin (the top eight bits of the phase). Pilot events count as they
// leave the merge, since they make no record. A snapshot copies the live
// counters into the registers the host reads, clears the live ones and swaps
// the histogram banks, all at one cycle. Records from that cycle on belong to
// the next interval. Updates still queued for the old bank drain into it, and
// snapshot_pulse says when the frozen bank is complete. A histogram update
// lost to a full queue is counted per interval like the other events.
module abq_stats #(
    parameter int unsigned QUEUE_DEPTH = 32,
    parameter int unsigned COUNT_W = 32
) (
    input logic clk,
    input logic rst_n,
    abq_record_if.sink rec,
    abq_lane_if.monitor lanes,
    input logic slip_pulse,
    input logic lock_lost_pulse,
    abq_stats_ctl_if.stats ctl
);
  import abq_pkg::*;

  localparam int unsigned BIN_W = 8;
  localparam int unsigned REC_BIN_LSB = REC_PHASE_LSB + PHASE_W - BIN_W;
  localparam logic [COUNT_W:0] COUNT_MAX = {1'b0, {COUNT_W{1'b1}}};
  localparam input_id_t [NUM_PILOTS-1:0] PILOT_IDS = {
    INPUT_W'(PILOT_B_INPUT), INPUT_W'(PILOT_INPUT)
  };

  typedef enum logic [1:0] {
    WINDOW_IDLE,
    WINDOW_WAIT,
    WINDOW_READ
  } window_state_e;

  // Input register
  logic [LANES-1:0] rec_valid_q;
  record_t [LANES-1:0] rec_word_q;
  logic frame_start_q;
  logic slip_q;
  logic lock_lost_q;
  logic [LANES-1:0] lane_valid_q;
  input_id_t [LANES-1:0] lane_input_q;

  // Decoded records
  logic [LANES-1:0] detection;
  logic [LANES-1:0][DATA_INPUT_W-1:0] detection_input;
  logic [LANES-1:0] in_gate;
  logic [LANES-1:0][BIN_W-1:0] detection_bin;
  logic [NUM_DATA_INPUTS-1:0][LANES-1:0] input_hit;
  logic [NUM_DATA_INPUTS-1:0][1:0] count_step;
  logic [NUM_DATA_INPUTS-1:0][1:0] gated_step;
  logic [NUM_PILOTS-1:0][1:0] pilot_step;

  // Counters
  logic [NUM_DATA_INPUTS-1:0][COUNT_W-1:0] count_live;
  logic [NUM_DATA_INPUTS-1:0][COUNT_W-1:0] gated_live;
  logic [COUNT_W-1:0] slips_live;
  logic [COUNT_W-1:0] lock_losses_live;
  logic [NUM_DATA_INPUTS-1:0][COUNT_W-1:0] count_snap;
  logic [NUM_DATA_INPUTS-1:0][COUNT_W-1:0] gated_snap;
  logic [COUNT_W-1:0] slips_snap;
  logic [COUNT_W-1:0] lock_losses_snap;
  logic [NUM_PILOTS-1:0][COUNT_W-1:0] pilots_live;
  logic [NUM_PILOTS-1:0][COUNT_W-1:0] pilots_snap;

  // Histogram updates lost to a full queue
  logic [NUM_DATA_INPUTS-1:0] drop_record;
  logic drop_step;
  logic [COUNT_W-1:0] drops_live;
  logic [COUNT_W-1:0] drops_total;
  logic [COUNT_W-1:0] drops_snap;
  logic drop_pulse;

  // Snapshot
  logic snapshot_pending;
  logic take;
  logic take_q;
  logic draining;
  logic active_bank;
  logic push_bank;
  logic [NUM_DATA_INPUTS-1:0] frozen_pending;
  logic drained;
  logic snapshot_pulse;

  // Window
  window_state_e window_state;
  logic [DATA_INPUT_W-1:0] window_input;
  logic [BIN_W-1:0] window_bin;
  logic window_read;
  logic [NUM_DATA_INPUTS-1:0][31:0] window_data;
  logic resid_ack;
  logic [31:0] resid_rdata;

  function automatic logic [COUNT_W-1:0] add_saturate(input logic [COUNT_W-1:0] value,
                                                      input logic [1:0] step);
    logic [COUNT_W:0] sum;
    sum = {1'b0, value} + (COUNT_W + 1)'(step);
    return sum > COUNT_MAX ? COUNT_MAX[COUNT_W-1:0] : sum[COUNT_W-1:0];
  endfunction

  // Input register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_q <= '0;
      frame_start_q <= 1'b0;
      slip_q <= 1'b0;
      lock_lost_q <= 1'b0;
      lane_valid_q <= '0;
    end else begin
      rec_valid_q <= rec.valid;
      frame_start_q <= rec.frame_start;
      slip_q <= slip_pulse;
      lock_lost_q <= lock_lost_pulse;
      lane_valid_q <= lanes.valid;
    end
  end

  always_ff @(posedge clk) begin
    rec_word_q <= rec.word;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_input_q[lane] <= lanes.lane[lane].input_id;
    end
  end

  // Detections, by input
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      detection[lane] = rec_valid_q[lane] && !frame_start_q
          && rec_word_q[lane][REC_INPUT_LSB+:INPUT_W] < INPUT_W'(NUM_DATA_INPUTS);
      detection_input[lane] = rec_word_q[lane][REC_INPUT_LSB+:DATA_INPUT_W];
      in_gate[lane] = rec_word_q[lane][REC_FLAGS_LSB+FLAG_IN_GATE];
      detection_bin[lane] = rec_word_q[lane][REC_BIN_LSB+:BIN_W];
    end
    for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        input_hit[i][lane] = detection[lane] && detection_input[lane] == DATA_INPUT_W'(i);
      end
      count_step[i] = 2'(input_hit[i][0]) + 2'(input_hit[i][1]);
      gated_step[i] = 2'(input_hit[i][0] && in_gate[0]) + 2'(input_hit[i][1] && in_gate[1]);
    end
  end

  // Pilot events on the merge's lanes
  always_comb begin
    for (int p = 0; p < NUM_PILOTS; p++) begin
      pilot_step[p] = 2'(lane_valid_q[0] && lane_input_q[0] == PILOT_IDS[p])
          + 2'(lane_valid_q[1] && lane_input_q[1] == PILOT_IDS[p]);
    end
  end

  // Snapshot: taken between window reads and never while the last one drains
  assign take = (ctl.snapshot || snapshot_pending) && !take_q && !draining
      && window_state == WINDOW_IDLE && !ctl.resid_request;
  assign push_bank = active_bank ^ take_q;
  assign drained = frozen_pending == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snapshot_pending <= 1'b0;
      take_q <= 1'b0;
      draining <= 1'b0;
      active_bank <= 1'b0;
      snapshot_pulse <= 1'b0;
    end else begin
      snapshot_pending <= (snapshot_pending || ctl.snapshot) && !take;
      take_q <= take;
      active_bank <= push_bank;
      snapshot_pulse <= draining && drained;
      if (take_q) begin
        draining <= 1'b1;
      end else if (drained) begin
        draining <= 1'b0;
      end
    end
  end

  // Live counters, and their copy at the snapshot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_live <= '0;
      gated_live <= '0;
      slips_live <= '0;
      lock_losses_live <= '0;
      count_snap <= '0;
      gated_snap <= '0;
      slips_snap <= '0;
      lock_losses_snap <= '0;
      pilots_live <= '0;
      pilots_snap <= '0;
    end else if (take_q) begin
      count_snap <= count_live;
      gated_snap <= gated_live;
      slips_snap <= slips_live;
      lock_losses_snap <= lock_losses_live;
      pilots_snap <= pilots_live;
      for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
        count_live[i] <= COUNT_W'(count_step[i]);
        gated_live[i] <= COUNT_W'(gated_step[i]);
      end
      for (int p = 0; p < NUM_PILOTS; p++) begin
        pilots_live[p] <= COUNT_W'(pilot_step[p]);
      end
      slips_live <= COUNT_W'(slip_q);
      lock_losses_live <= COUNT_W'(lock_lost_q);
    end else begin
      for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
        count_live[i] <= add_saturate(count_live[i], count_step[i]);
        gated_live[i] <= add_saturate(gated_live[i], gated_step[i]);
      end
      for (int p = 0; p < NUM_PILOTS; p++) begin
        pilots_live[p] <= add_saturate(pilots_live[p], pilot_step[p]);
      end
      slips_live <= add_saturate(slips_live, {1'b0, slip_q});
      lock_losses_live <= add_saturate(lock_losses_live, {1'b0, lock_lost_q});
    end
  end

  // Histograms
  for (genvar i = 0; i < NUM_DATA_INPUTS; i++) begin : g_input
    abq_stats_hist #(
        .DEPTH  (QUEUE_DEPTH),
        .COUNT_W(COUNT_W)
    ) u_hist (
        .clk           (clk),
        .rst_n         (rst_n),
        .lane_hit      (input_hit[i]),
        .lane_bin      (detection_bin),
        .push_bank     (push_bank),
        .active_bank   (active_bank),
        .clear         (take_q),
        .clear_bank    (!active_bank),
        .frozen_pending(frozen_pending[i]),
        .window_read   (window_read && window_input == DATA_INPUT_W'(i)),
        .window_bank   (!active_bank),
        .window_bin    (window_bin),
        .window_data   (window_data[i]),
        .drop_record   (drop_record[i])
    );
  end

  // Lost updates. Only an input with a record on each lane can lose one, so
  // no more than one is lost in a cycle. The drops arrive a cycle late:
  // those in the cycle of take_q still belong to the interval being copied.
  assign drop_step   = |drop_record;
  assign drops_total = add_saturate(drops_live, {1'b0, drop_step});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drops_live <= '0;
      drops_snap <= '0;
      drop_pulse <= 1'b0;
    end else begin
      drop_pulse <= drop_step;
      if (take_q) begin
        drops_snap <= drops_total;
        drops_live <= '0;
      end else begin
        drops_live <= drops_total;
      end
    end
  end

  // Residual window: one read of the frozen bank per request, once it has
  // drained
  assign window_read = window_state == WINDOW_WAIT && !draining && !take_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_state <= WINDOW_IDLE;
      resid_ack <= 1'b0;
    end else begin
      resid_ack <= 1'b0;
      case (window_state)
        WINDOW_IDLE: begin
          if (ctl.resid_request) begin
            window_state <= WINDOW_WAIT;
          end
        end
        WINDOW_WAIT: begin
          if (window_read) begin
            window_state <= WINDOW_READ;
          end
        end
        default: begin
          resid_ack <= 1'b1;
          window_state <= WINDOW_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (window_state == WINDOW_IDLE && ctl.resid_request) begin
      window_input <= ctl.resid_input;
      window_bin   <= ctl.resid_bin;
    end
    if (window_state == WINDOW_READ) begin
      resid_rdata <= window_data[window_input];
    end
  end

  // Registers
  always_comb begin
    for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
      ctl.count[i] = 32'(count_snap[i]);
      ctl.gated[i] = 32'(gated_snap[i]);
    end
    for (int p = 0; p < NUM_PILOTS; p++) begin
      ctl.pilots[p] = 32'(pilots_snap[p]);
    end
  end

  assign ctl.slips = 32'(slips_snap);
  assign ctl.lock_losses = 32'(lock_losses_snap);
  assign ctl.hist_drops = 32'(drops_snap);
  assign ctl.hist_drop_pulse = drop_pulse;
  assign ctl.snapshot_pulse = snapshot_pulse;
  assign ctl.take = take_q;
  assign ctl.resid_ack = resid_ack;
  assign ctl.resid_rdata = resid_rdata;

endmodule
