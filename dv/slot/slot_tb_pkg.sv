// Reference arithmetic of the slot-map bench, written from the rules alone
package slot_tb_pkg;
  import abq_pkg::*;

  localparam longint unsigned TWO_63 = 64'h8000_0000_0000_0000;
  localparam longint unsigned FRAC_MASK = (64'd1 << EPOCH_FRAC_W) - 1;

  typedef struct {
    time_t             time_stamp;
    int unsigned       input_id;
    logic [CODE_W-1:0] code;
    logic [GAP_W-1:0]  gap;
  } tb_event_t;

  // Order of the merged stream: time, then input
  function automatic logic earlier(input time_t a, input time_t b);
    time_t difference;
    difference = a - b;
    return difference[TIME_W-1];
  endfunction

  function automatic logic event_before(input tb_event_t a, input tb_event_t b);
    return earlier(a.time_stamp, b.time_stamp) ||
        (a.time_stamp == b.time_stamp && a.input_id < b.input_id);
  endfunction

  // Distance b - a of two times within half the time range
  function automatic longint distance(input time_t a, input time_t b);
    time_t difference;
    difference = b - a;
    return longint'({{(64 - TIME_W) {difference[TIME_W-1]}}, difference});
  endfunction

  function automatic longint unsigned recip_of(input longint unsigned period);
    if (period <= 64'h8000_0000) begin
      return 64'hFFFF_FFFF;
    end
    return TWO_63 / period;
  endfunction

  // Epoch k in 60.22 fixed point: E_0 + k * 256 * period
  function automatic longint unsigned epoch_step(input longint unsigned k,
                                                 input longint unsigned period);
    return k * 256 * period;
  endfunction

  function automatic time_t epoch_int(input time_t first, input longint unsigned k,
                                      input longint unsigned period);
    return first + time_t'(epoch_step(k, period) >> EPOCH_FRAC_W);
  endfunction

  function automatic logic [EPOCH_FRAC_W-1:0] epoch_frac(input longint unsigned k,
                                                         input longint unsigned period);
    return EPOCH_FRAC_W'(epoch_step(k, period) & FRAC_MASK);
  endfunction

  function automatic logic signed [DCO_W-1:0] dco_of(input longint unsigned period,
                                                     input int unsigned shift);
    longint value;
    value = (longint'(period) - longint'(PERIOD_NOMINAL)) >>> shift;
    if (value > 64'sd8388607) return 24'sh7FFFFF;
    if (value < -64'sd8388608) return 24'sh800000;
    return DCO_W'(value);
  endfunction

  function automatic logic in_window(input int unsigned phase, input int unsigned start,
                                     input int unsigned stop);
    if (start == stop) return 1'b1;
    if (start < stop) return phase >= start && phase < stop;
    return phase >= start || phase < stop;
  endfunction

  function automatic longint modulo(input longint value, input longint base);
    longint result;
    result = value % base;
    return result < 0 ? result + base : result;
  endfunction

endpackage
