// Front end of one delay-line input.
// The snapshot and strobe pass a two-flop capture, then we decide whether to
// take the hit and count the ones of its snapshot over two more stages. The
// coarse count of the port cycle travels with the hit, so raw.valid follows
// the port cycle by exactly four cycles on every input.
module abq_tdc_fe (
    input logic clk,
    input logic rst_n,
    input logic [abq_pkg::TAPS-1:0] therm,
    input logic hit,
    input abq_pkg::coarse_t count,
    input logic enable,
    abq_raw_event_if.fe raw
);
  import abq_pkg::*;

  localparam int unsigned SYNC_W = TAPS + 1;

  logic [SYNC_W-1:0] sync_q;
  logic [TAPS-1:0] therm_sync;
  logic hit_sync;
  logic tables_ready;
  logic take;
  logic take_q;
  logic count_valid;
  logic hit_valid;
  coarse_t port_count_d1;
  coarse_t port_count_d2;
  coarse_t count_coarse;
  coarse_t hit_coarse;
  logic [CODE_W-1:0] hit_code;

  // Two-flop capture
  abq_sync #(
      .WIDTH(SYNC_W)
  ) u_sync (
      .clk(clk),
      .d  ({hit, therm}),
      .q  (sync_q)
  );

  assign hit_sync   = sync_q[TAPS];
  assign therm_sync = sync_q[TAPS-1:0];

  always_ff @(posedge clk) begin
    port_count_d1 <= count;
    port_count_d2 <= port_count_d1;
  end

  // Take decision
  assign tables_ready = raw.tables_ready;

  // The line cannot resolve a second hit within two cycles, so the strobe
  // right after a taken one is dropped rather than given a wrong code.
  assign take = hit_sync && enable && tables_ready && !take_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_q <= 1'b0;
      count_valid <= 1'b0;
      hit_valid <= 1'b0;
    end else begin
      take_q <= take;
      count_valid <= take;
      hit_valid <= count_valid;
    end
  end

  // Ones count
  abq_ones_count #(
      .WIDTH  (TAPS),
      .COUNT_W(CODE_W)
  ) u_ones_count (
      .clk  (clk),
      .bits (therm_sync),
      .count(hit_code)
  );

  always_ff @(posedge clk) begin
    count_coarse <= port_count_d2;
    hit_coarse   <= count_coarse;
  end

  assign raw.valid = hit_valid;
  assign raw.hit.code = hit_code;
  assign raw.hit.coarse = hit_coarse;
  assign raw.busy = count_valid || hit_valid;

endmodule
