// Sequencing of calibration runs, background passes and table swaps.
// START hands the selected inputs a new pass on front-end hits and the rest
// a stop. When every selected input has built its table the run is done,
// and with BG_EN set the same inputs go on with passes on background
// samples. A swap is held back while any input writes its shadow bank.
module abq_tdc_build_ctl #(
    parameter int unsigned HITS_LOG2_W = 5
) (
    input logic clk,
    input logic rst_n,

    // Commands and status
    input logic start,
    input logic swap,
    input logic auto_swap,
    input logic background_enable,
    input logic [abq_pkg::NUM_INPUTS-1:0] mask,
    input logic [HITS_LOG2_W-1:0] hits_log2,
    output logic busy,
    output logic done,
    output logic done_pulse,
    output logic swap_now,

    // Histogram units
    output logic [abq_pkg::NUM_INPUTS-1:0] unit_start,
    output logic [abq_pkg::NUM_INPUTS-1:0] unit_stop,
    output logic [HITS_LOG2_W-1:0] unit_hits_log2,
    output logic from_background,
    input logic [abq_pkg::NUM_INPUTS-1:0] unit_building,
    input logic [abq_pkg::NUM_INPUTS-1:0] unit_built
);
  import abq_pkg::*;

  localparam int unsigned HITS_LOG2_MIN = 8;
  localparam int unsigned HITS_LOG2_MAX = 24;
  localparam logic [NUM_INPUTS-1:0] DATA_INPUTS = NUM_INPUTS'((1 << NUM_DATA_INPUTS) - 1);

  typedef enum logic [1:0] {
    CAL_IDLE,
    CAL_RUN,
    CAL_BACKGROUND,
    CAL_HOLD
  } cal_state_e;

  cal_state_e state;
  logic [NUM_INPUTS-1:0] run_mask;
  logic [NUM_INPUTS-1:0] background_mask;
  logic [HITS_LOG2_W-1:0] run_hits_log2;
  logic [HITS_LOG2_W-1:0] clamped_log2;
  logic run_built;
  logic background_built;
  logic background_active;
  logic background_go;
  logic background_again;
  logic auto_request;
  logic swap_request;
  logic swap_pending;

  assign clamped_log2 = (hits_log2 < HITS_LOG2_W'(HITS_LOG2_MIN)) ?
      HITS_LOG2_W'(HITS_LOG2_MIN) : (hits_log2 > HITS_LOG2_W'(HITS_LOG2_MAX)) ?
      HITS_LOG2_W'(HITS_LOG2_MAX) : hits_log2;

  // Background samples exist only for the detection inputs
  assign background_mask = run_mask & DATA_INPUTS;
  assign run_built = ((unit_built & run_mask) == run_mask);
  assign background_built = ((unit_built & background_mask) == background_mask);

  // A pass that has built its tables starts over once they are swapped in
  assign background_active = (state == CAL_BACKGROUND) || (state == CAL_HOLD);
  assign background_go = (state == CAL_IDLE) && done && background_enable
      && (background_mask != '0);
  assign auto_request = background_active && background_enable && background_built && auto_swap;
  assign background_again = background_active && background_enable && background_built
      && (auto_swap || swap_now);

  // Run and background passes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CAL_IDLE;
      run_mask <= '0;
      run_hits_log2 <= HITS_LOG2_W'(HITS_LOG2_MIN);
      done <= 1'b0;
      done_pulse <= 1'b0;
    end else begin
      done_pulse <= 1'b0;
      if (start) begin
        state <= CAL_RUN;
        run_mask <= mask;
        run_hits_log2 <= clamped_log2;
        done <= 1'b0;
      end else begin
        case (state)
          CAL_RUN: begin
            if (run_built) begin
              state <= CAL_IDLE;
              done <= 1'b1;
              done_pulse <= 1'b1;
            end
          end

          CAL_IDLE: begin
            if (background_go) begin
              state <= CAL_BACKGROUND;
            end
          end

          CAL_BACKGROUND: begin
            if (!background_enable) begin
              state <= CAL_IDLE;
            end else if (background_built && !background_again) begin
              state <= CAL_HOLD;
            end
          end

          default: begin
            if (!background_enable) begin
              state <= CAL_IDLE;
            end else if (background_again) begin
              state <= CAL_BACKGROUND;
            end
          end
        endcase
      end
    end
  end

  // Unit commands
  always_comb begin
    unit_start = '0;
    unit_stop  = '0;
    if (start) begin
      unit_start = mask;
      unit_stop  = ~mask;
    end else if (background_go || background_again) begin
      unit_start = background_mask;
    end else if (background_active && !background_enable) begin
      unit_stop = background_mask;
    end
  end

  assign unit_hits_log2 = start ? clamped_log2 : run_hits_log2;
  assign from_background = background_active;
  assign busy = (state == CAL_RUN);

  // Swaps. A swap asked for while a shadow bank is being written waits for
  // the end of the build, and two such requests cancel, as two swaps would.
  assign swap_request = swap || auto_request;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swap_pending <= 1'b0;
    end else if (|unit_building) begin
      swap_pending <= swap_pending ^ swap_request;
    end else begin
      swap_pending <= 1'b0;
    end
  end

  assign swap_now = !(|unit_building) && (swap_pending ^ swap_request);

endmodule
