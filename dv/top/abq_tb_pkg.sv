// Shared state, logging and text parsing of the top-level testbench
package abq_tb_pkg;
  import abq_pkg::*;

  // Bench clock and time base mirror
  longint cycle = -1;
  coarse_t count_mirror = '0;
  longint load_edge = -1;
  coarse_t load_value = '0;
  int unsigned reset_generation = 0;
  bit sources_stopped = 0;

  // Results
  int unsigned errors = 0;
  int seen_fd = 0;

  // Register values as the bench wrote them, keyed by address
  logic [31:0] written[int unsigned];

  // Ring ownership as the host knows it
  longint unsigned host_rd = 0;
  longint unsigned known_wr = 0;

  // Writeback completions seen on the bus
  longint wb_done_cycle = -1;
  int unsigned wb_done_count = 0;

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void note(input string message);
    $display("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void seen(input string line);
    if (seen_fd != 0) $fdisplay(seen_fd, "%s", line);
  endfunction

  // Gate ports, epochs, strobes and writes, for the gate model
  int gate_fd = 0;

  function automatic void gate_log(input string line);
    if (gate_fd != 0) $fdisplay(gate_fd, "%s", line);
  endfunction

  // Register mirror
  function automatic logic [31:0] reset_value(input logic [APB_ADDR_W-1:0] address);
    case (address)
      REG_CH_EN: return 32'h0000_01FF;
      REG_DEAD_TIME: return 32'd8;
      REG_IRQ_COUNT: return 32'd64;
      REG_IRQ_TIMEOUT: return 32'd3840;
      default: return '0;
    endcase
  endfunction

  function automatic logic [31:0] reg_value(input logic [APB_ADDR_W-1:0] address);
    if (written.exists(address)) return written[address];
    return reset_value(address);
  endfunction

  function automatic logic run_bit();
    logic [31:0] value;
    value = reg_value(REG_RUN);
    return value[0];
  endfunction

  function automatic logic [IRQ_W-1:0] irq_mask();
    logic [31:0] value;
    value = reg_value(REG_IRQ_MASK);
    return value[IRQ_W-1:0];
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] ring_base();
    logic [31:0] low;
    logic [31:0] high;
    low  = reg_value(REG_RING_BASE_LO);
    high = reg_value(REG_RING_BASE_HI);
    return {high[7:0], low[31:8], 8'h00};
  endfunction

  function automatic longint unsigned ring_size();
    logic [31:0] value;
    value = reg_value(REG_RING_SIZE);
    return longint'({value[31:8], 8'h00});
  endfunction

  function automatic logic wb_enabled();
    logic [31:0] value;
    value = reg_value(REG_DMA_CTRL);
    return value[0];
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] wb_address();
    logic [31:0] low;
    logic [31:0] high;
    low  = reg_value(REG_WB_ADDR_LO);
    high = reg_value(REG_WB_ADDR_HI);
    return {high[7:0], low[31:3], 3'b000};
  endfunction

  // Text parsing
  function automatic void split_words(input string line, ref string words[$]);
    string word;
    byte   character;
    words.delete();
    word = "";
    for (int i = 0; i < line.len(); i++) begin
      character = line.getc(i);
      if (character == "#") break;
      // Space, tab, line feed, carriage return
      if (character == 8'd32 || character == 8'd9 || character == 8'd10 || character == 8'd13) begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(character)};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  function automatic string split_words_first(input string line);
    string words[$];
    split_words(line, words);
    return words.size() > 0 ? words[0] : "";
  endfunction

  function automatic bit parse_number(input string text, input bit hex, output longint value);
    longint result;
    bit negative;
    int first;
    int digit;
    byte character;
    result = 0;
    negative = 0;
    first = 0;
    value = 0;
    if (text.len() == 0) return 0;
    if (text.getc(0) == "-") begin
      negative = 1;
      first = 1;
    end
    if (text.len() > first + 2 && text.getc(
            first
        ) == "0" && (text.getc(
            first + 1
        ) == "x" || text.getc(
            first + 1
        ) == "X")) begin
      hex = 1;
      first += 2;
    end
    if (first >= text.len()) return 0;
    for (int i = first; i < text.len(); i++) begin
      character = text.getc(i);
      if (character == "_") continue;
      if (character >= "0" && character <= "9") digit = int'(character - "0");
      else if (hex && character >= "a" && character <= "f") digit = int'(character - "a") + 10;
      else if (hex && character >= "A" && character <= "F") digit = int'(character - "A") + 10;
      else return 0;
      result = hex ? (result << 4) + longint'(digit) : result * 10 + longint'(digit);
    end
    value = negative ? -result : result;
    return 1;
  endfunction

  // Ring offsets
  function automatic longint unsigned ring_distance(
      input longint unsigned from, input longint unsigned to, input longint unsigned size);
    if (size == 0) return 0;
    return (to + size - from) % size;
  endfunction

endpackage
