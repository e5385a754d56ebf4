// Unit testbench of the acquisition scan: random histograms and templates
// stream through the correlator, and a direct model of the cyclic
// correlation gives the peak, its neighbours and the second peak. With
// +dir the scores seen at the correlator's ports are written out with the
// histogram and template of each round, for a check outside the simulator.
module tb_abq_acq_scan;

  localparam int unsigned BINS = 2048;
  localparam int unsigned BIN_W = 11;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned TAPS = 16;
  localparam int unsigned TAP_W = 8;
  localparam int unsigned SCORE_W = 28;
  localparam int unsigned GUARD = 8;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1302ps clk = !clk;

  logic clear;
  logic signed [TAPS-1:0][TAP_W-1:0] taps;
  logic bin_valid;
  logic bin_main;
  logic [COUNT_W-1:0] bin_count;
  logic done;
  logic signed [SCORE_W-1:0] peak;
  logic signed [SCORE_W-1:0] left;
  logic signed [SCORE_W-1:0] right;
  logic signed [SCORE_W-1:0] second;
  logic [BIN_W-1:0] peak_bin;

  abq_acq_scan #(
      .COUNT_W(COUNT_W),
      .BIN_W  (BIN_W),
      .TAPS   (TAPS),
      .TAP_W  (TAP_W),
      .SCORE_W(SCORE_W)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .taps     (taps),
      .bin_valid(bin_valid),
      .bin_main (bin_main),
      .bin_count(bin_count),
      .done     (done),
      .peak     (peak),
      .left     (left),
      .right    (right),
      .second   (second),
      .peak_bin (peak_bin)
  );

  int unsigned cycle = 0;
  int unsigned errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: test ran past %0d cycles", WATCHDOG_CYCLES);
    end
  end

  int unsigned histogram[BINS];
  int tap_value[TAPS];
  longint score[BINS];

  // Scores at the correlator's output ports
  longint seen[BINS];
  int unsigned seen_count;

  always @(posedge clk) begin
    if (u_dut.u_corr.score_valid) begin
      if (seen_count < BINS) begin
        seen[seen_count] = longint'(u_dut.u_corr.score);
      end
      seen_count++;
    end
  end

  // Surface file: per round a header, the taps, the bins and the scores
  task automatic write_surface(input int fd, input int unsigned round);
    $fdisplay(fd, "round %0d", round);
    $fwrite(fd, "taps");
    for (int j = 0; j < TAPS; j++) $fwrite(fd, " %0d", tap_value[j]);
    $fwrite(fd, "\nbins");
    for (int b = 0; b < BINS; b++) $fwrite(fd, " %0d", histogram[b]);
    $fwrite(fd, "\nscores");
    for (int k = 0; k < BINS; k++) $fwrite(fd, " %0d", seen[k]);
    $fwrite(fd, "\n");
  endtask

  // Histogram shapes: sparse noise, pulses anywhere or at the wrap, flat,
  // and a peak in the last eight scores with a lower one in the first
  task automatic draw(input int unsigned round);
    int unsigned shape;
    int unsigned centre;
    shape = round % 6;
    for (int b = 0; b < BINS; b++) begin
      histogram[b] = $urandom_range(0, 3) == 0 ? $urandom_range(0, 2) : 0;
    end
    if (shape == 1 || shape == 2 || shape == 3) begin
      for (int n = 0; n < 3; n++) begin
        centre = shape == 2 ? $urandom_range(0, 10) :
            shape == 3 ? $urandom_range(2036, 2047) : $urandom_range(0, BINS - 1);
        for (int d = -2; d <= 2; d++) begin
          histogram[(centre+d+BINS)%BINS] += $urandom_range(20, 400) >> (d < 0 ? -d : d);
        end
      end
    end
    if (shape == 4) begin
      for (int b = 0; b < BINS; b++) begin
        histogram[b] = round % 2 == 0 ? 7 : 65535;
      end
    end
    // Score k centres on bin k - 7, so these put the peak at 2040 + m and
    // the runner-up at score m or m + 1, one inside and one past the guard
    if (shape == 5) begin
      centre = (round / 6) % GUARD;
      histogram[(2040+centre-7)%BINS] += 900;
      histogram[(BINS+centre-7+(round / 48) % 2)%BINS] += 600;
    end
    for (int j = 0; j < TAPS; j++) begin
      tap_value[j] = round % 3 == 0 ?
          $urandom_range(0, 255) - 128 : (j == 8 ? 64 : j == 7 || j == 9 ? 32 : -12);
      taps[j] = TAP_W'(tap_value[j]);
    end
  endtask

  // Model: output k weighs bin k - 15 + j by tap j
  task automatic check_round(input int unsigned round);
    longint best;
    longint runner;
    int unsigned best_at;
    int unsigned distance;
    for (int k = 0; k < BINS; k++) begin
      score[k] = 0;
      for (int j = 0; j < TAPS; j++) begin
        score[k] += longint'(tap_value[j]) * longint'(histogram[(k-15+j+BINS)%BINS]);
      end
    end
    best_at = 0;
    for (int k = 1; k < BINS; k++) begin
      if (score[k] > score[best_at]) best_at = k;
    end
    best   = score[best_at];
    runner = -(longint'(1) << (SCORE_W - 1));
    for (int k = 0; k < BINS; k++) begin
      distance = (k - best_at + BINS) % BINS;
      if (distance <= GUARD || distance >= BINS - GUARD) continue;
      if (score[k] > runner) runner = score[k];
    end
    if (peak != best || peak_bin != best_at || left != score[(best_at+BINS-1)%BINS]
        || right != score[(best_at+1)%BINS] || second != runner) begin
      $error("round %0d: peak %0d at %0d (%0d, %0d) second %0d, model %0d at %0d (%0d, %0d) %0d",
             round, peak, peak_bin, left, right, second, best, best_at,
             score[(best_at+BINS-1)%BINS], score[(best_at+1)%BINS], runner);
      errors++;
    end
  endtask

  task automatic stream();
    @(posedge clk);
    seen_count = 0;
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    for (int s = 0; s < BINS + TAPS - 1; s++) begin
      bin_valid <= 1'b1;
      bin_main  <= s >= TAPS - 1;
      bin_count <= COUNT_W'(histogram[(s-(TAPS-1)+BINS)%BINS]);
      @(posedge clk);
      // A gap now and then
      if ($urandom_range(0, 50) == 0) begin
        bin_valid <= 1'b0;
        @(posedge clk);
      end
    end
    bin_valid <= 1'b0;
    while (!done) @(posedge clk);
  endtask

  initial begin
    int unsigned rounds;
    string dir;
    int fd;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 40;
    fd = 0;
    if ($value$plusargs("dir=%s", dir)) begin
      fd = $fopen({dir, "/surface.txt"}, "w");
      if (fd == 0) $fatal(1, "cannot write %s/surface.txt", dir);
    end
    errors = 0;
    clear = 1'b0;
    bin_valid = 1'b0;
    bin_main = 1'b0;
    bin_count = '0;
    taps = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned round = 0; round < rounds; round++) begin
      draw(round);
      stream();
      check_round(round);
      if (seen_count != BINS) begin
        $error("round %0d: %0d scores at the correlator ports, expected %0d", round, seen_count,
               BINS);
        errors++;
      end
      if (fd != 0) write_surface(fd, round);
    end
    if (fd != 0) $fclose(fd);
    repeat (5) @(posedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
