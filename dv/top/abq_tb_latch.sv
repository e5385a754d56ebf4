// Delay-line latches of the ten inputs, driven from the model's tap and hit files
module abq_tb_latch
  import abq_pkg::*;
(
    input logic clk,
    output logic [NUM_INPUTS-1:0][TAPS-1:0] therm,
    output logic [NUM_INPUTS-1:0] hit
);
  // One coarse period in ticks of u / 65536
  localparam longint PERIOD_TICKS = longint'(1) << 28;
  localparam longint INPUT_COUNT = longint'(NUM_INPUTS);
  localparam longint TAP_COUNT = longint'(TAPS);

  longint delay[NUM_INPUTS][TAPS];
  bit taps_loaded[NUM_INPUTS];

  int hits_fd = 0;
  int hits_line = 0;
  bit hits_done = 1;
  bit first_hit_seen = 0;

  // The next hit line, read ahead
  bit pending = 0;
  longint pending_cycle;
  int pending_input;
  longint pending_elapsed;
  int pending_flip_a;
  int pending_flip_b;

  longint last_hit_cycle[NUM_INPUTS];
  longint tail_elapsed[NUM_INPUTS];
  bit tail_valid[NUM_INPUTS];
  longint hits_driven = 0;

  initial begin
    therm = '0;
    hit   = '0;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      taps_loaded[i] = 0;
      last_hit_cycle[i] = -10;
      tail_valid[i] = 0;
    end
  end

  // Tap delays
  task automatic load_taps(input string path);
    int fd;
    int line_number;
    string line;
    string words[$];
    longint value;
    longint input_number;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      abq_tb_pkg::fail($sformatf("cannot open %s", path));
      return;
    end
    line_number = 0;
    forever begin
      if ($fgets(line, fd) == 0) break;
      line_number++;
      abq_tb_pkg::split_words(line, words);
      if (words.size() == 0) continue;
      if (words[0] != "taps" || words.size() != TAPS + 2 || !abq_tb_pkg::parse_number(
              words[1], 0, input_number
          ) || input_number < 0 || input_number >= INPUT_COUNT) begin
        abq_tb_pkg::fail($sformatf("%s:%0d: not a taps line", path, line_number));
        continue;
      end
      for (int k = 0; k < TAPS; k++) begin
        if (!abq_tb_pkg::parse_number(words[k+2], 0, value)) begin
          abq_tb_pkg::fail($sformatf("%s:%0d: tap %0d is not a number", path, line_number, k));
        end
        delay[input_number][k] = value;
        if (k > 0 && value <= delay[input_number][k-1]) begin
          abq_tb_pkg::fail($sformatf(
                           "%s:%0d: tap delays do not increase at tap %0d", path, line_number, k));
        end
      end
      if (delay[input_number][TAPS-1] <= PERIOD_TICKS) begin
        abq_tb_pkg::fail($sformatf("%s:%0d: the line does not span one period", path, line_number));
      end
      taps_loaded[input_number] = 1;
    end
    $fclose(fd);
    // A stimulus without pilot B may leave out its line, which then stays idle
    for (int i = 0; i < NUM_INPUTS; i++) begin
      if (!taps_loaded[i] && i != PILOT_B_INPUT) begin
        abq_tb_pkg::fail($sformatf("%s: no taps for input %0d", path, i));
      end
    end
  endtask

  function automatic void read_next_hit();
    string  line;
    string  words [$];
    longint values[5];
    pending = 0;
    while (!hits_done) begin
      if ($fgets(line, hits_fd) == 0) begin
        hits_done = 1;
        $fclose(hits_fd);
        return;
      end
      hits_line++;
      abq_tb_pkg::split_words(line, words);
      if (words.size() == 0) continue;
      if (words[0] != "hit" || words.size() != 6) begin
        abq_tb_pkg::fail($sformatf("hits.txt:%0d: not a hit line", hits_line));
        continue;
      end
      for (int j = 0; j < 5; j++) begin
        if (!abq_tb_pkg::parse_number(words[j+1], 0, values[j])) begin
          abq_tb_pkg::fail($sformatf("hits.txt:%0d: field %0d is not a number", hits_line, j + 1));
        end
      end
      if (values[1] < 0 || values[1] >= INPUT_COUNT || values[3] < -1 || values[3] >= TAP_COUNT ||
          values[4] < -1 || values[4] >= TAP_COUNT) begin
        abq_tb_pkg::fail($sformatf("hits.txt:%0d: input or flip out of range", hits_line));
        continue;
      end
      if (pending_cycle > values[0] && hits_line > 1) begin
        abq_tb_pkg::fail($sformatf("hits.txt:%0d: hits are not in cycle order", hits_line));
      end
      pending_cycle = values[0];
      pending_input = int'(values[1]);
      pending_elapsed = values[2];
      pending_flip_a = int'(values[3]);
      pending_flip_b = int'(values[4]);
      pending = 1;
      return;
    end
  endfunction

  task automatic start(input string directory);
    load_taps({directory, "/taps.txt"});
    hits_fd = $fopen({directory, "/hits.txt"}, "r");
    if (hits_fd == 0) begin
      abq_tb_pkg::fail($sformatf("cannot open %s/hits.txt", directory));
      return;
    end
    hits_done = 0;
    pending_cycle = -1;
    read_next_hit();
  endtask

  function automatic logic [TAPS-1:0] snapshot(input int input_number, input longint elapsed);
    logic [TAPS-1:0] bits;
    for (int k = 0; k < TAPS; k++) bits[k] = elapsed > delay[input_number][k];
    return bits;
  endfunction

  // Drive the snapshot of each cycle at the edge that starts it
  always @(posedge clk) begin
    logic [NUM_INPUTS-1:0][TAPS-1:0] next_therm;
    logic [NUM_INPUTS-1:0] next_hit;
    longint now;
    now = abq_tb_pkg::cycle;
    next_therm = '0;
    next_hit = '0;

    // The line keeps running for one more cycle after a strobe
    for (int i = 0; i < NUM_INPUTS; i++) begin
      if (tail_valid[i]) next_therm[i] = snapshot(i, tail_elapsed[i]);
      tail_valid[i] = 0;
    end

    while (pending && pending_cycle <= now) begin
      if (pending_cycle < now) begin
        abq_tb_pkg::fail($sformatf(
                         "hits.txt:%0d: hit for cycle %0d is late", hits_line, pending_cycle));
      end else if (!taps_loaded[pending_input]) begin
        abq_tb_pkg::fail($sformatf("hits.txt:%0d: input %0d has no taps", hits_line, pending_input));
      end else if (now - last_hit_cycle[pending_input] < 2) begin
        abq_tb_pkg::fail(
            $sformatf("hits.txt:%0d: input %0d hits twice within 2 cycles", hits_line, pending_input
            ));
      end else if (pending_elapsed <= delay[pending_input][0] ||
                   pending_elapsed > delay[pending_input][0] + PERIOD_TICKS) begin
        abq_tb_pkg::fail(
            $sformatf("hits.txt:%0d: elapsed %0d outside (D_0, D_0 + P]", hits_line, pending_elapsed
            ));
      end else if (!abq_tb_pkg::sources_stopped) begin
        next_therm[pending_input] = snapshot(pending_input, pending_elapsed);
        if (pending_flip_a >= 0) begin
          next_therm[pending_input][pending_flip_a] = !next_therm[pending_input][pending_flip_a];
        end
        if (pending_flip_b >= 0) begin
          next_therm[pending_input][pending_flip_b] = !next_therm[pending_input][pending_flip_b];
        end
        next_hit[pending_input] = 1'b1;
        last_hit_cycle[pending_input] = now;
        tail_elapsed[pending_input] = pending_elapsed + PERIOD_TICKS;
        tail_valid[pending_input] = 1;
        hits_driven++;
        if (!first_hit_seen) begin
          first_hit_seen = 1;
          abq_tb_pkg::seen($sformatf("event first_hit_count %0d", abq_tb_pkg::count_mirror));
        end
      end
      read_next_hit();
    end

    therm <= next_therm;
    hit   <= next_hit;
  end

endmodule
