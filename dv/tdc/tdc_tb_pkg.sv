// Delay-line latch model and reference arithmetic for the TDC testbench
package tdc_tb_pkg;
  import abq_pkg::*;

  // One tick is u / 65536, so a coarse period is exactly 2^28 ticks
  localparam longint TICKS_PER_PERIOD = 64'd1 << 28;
  localparam int unsigned LINEAR_SLOPE = 2731;

  // Linear table of the specification
  function automatic int unsigned linear_entry(input int unsigned addr);
    return ((2 * addr + 1) * LINEAR_SLOPE) >> 8;
  endfunction

  function automatic int unsigned table_address(input int unsigned code);
    return (code == 0) ? 0 : code - 1;
  endfunction

  // t = {coarse, 12'b0} - c[a] + skew, modulo 2^60
  function automatic time_t reference_time(input coarse_t coarse, input int unsigned entry,
                                           input int signed skew);
    time_t stamp;
    longint signed skew_wide;
    skew_wide = skew;
    stamp = {coarse, 12'h000};
    stamp = stamp - time_t'(entry);
    stamp = stamp + time_t'(skew_wide);
    return stamp;
  endfunction

  // Latches of one input. Bit k of a snapshot is set when the elapsed time
  // since the photon edge exceeds tap_end[k].
  class tdc_delay_line;
    longint tap_end[TAPS];
    int unsigned span_permille;

    // Random tap widths of +/-40% around a mean that spans 1.1 to 1.4 periods
    function void build(input int unsigned span_low = 1100, input int unsigned span_high = 1400);
      longint mean_width;
      longint position;
      span_permille = $urandom_range(span_high, span_low);
      mean_width = (TICKS_PER_PERIOD * span_permille) / (1000 * TAPS);
      position = longint'($urandom_range(int'(TICKS_PER_PERIOD / 16), 0));
      for (int k = 0; k < TAPS; k++) begin
        position += (mean_width * $urandom_range(1400, 600)) / 1000;
        tap_end[k] = position;
      end
    endfunction

    function longint first_tap();
      return tap_end[0];
    endfunction

    // Elapsed time of a strobe, uniform in (D_0, D_0 + P]
    function longint random_elapsed();
      return tap_end[0] + 1 + longint'($urandom_range(int'(TICKS_PER_PERIOD - 1), 0));
    endfunction

    // Tap ends increase, so the set bits are exactly the lowest code_of ones
    function logic [TAPS-1:0] clean_snapshot(input longint elapsed);
      return code_snapshot(code_of(elapsed));
    endfunction

    // Bubbles near the transition: a swapped pair keeps the count, a flipped
    // bit moves it by one. Bit 0 is never touched, as it raised the strobe.
    function logic [TAPS-1:0] snapshot(input longint elapsed, input bit bubbles);
      logic [TAPS-1:0] bits;
      int ones;
      int choice;
      int position;
      bits = clean_snapshot(elapsed);
      if (!bubbles) return bits;
      ones   = $countones(bits);
      choice = $urandom_range(7, 0);
      if (choice < 2 && ones >= 2 && ones < TAPS) begin
        bits[ones-1] = 1'b0;
        bits[ones]   = 1'b1;
      end else if (choice == 2) begin
        position = ones - 1 + $urandom_range(1, 0);
        if (position >= 1 && position < TAPS) begin
          bits[position] = !bits[position];
        end
      end
      return bits;
    endfunction

    // Clean code of an elapsed time by bisection over the tap ends
    function int unsigned code_of(input longint elapsed);
      int low;
      int high;
      int middle;
      low  = 0;
      high = TAPS;
      while (low < high) begin
        middle = (low + high) / 2;
        if (elapsed > tap_end[middle]) begin
          low = middle + 1;
        end else begin
          high = middle;
        end
      end
      return low;
    endfunction

    function logic [TAPS-1:0] code_snapshot(input int unsigned code);
      logic [TAPS-1:0] bits;
      bits = '1;
      return (code >= TAPS) ? bits : ~(bits << code);
    endfunction

    // RMS error, in ticks, of the table that puts every code at the centre
    // of its bin, for elapsed times uniform over (D_0, D_0 + P]
    function real quantization_rms();
      real sum;
      real width;
      longint low;
      longint high;
      longint window_end;
      sum = 0.0;
      window_end = tap_end[0] + TICKS_PER_PERIOD;
      for (int code = 1; code <= TAPS; code++) begin
        low  = tap_end[code-1];
        high = (code < TAPS && tap_end[code] < window_end) ? tap_end[code] : window_end;
        if (high > low) begin
          width = real'(high - low);
          sum += width * width * width / 12.0;
        end
        if (high == window_end) break;
      end
      return $sqrt(sum / real'(TICKS_PER_PERIOD));
    endfunction

    // Largest code a strobe can show, at an elapsed time of D_0 + P
    function int unsigned max_code();
      return $countones(clean_snapshot(tap_end[0] + TICKS_PER_PERIOD));
    endfunction

    // An elapsed time whose clean snapshot holds exactly code ones, or -1
    function longint elapsed_for_code(input int unsigned code);
      longint low;
      longint high;
      if (code == 0 || code > TAPS) return -1;
      low  = tap_end[code-1];
      high = tap_end[0] + TICKS_PER_PERIOD;
      if (code < TAPS && tap_end[code] < high) begin
        high = tap_end[code];
      end
      if (high <= low) return -1;
      return low + 1 + longint'($urandom_range(int'(high - low - 1), 0));
    endfunction
  endclass

endpackage
