// Interpreter of the model's script: register traffic, resets, bus and host settings
module abq_tb_script
  import abq_pkg::*;
(
    input  logic clk,
    input  logic irq,
    output logic rst_n
);
  // Reset held at start
  localparam int INITIAL_RESET = 16;

  string directory = ".";
  string lines[$];
  int line_numbers[$];
  longint end_cycle = -1;
  longint cycle_bound = 0;

  // Drain after the end of the sources
  int settle = 2000;
  int drain_bound = 200000;

  longint reset_cycle = -100;
  int resets = 0;

  initial rst_n = 1'b0;

  // Words first..last of a command are numbers
  function automatic bit numbers(input string words[$], input int first, input int last,
                                 input bit hex);
    longint value;
    for (int i = first; i <= last; i++) begin
      if (!abq_tb_pkg::parse_number(words[i], hex, value)) return 0;
    end
    return 1;
  endfunction

  // A command is well formed; waits and time-outs add to the cycle bound
  function automatic bit check_words(input string words[$]);
    longint value;
    int count;
    count = words.size() - 1;
    case (words[0])
      "wr", "wr_err": return count == 2 && numbers(words, 1, 2, 1);
      "wr_retry": begin
        if (count != 4 || !numbers(words, 1, 2, 1) || !numbers(words, 3, 3, 0)) return 0;
        void'(abq_tb_pkg::parse_number(words[3], 0, value));
        cycle_bound += value;
        return 1;
      end
      "rd": return count == 3 && numbers(words, 1, 3, 1);
      "rd_err": return count == 1 && numbers(words, 1, 1, 1);
      "rd_log": return count == 2 && numbers(words, 1, 1, 1);
      "poll_until": begin
        if (count != 5 || !numbers(words, 1, 3, 1) || !numbers(words, 4, 4, 0)) return 0;
        void'(abq_tb_pkg::parse_number(words[4], 0, value));
        if (value > cycle_bound) cycle_bound = value;
        return 1;
      end
      "mark": return count == 1;
      "watch": begin
        if (count != 3 || !numbers(words, 1, 1, 1) || !numbers(words, 2, 2, 0)) return 0;
        void'(abq_tb_pkg::parse_number(words[2], 0, value));
        cycle_bound += value;
        return 1;
      end
      "poll": begin
        if (count != 4 || !numbers(words, 1, 3, 1) || !numbers(words, 4, 4, 0)) return 0;
        void'(abq_tb_pkg::parse_number(words[4], 0, value));
        cycle_bound += value;
        return 1;
      end
      "wait_cycle", "end": begin
        if (count != 1 || !numbers(words, 1, 1, 0)) return 0;
        void'(abq_tb_pkg::parse_number(words[1], 0, value));
        if (value > cycle_bound) cycle_bound = value;
        return 1;
      end
      "wait", "wait_irq", "reset": begin
        if (count != 1 || !numbers(words, 1, 1, 0)) return 0;
        void'(abq_tb_pkg::parse_number(words[1], 0, value));
        cycle_bound += value;
        return 1;
      end
      "burst": begin
        if (count < 4 || (count - 1) % 3 != 0) return 0;
        for (int i = 2; i <= count; i += 3) begin
          if (words[i] != "w" && words[i] != "r") return 0;
          if (!numbers(words, i + 1, i + 2, 1)) return 0;
        end
        return 1;
      end
      "axi", "host", "decoy": begin
        if (count == 1 && words[1] == "error_clear") return 1;
        return count == 2 && numbers(words, 2, 2, 0);
      end
      default: return 0;
    endcase
  endfunction

  task automatic load_script(input string path);
    int fd;
    int line_number;
    string line;
    string words[$];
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
      if (!check_words(words)) begin
        abq_tb_pkg::fail($sformatf("script.txt:%0d: cannot parse '%s'", line_number, words[0]));
        continue;
      end
      if (lines.size() > 0 && abq_tb_pkg::split_words_first(lines[$]) == "end") begin
        abq_tb_pkg::fail($sformatf("script.txt:%0d: command after end", line_number));
      end
      lines.push_back(line);
      line_numbers.push_back(line_number);
    end
    $fclose(fd);
  endtask

  function automatic longint number(input string text, input bit hex);
    longint value;
    void'(abq_tb_pkg::parse_number(text, hex, value));
    return value;
  endfunction

  task automatic wait_until(input longint target, input int line_number);
    if (abq_tb_pkg::cycle > target) begin
      abq_tb_pkg::note($sformatf("script.txt:%0d: cycle %0d has already passed", line_number, target
                       ));
    end
    while (abq_tb_pkg::cycle < target) @(posedge clk);
  endtask

  // Pull rst_n low for some cycles from the cycle that the last edge started. Resets
  // take turns at two kinds of access: a read of ID that starts in the first cycle
  // after the reset, and one held open through the reset that must complete after it.
  task automatic pulse_reset(input int cycles);
    logic [31:0] data;
    logic error;
    logic [APB_ADDR_W-1:0] address;
    bit held;
    held = resets % 2 == 1;
    address = u_decoy.reset_access ? REG_DECOY_TBL_DATA : REG_ID;
    resets++;
    u_apb.acquire();
    if (abq_tb_pkg::cycle >= 0) begin
      abq_tb_pkg::seen($sformatf("event reset %0d %0d", abq_tb_pkg::cycle, cycles));
    end
    rst_n <= 1'b0;
    if (held) u_apb.setup_phase(1'b0, address, '0, 4'h0);
    for (int i = 0; i < cycles; i++) begin
      @(posedge clk);
      if (i == 0) begin
        abq_tb_pkg::reset_generation++;
        reset_cycle = abq_tb_pkg::cycle;
        u_apb.clear_mirror();
        abq_tb_pkg::host_rd  = 0;
        abq_tb_pkg::known_wr = 0;
        if (held) u_apb.access_phase();
      end
    end
    rst_n <= 1'b1;
    if (held) u_apb.complete(1'b0, address, '0, 4'h0, 1'b1, data, error);
    else u_apb.transfer(1'b0, address, '0, 4'h0, data, error);
    // The table keeps what the RAM kept, so only the ID read has a known value
    if (error !== 1'b0 || (address == REG_ID && data !== ID_VALUE)) begin
      abq_tb_pkg::fail($sformatf(
                       "%s read %s gave 0x%08h, error %b",
                       address == REG_ID ? "ID" : "DECOY_TBL_DATA",
                       held ? "held through reset" : "after reset",
                       data,
                       error
                       ));
    end
    u_apb.release_bus();
  endtask

  task automatic run_command(input string line, input int line_number);
    string words[$];
    string where;
    longint value;
    longint start;
    logic error;
    logic [31:0] data;
    logic [31:0] expect_value;
    logic [31:0] mask;
    logic run_before;
    longint refused;
    longint first_refused;
    longint last_refused;
    logic [APB_ADDR_W-1:0] address;
    abq_tb_pkg::split_words(line, words);
    where = $sformatf("script.txt:%0d", line_number);
    case (words[0])
      "wr", "wr_err": begin
        run_before = abq_tb_pkg::run_bit();
        u_apb.write(APB_ADDR_W'(number(words[1], 1)), 32'(number(words[2], 1)), error);
        if (words[0] == "wr" && error !== 1'b0) begin
          abq_tb_pkg::fail($sformatf("%s: write 0x%s got PSLVERR", where, words[1]));
        end
        if (words[0] == "wr_err" && error !== 1'b1) begin
          abq_tb_pkg::fail($sformatf("%s: write 0x%s did not get PSLVERR", where, words[1]));
        end
        if (run_before && !abq_tb_pkg::run_bit()) u_host.note_run_gap();
      end
      // Write back to back while the write gets PSLVERR, for a guarded register, and log
      // the setup cycles of the first and last refused attempts and of the one taken
      "wr_retry": begin
        value = number(words[3], 0);
        start = abq_tb_pkg::cycle;
        refused = 0;
        first_refused = -1;
        last_refused = -1;
        forever begin
          u_apb.write(APB_ADDR_W'(number(words[1], 1)), 32'(number(words[2], 1)), error);
          if (error === 1'b0) break;
          if (error !== 1'b1) begin
            abq_tb_pkg::fail($sformatf("%s: write 0x%s ended with PSLVERR unknown", where, words[1]
                             ));
            break;
          end
          refused++;
          if (first_refused < 0) first_refused = u_apb.setup_cycle;
          last_refused = u_apb.setup_cycle;
          if (abq_tb_pkg::cycle - start > value) begin
            abq_tb_pkg::fail(
                $sformatf("%s: write 0x%s still refused after %0d cycles", where, words[1], value));
            break;
          end
          if (u_host.busy) begin
            @(posedge clk);
            #2;
          end
        end
        abq_tb_pkg::seen($sformatf(
                         "event retry %s %0d %0d %0d %0d",
                         words[4],
                         refused,
                         first_refused,
                         last_refused,
                         error === 1'b0 ? u_apb.setup_cycle : -1
                         ));
      end
      // Transfers back to back with the bus held, each logged with its setup cycle, the
      // cycle in which PREADY was high, PSLVERR and the read data; the model judges them
      "burst": begin
        u_apb.acquire();
        for (int i = 2; i < words.size(); i += 3) begin
          address = APB_ADDR_W'(number(words[i+1], 1));
          u_apb.transfer(words[i] == "w", address, 32'(number(words[i+2], 1)), 4'hF, data, error);
          if (error !== 1'b0 && error !== 1'b1) begin
            abq_tb_pkg::fail(
                $sformatf("%s: burst access 0x%s ended with PSLVERR unknown", where, words[i+1]));
          end
          abq_tb_pkg::seen($sformatf(
                           "event burst %s %0d %0d %0d %0d %08h",
                           words[1],
                           (i - 2) / 3,
                           u_apb.setup_cycle,
                           abq_tb_pkg::cycle - 1,
                           error === 1'b1,
                           words[i] == "w" ? 32'h0 : data
                           ));
        end
        u_apb.release_bus();
      end
      "rd": begin
        u_apb.read(APB_ADDR_W'(number(words[1], 1)), data, error);
        expect_value = 32'(number(words[2], 1));
        mask = 32'(number(words[3], 1));
        if (error !== 1'b0) begin
          abq_tb_pkg::fail($sformatf("%s: read 0x%s got PSLVERR", where, words[1]));
        end else if ((data & mask) !== (expect_value & mask)) begin
          abq_tb_pkg::fail($sformatf(
                           "%s: read 0x%s gave 0x%08h, expected 0x%08h under 0x%08h",
                           where,
                           words[1],
                           data,
                           expect_value,
                           mask
                           ));
        end
      end
      "rd_err": begin
        u_apb.read(APB_ADDR_W'(number(words[1], 1)), data, error);
        if (error !== 1'b1) begin
          abq_tb_pkg::fail($sformatf("%s: read 0x%s did not get PSLVERR", where, words[1]));
        end
      end
      "rd_log": begin
        u_apb.read(APB_ADDR_W'(number(words[1], 1)), data, error);
        if (error !== 1'b0)
          abq_tb_pkg::fail($sformatf("%s: read 0x%s got PSLVERR", where, words[1]));
        abq_tb_pkg::seen($sformatf("reg %s %08h", words[2], data));
      end
      "poll": begin
        mask = 32'(number(words[2], 1));
        expect_value = 32'(number(words[3], 1));
        value = number(words[4], 0);
        start = abq_tb_pkg::cycle;
        forever begin
          u_apb.read(APB_ADDR_W'(number(words[1], 1)), data, error);
          if (error !== 1'b0) begin
            abq_tb_pkg::fail($sformatf("%s: poll 0x%s got PSLVERR", where, words[1]));
            break;
          end
          if ((data & mask) == expect_value) break;
          if (abq_tb_pkg::cycle - start > value) begin
            abq_tb_pkg::fail($sformatf("%s: poll 0x%s timed out with 0x%08h", where, words[1], data
                             ));
            break;
          end
          repeat (4) @(posedge clk);
        end
      end
      // Poll until the field matches, by the given cycle at the latest, then wait for it
      "poll_until": begin
        mask = 32'(number(words[2], 1));
        expect_value = 32'(number(words[3], 1));
        value = number(words[4], 0);
        forever begin
          u_apb.read(APB_ADDR_W'(number(words[1], 1)), data, error);
          if (error !== 1'b0) begin
            abq_tb_pkg::fail($sformatf("%s: poll 0x%s got PSLVERR", where, words[1]));
            break;
          end
          if ((data & mask) == expect_value) begin
            abq_tb_pkg::seen($sformatf("event polled %s %0d", words[5], abq_tb_pkg::cycle));
            break;
          end
          if (abq_tb_pkg::cycle >= value) begin
            abq_tb_pkg::fail($sformatf(
                             "%s: poll 0x%s still reads 0x%08h at cycle %0d", where, words[1], data,
                             value));
            break;
          end
          repeat (4) @(posedge clk);
        end
        wait_until(value, line_number);
      end
      "mark": abq_tb_pkg::seen($sformatf("event mark %s %0d", words[1], abq_tb_pkg::cycle));
      // Back-to-back reads for some cycles, each logged with its setup cycle. The host
      // still gets the bus between two reads when it asks for it.
      "watch": begin
        value = number(words[2], 0);
        start = abq_tb_pkg::cycle;
        while (abq_tb_pkg::cycle - start < value) begin
          u_apb.read(APB_ADDR_W'(number(words[1], 1)), data, error);
          if (error !== 1'b0) begin
            abq_tb_pkg::fail($sformatf("%s: watch 0x%s got PSLVERR", where, words[1]));
            break;
          end
          abq_tb_pkg::seen($sformatf(
                           "event watch %s %0d %08h", words[3], abq_tb_pkg::cycle - 2, data));
          if (u_host.busy) begin
            @(posedge clk);
            #2;
          end
        end
      end
      "wait_cycle": wait_until(number(words[1], 0), line_number);
      "wait": repeat (number(words[1], 0)) @(posedge clk);
      "wait_irq": begin
        value = number(words[1], 0);
        start = abq_tb_pkg::cycle;
        while (irq !== 1'b1 && abq_tb_pkg::cycle - start < value) @(posedge clk);
        if (irq !== 1'b1)
          abq_tb_pkg::fail($sformatf("%s: no interrupt in %0d cycles", where, value));
        else abq_tb_pkg::seen($sformatf("event wait_irq %0d", abq_tb_pkg::cycle));
      end
      "reset": pulse_reset(int'(number(words[1], 0)));
      "axi": u_axi.configure(words[1], words.size() > 2 ? number(words[2], 0) : 0);
      "host": u_host.configure(words[1], words.size() > 2 ? number(words[2], 0) : 0);
      "decoy": u_decoy.configure(words[1], number(words[2], 0));
      "end": end_cycle = number(words[1], 0);
      default: abq_tb_pkg::fail($sformatf("%s: unknown command %s", where, words[0]));
    endcase
  endtask

  // Stop the sources, let the record path empty, stop the DMA and take the rest
  task automatic drain();
    logic [31:0] data;
    logic error;
    longint start;
    bit idle;
    abq_tb_pkg::sources_stopped = 1;
    abq_tb_pkg::seen($sformatf("event end %0d", abq_tb_pkg::cycle));
    repeat (settle) @(posedge clk);
    if (abq_tb_pkg::run_bit()) begin
      u_apb.write(REG_RUN, 32'h0, error);
      if (error !== 1'b0) abq_tb_pkg::fail("PSLVERR clearing RUN");
      u_host.note_run_gap();
    end
    start = abq_tb_pkg::cycle;
    idle  = 0;
    while (!idle && abq_tb_pkg::cycle - start < drain_bound) begin
      u_apb.read(REG_DMA_STAT, data, error);
      idle = error === 1'b0 && data[0] === 1'b1;
      if (!idle) repeat (16) @(posedge clk);
    end
    if (!idle)
      abq_tb_pkg::fail($sformatf("the DMA is not idle %0d cycles after RUN = 0", drain_bound));
    u_decoy.final_poll();
    u_host.finished = 1;
    u_host.service(1);
    if (u_host.ring_size() != 0) begin
      u_apb.read(REG_RING_WR, data, error);
      if (longint'(data) != abq_tb_pkg::host_rd) begin
        abq_tb_pkg::fail($sformatf(
                         "RING_WR 0x%08h moved after the DMA went idle (host at 0x%0h)",
                         data,
                         abq_tb_pkg::host_rd
                         ));
      end
    end
    if (u_axi.outstanding != 0 || u_axi.bursts.size() != 0 || u_axi.beats.size() != 0) begin
      abq_tb_pkg::fail($sformatf(
                       "AXI not quiet at the end: %0d outstanding, %0d bursts, %0d beats",
                       u_axi.outstanding,
                       u_axi.bursts.size(),
                       u_axi.beats.size()
                       ));
    end
  endtask

  initial begin
    if (!$value$plusargs("dir=%s", directory)) directory = ".";
    void'($value$plusargs("settle=%d", settle));
    void'($value$plusargs("drain_bound=%d", drain_bound));
    abq_tb_pkg::seen_fd = $fopen({directory, "/seen.txt"}, "w");
    if (abq_tb_pkg::seen_fd == 0)
      abq_tb_pkg::fail($sformatf("cannot write %s/seen.txt", directory));
    if ($test$plusargs("gate_log")) begin
      abq_tb_pkg::gate_fd = $fopen({directory, "/gates.txt"}, "w");
      if (abq_tb_pkg::gate_fd == 0)
        abq_tb_pkg::fail($sformatf("cannot write %s/gates.txt", directory));
    end
    u_latch.start(directory);
    load_script({directory, "/script.txt"});
    cycle_bound += longint'(settle + drain_bound) + 100000;

    // Initial reset with an access held through it
    @(posedge clk);
    pulse_reset(INITIAL_RESET);

    for (int i = 0; i < lines.size(); i++) begin
      run_command(lines[i], line_numbers[i]);
      if (end_cycle >= 0) break;
    end
    if (end_cycle >= 0) wait_until(end_cycle, 0);
    drain();
    tb_abq_top.finish();
  end

endmodule
