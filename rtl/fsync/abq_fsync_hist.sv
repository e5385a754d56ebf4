// Slot histogram of the frame sync. Records of one frame arrive in slot
// order, so we gather the hits of one 16-bin word in a write-back register
// and hand each finished word to a short queue. Two read-modify-write pipes
// drain the queue into 16 single-port banks interleaved by word, and a
// clear sweep writes every row of all banks at once. The correlator reads
// one word per cycle while the histogram is frozen, and skips words that
// the occupancy map shows empty.
module abq_fsync_hist
  import abq_pkg::*;
  import abq_fsync_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // Hits, lane 0 before lane 1
    input logic                         accumulate,
    input logic [LANES-1:0]             hit_valid,
    input logic [LANES-1:0][SLOT_W-1:0] hit_slot,

    // Sweep that zeroes every bin
    input  logic clear_start,
    output logic clear_busy,

    // Scan reads, data two cycles after the request
    input  logic                      read_en,
    input  logic   [HWORD_ADDR_W-1:0] read_addr,
    output hword_t                    read_data,

    // Occupancy map, one bit per word, read a row of 16 words at a time
    input  logic [PILOT_INDEX_W-1:0] occupied_row_addr,
    output logic [         BINS-1:0] occupied_row,

    output logic idle,
    input  logic restart,
    output logic drop_pulse
);

  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned PORTS = 2;
  localparam int unsigned DROP_OWED_W = 16;
  localparam int unsigned WORDS = BANKS * BANK_DEPTH;

  // Write-back register
  logic                            wb_valid;
  logic         [HWORD_ADDR_W-1:0] wb_addr;
  hword_t                          wb_inc;

  logic                            wb_valid_next;
  logic         [HWORD_ADDR_W-1:0] wb_addr_next;
  hword_t                          wb_inc_next;
  logic         [             1:0] push_count;
  hist_update_t                    push_first;
  hist_update_t                    push_second;

  always_comb begin
    wb_valid_next = wb_valid;
    wb_addr_next = wb_addr;
    wb_inc_next = wb_inc;
    push_count = '0;
    push_first = '0;
    push_second = '0;

    for (int lane = 0; lane < LANES; lane++) begin
      if (accumulate && hit_valid[lane]) begin
        if (wb_valid_next && wb_addr_next == hit_slot[lane][SLOT_W-1:BIN_SEL_W]) begin
          wb_inc_next[hit_slot[lane][BIN_SEL_W-1:0]] =
              sat_add(wb_inc_next[hit_slot[lane][BIN_SEL_W-1:0]], BIN_W'(1));
        end else begin
          if (wb_valid_next) begin
            if (push_count == 2'd0) begin
              push_first = '{addr: wb_addr_next, inc: wb_inc_next};
            end else begin
              push_second = '{addr: wb_addr_next, inc: wb_inc_next};
            end
            push_count = push_count + 2'd1;
          end
          wb_valid_next = 1'b1;
          wb_addr_next = hit_slot[lane][SLOT_W-1:BIN_SEL_W];
          wb_inc_next = '0;
          wb_inc_next[hit_slot[lane][BIN_SEL_W-1:0]] = BIN_W'(1);
        end
      end
    end

    // Freeze: the last word goes to the queue
    if (!accumulate && wb_valid_next) begin
      // Pushes come only while accumulating, so the second slot is never used at the freeze
      /* verilator coverage_off */
      if (push_count == 2'd0) begin
        push_first = '{addr: wb_addr_next, inc: wb_inc_next};
      end else begin
        push_second = '{addr: wb_addr_next, inc: wb_inc_next};
      end
      /* verilator coverage_on */
      push_count = push_count + 2'd1;
      wb_valid_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_start) begin
      wb_valid <= 1'b0;
    end else begin
      wb_valid <= wb_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    wb_addr <= wb_addr_next;
    wb_inc  <= wb_inc_next;
  end

  // Update queue
  hist_update_t                     queue_mem   [QUEUE_DEPTH];
  logic         [  QUEUE_PTR_W-1:0] queue_head;
  logic         [  QUEUE_PTR_W-1:0] queue_tail;
  logic         [QUEUE_COUNT_W-1:0] queue_count;
  logic         [QUEUE_COUNT_W-1:0] queue_room;
  logic         [              1:0] push_taken;
  logic         [              1:0] pop_count;
  hist_update_t [        PORTS-1:0] head;
  logic         [        PORTS-1:0] pop;

  assign head[0] = queue_mem[queue_head];
  assign head[1] = queue_mem[QUEUE_PTR_W'(queue_head+1'b1)];
  assign pop_count = 2'(pop[0]) + 2'(pop[1]);
  assign queue_room = QUEUE_COUNT_W'(QUEUE_DEPTH) - queue_count + QUEUE_COUNT_W'(pop_count);
  assign push_taken = (QUEUE_COUNT_W'(push_count) <= queue_room) ? push_count : 2'(queue_room);

  always_ff @(posedge clk) begin
    if (!rst_n || clear_start) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      queue_head  <= queue_head + QUEUE_PTR_W'(pop_count);
      queue_tail  <= queue_tail + QUEUE_PTR_W'(push_taken);
      queue_count <= queue_count + QUEUE_COUNT_W'(push_taken) - QUEUE_COUNT_W'(pop_count);
    end
  end

  always_ff @(posedge clk) begin
    if (push_taken != 2'd0) begin
      queue_mem[queue_tail] <= push_first;
    end
    if (push_taken == 2'd2) begin
      queue_mem[QUEUE_PTR_W'(queue_tail+1'b1)] <= push_second;
    end
  end

  // Lost updates, one pulse each
  //
  // Updates are lost when finished words come faster than the pipes drain
  // them for longer than the queue can absorb, for instance two a cycle that
  // all fall in one bank. Up to two can be lost in a cycle, so we owe the
  // pulses in a counter that pays one a cycle.
  //
  // The register restarts its count in the cycle before we see ENABLE set
  // and ignores our pulse of that cycle, so the rest are dropped here. They
  // belong to the search that was stopped. The pulse leaves straight from a
  // flop to keep the register's count off our input timing.
  logic [            1:0] drops_now;
  logic [  DROP_OWED_W:0] drops_total;
  logic [DROP_OWED_W-1:0] drops_owed;

  assign drops_now   = push_count - push_taken;
  assign drops_total = (DROP_OWED_W + 1)'(drops_owed) + (DROP_OWED_W + 1)'(drops_now);

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      drops_owed <= '0;
      drop_pulse <= 1'b0;
    end else begin
      drop_pulse <= drops_total != '0;
      if (drops_total > (DROP_OWED_W + 1)'({DROP_OWED_W{1'b1}})) begin
        drops_owed <= '1;
      end else if (drops_total != '0) begin
        drops_owed <= DROP_OWED_W'(drops_total - 1'b1);
      end
    end
  end

  // Read-modify-write pipes: read, register, add and write
  logic   [PORTS-1:0]                   read_stage_valid;
  logic   [PORTS-1:0][  BANK_SEL_W-1:0] read_stage_bank;
  logic   [PORTS-1:0][HWORD_ADDR_W-1:0] read_stage_word;
  hword_t [PORTS-1:0]                   read_stage_inc;
  logic   [PORTS-1:0]                   write_stage_valid;
  logic   [PORTS-1:0][  BANK_SEL_W-1:0] write_stage_bank;
  logic   [PORTS-1:0][ BANK_ADDR_W-1:0] write_stage_row;
  hword_t [PORTS-1:0]                   write_stage_inc;
  hword_t [PORTS-1:0]                   write_stage_old;
  hword_t [PORTS-1:0]                   write_stage_sum;
  logic   [PORTS-1:0][  BANK_SEL_W-1:0] head_bank;
  logic   [PORTS-1:0]                   head_blocked;

  // A bank cannot be read in the cycle it is written, and a word on its way
  // to a write is not read again until the write is done, or it would read
  // a stale value
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      head_bank[port] = head[port].addr[BANK_SEL_W-1:0];
      head_blocked[port] = 1'b0;
      for (int stage = 0; stage < PORTS; stage++) begin
        if ((read_stage_valid[stage] && read_stage_word[stage] == head[port].addr)
            || (write_stage_valid[stage] && write_stage_bank[stage] == head_bank[port])) begin
          head_blocked[port] = 1'b1;
        end
      end
    end
    pop[0] = queue_count != '0 && !clear_busy && !head_blocked[0];
    pop[1] = pop[0] && queue_count > QUEUE_COUNT_W'(1) && !head_blocked[1]
          && head_bank[1] != head_bank[0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_start) begin
      read_stage_valid  <= '0;
      write_stage_valid <= '0;
    end else begin
      read_stage_valid  <= pop;
      write_stage_valid <= read_stage_valid;
    end
  end

  hword_t bank_data[BANKS];

  always_ff @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      read_stage_bank[port]  <= head_bank[port];
      read_stage_word[port]  <= head[port].addr;
      read_stage_inc[port]   <= head[port].inc;
      write_stage_bank[port] <= read_stage_bank[port];
      write_stage_row[port]  <= read_stage_word[port][HWORD_ADDR_W-1:BANK_SEL_W];
      write_stage_inc[port]  <= read_stage_inc[port];
      write_stage_old[port]  <= bank_data[read_stage_bank[port]];
    end
  end

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      for (int bin = 0; bin < BINS; bin++) begin
        write_stage_sum[port][bin] =
            sat_add(write_stage_old[port][bin], write_stage_inc[port][bin]);
      end
    end
  end

  // Occupancy map
  //
  // A word is marked when its first update is written and the map is
  // zeroed with the clear request. It needs no reset of its own, because
  // every acquisition starts with a clear and only a scan reads it.
  logic [WORDS-1:0] occupied;

  always_ff @(posedge clk) begin
    if (clear_start) begin
      occupied <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (write_stage_valid[port]) begin
          occupied[{write_stage_row[port], write_stage_bank[port]}] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    occupied_row <= occupied[occupied_row_addr*BINS+:BINS];
  end

  // Clear sweep
  logic [BANK_ADDR_W-1:0] clear_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_busy <= 1'b0;
      clear_row  <= '0;
    end else if (clear_start) begin
      clear_busy <= 1'b1;
      clear_row  <= '0;
    end else if (clear_busy) begin
      clear_busy <= clear_row != BANK_ADDR_W'(BANK_DEPTH - 1);
      clear_row  <= clear_row + 1'b1;
    end
  end

  // Bank ports
  logic [BANK_SEL_W-1:0] scan_bank;
  logic [BANK_SEL_W-1:0] scan_bank_q;

  assign scan_bank = read_addr[BANK_SEL_W-1:0];

  always_ff @(posedge clk) begin
    scan_bank_q <= scan_bank;
    read_data   <= bank_data[scan_bank_q];
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic                     bank_en;
    logic                     bank_we;
    logic   [BANK_ADDR_W-1:0] bank_addr;
    hword_t                   bank_wdata;

    always_comb begin
      bank_en = read_en && scan_bank == BANK_SEL_W'(bank);
      bank_we = 1'b0;
      bank_addr = read_addr[HWORD_ADDR_W-1:BANK_SEL_W];
      bank_wdata = '0;
      for (int port = 0; port < PORTS; port++) begin
        if (pop[port] && head_bank[port] == BANK_SEL_W'(bank)) begin
          bank_en   = 1'b1;
          bank_addr = head[port].addr[HWORD_ADDR_W-1:BANK_SEL_W];
        end
      end
      for (int port = 0; port < PORTS; port++) begin
        if (write_stage_valid[port] && write_stage_bank[port] == BANK_SEL_W'(bank)) begin
          bank_en = 1'b1;
          bank_we = 1'b1;
          bank_addr = write_stage_row[port];
          bank_wdata = write_stage_sum[port];
        end
      end
      if (clear_busy) begin
        bank_en = 1'b1;
        bank_we = 1'b1;
        bank_addr = clear_row;
        bank_wdata = '0;
      end
    end

    abq_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(HWORD_W)
    ) u_ram (
        .clk  (clk),
        .en   (bank_en),
        .we   (bank_we),
        .addr (bank_addr),
        .wdata(bank_wdata),
        .rdata(bank_data[bank])
    );
  end

  assign idle = !wb_valid && queue_count == '0 && read_stage_valid == '0 && write_stage_valid == '0;

endmodule
