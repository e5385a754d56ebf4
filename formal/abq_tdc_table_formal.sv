// Proof harness of the table banks: every event uses one whole table
//
// Three inputs with 4-entry banks. The table banks, the window and the swap
// logic are the design's own; the fill after reset is the design's own too.
// The histogram builds are modelled by their contract: a build, once begun,
// writes the addresses 0 to DEPTH-1 in order, with any gaps, and holds
// building high until its last write. Events, register-window requests and
// the calibration commands are free, except that events and builds wait for
// the fill and the register bank sends one window request at a time.
//
// The properties, for every input:
//   one bank      an event enables the read of its active bank and no other
//   read bank     the entry of the next cycle is the word that read returned,
//                 and it carries that bank, whatever swaps in between
//   no write      once the fill is done, the active bank is never written
//   whole build   a bank is never active while a build has written part of it
module abq_tdc_table_formal #(
    parameter int unsigned INPUTS = 3,
    parameter int unsigned DEPTH  = 4
) (
    input logic                                                        clk,
    input logic [               INPUTS-1:0]                            event_in,
    input logic [               INPUTS-1:0][abq_pkg::TABLE_ADDR_W-1:0] event_addr_in,
    input logic [               INPUTS-1:0]                            build_begin,
    input logic [               INPUTS-1:0]                            build_step,
    input logic [               INPUTS-1:0][     abq_pkg::TABLE_W-1:0] build_data_in,
    input logic                                                        request_in,
    input logic                                                        request_write_in,
    input logic [     abq_pkg::INPUT_W-1:0]                            request_input_in,
    input logic                                                        request_bank_in,
    input logic [abq_pkg::TABLE_ADDR_W-1:0]                            request_addr_in,
    input logic [     abq_pkg::TABLE_W-1:0]                            request_wdata_in,
    input logic                                                        start_in,
    input logic                                                        swap_in,
    input logic                                                        auto_swap_in,
    input logic                                                        background_in,
    input logic [  abq_pkg::NUM_INPUTS-1:0]                            mask_in,
    input logic [  abq_pkg::NUM_INPUTS-1:0]                            built_in
);
  import abq_pkg::*;

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned HITS_LOG2_W = 5;

  // Start-up: two reset cycles
  logic [1:0] start = '0;
  logic rst_n;

  assign rst_n = start == 2'd2;

  always_ff @(posedge clk) begin
    if (!rst_n) start <= start + 2'd1;
  end

  // Fill after reset
  logic fill_write;
  logic [TABLE_ADDR_W-1:0] fill_addr;
  logic [TABLE_W-1:0] fill_data;
  logic tables_ready;

  abq_tdc_table_init #(
      .DEPTH(DEPTH)
  ) u_init (
      .clk         (clk),
      .rst_n       (rst_n),
      .fill_write  (fill_write),
      .fill_addr   (fill_addr),
      .fill_data   (fill_data),
      .tables_ready(tables_ready)
  );

  // Builds by the histogram contract
  logic [INPUTS-1:0] building;
  logic [INPUTS-1:0] build_write;
  logic [INPUTS-1:0][ADDR_W-1:0] build_count;
  logic [INPUTS-1:0][TABLE_ADDR_W-1:0] build_addr;

  for (genvar i = 0; i < INPUTS; i++) begin : g_build
    assign build_write[i] = building[i] && build_step[i];
    assign build_addr[i]  = TABLE_ADDR_W'(build_count[i]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        building[i] <= 1'b0;
        build_count[i] <= '0;
      end else if (!building[i]) begin
        building[i] <= build_begin[i] && tables_ready;
        build_count[i] <= '0;
      end else if (build_write[i]) begin
        build_count[i] <= build_count[i] + 1'b1;
        if (build_count[i] == ADDR_W'(DEPTH - 1)) building[i] <= 1'b0;
      end
    end
  end

  // Swap sequencing
  logic [NUM_INPUTS-1:0] unit_building;
  logic swap_now;
  logic unused_busy;
  logic unused_done;
  logic unused_done_pulse;
  logic [NUM_INPUTS-1:0] unused_start;
  logic [NUM_INPUTS-1:0] unused_stop;
  logic [HITS_LOG2_W-1:0] unused_hits_log2;
  logic unused_background;

  assign unit_building = NUM_INPUTS'(building);

  abq_tdc_build_ctl #(
      .HITS_LOG2_W(HITS_LOG2_W)
  ) u_build_ctl (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (start_in),
      .swap             (swap_in),
      .auto_swap        (auto_swap_in),
      .background_enable(background_in),
      .mask             (mask_in),
      .hits_log2        (HITS_LOG2_W'(8)),
      .busy             (unused_busy),
      .done             (unused_done),
      .done_pulse       (unused_done_pulse),
      .swap_now         (swap_now),
      .unit_start       (unused_start),
      .unit_stop        (unused_stop),
      .unit_hits_log2   (unused_hits_log2),
      .from_background  (unused_background),
      .unit_building    (unit_building),
      .unit_built       (built_in)
  );

  // Register window, one request at a time
  logic request_outstanding;
  logic window_ack;
  logic window_error;
  logic [TABLE_W-1:0] window_rdata;
  logic [NUM_INPUTS-1:0] window_bank0_write;
  logic [NUM_INPUTS-1:0] window_bank1_write;
  logic [NUM_INPUTS-1:0] window_bank0_read;
  logic [NUM_INPUTS-1:0] window_bank1_read;
  logic [TABLE_ADDR_W-1:0] window_addr;
  logic [TABLE_W-1:0] window_wdata;
  logic [NUM_INPUTS-1:0] active_wide;
  logic [NUM_INPUTS-1:0] event_wide;
  logic [NUM_INPUTS-1:0][TABLE_W-1:0] bank0_rdata_wide;
  logic [NUM_INPUTS-1:0][TABLE_W-1:0] bank1_rdata_wide;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_outstanding <= 1'b0;
    end else if (request_in) begin
      request_outstanding <= 1'b1;
    end else if (window_ack) begin
      request_outstanding <= 1'b0;
    end
  end

  always_comb begin
    if (!rst_n || request_outstanding) assume (!request_in);
  end

  abq_tdc_table_window u_window (
      .clk          (clk),
      .rst_n        (rst_n),
      .tables_ready (tables_ready),
      .active_bank  (active_wide),
      .event_valid  (event_wide),
      .building     (unit_building),
      .request      (request_in),
      .request_write(request_write_in),
      .request_input(request_input_in),
      .request_bank (request_bank_in),
      .request_addr (request_addr_in),
      .request_wdata(request_wdata_in),
      .ack          (window_ack),
      .error        (window_error),
      .rdata        (window_rdata),
      .bank0_write  (window_bank0_write),
      .bank1_write  (window_bank1_write),
      .bank0_read   (window_bank0_read),
      .bank1_read   (window_bank1_read),
      .window_addr  (window_addr),
      .window_wdata (window_wdata),
      .bank0_rdata  (bank0_rdata_wide),
      .bank1_rdata  (bank1_rdata_wide)
  );

  // Events wait for the fill, as the front ends do
  always_comb begin
    if (!tables_ready) assume (event_in == '0);
  end

  // Tables
  logic [INPUTS-1:0] active_bank;
  logic [INPUTS-1:0] entry_bank;
  logic [INPUTS-1:0][TABLE_W-1:0] entry;
  logic [INPUTS-1:0] bank0_write;
  logic [INPUTS-1:0] bank1_write;
  logic [INPUTS-1:0] lookup_bank0_read;
  logic [INPUTS-1:0] lookup_bank1_read;
  logic [INPUTS-1:0][TABLE_W-1:0] bank0_rdata;
  logic [INPUTS-1:0][TABLE_W-1:0] bank1_rdata;

  assign active_wide = NUM_INPUTS'(active_bank);
  assign event_wide  = NUM_INPUTS'(event_in);

  always_comb begin
    bank0_rdata_wide = '0;
    bank1_rdata_wide = '0;
    for (int i = 0; i < INPUTS; i++) begin
      bank0_rdata_wide[i] = bank0_rdata[i];
      bank1_rdata_wide[i] = bank1_rdata[i];
    end
  end

  for (genvar i = 0; i < INPUTS; i++) begin : g_table
    logic unused_bank0_read;
    logic unused_bank1_read;
    logic [TABLE_ADDR_W-1:0] unused_write_addr;
    logic [TABLE_ADDR_W-1:0] unused_read_addr;

    abq_tdc_table #(
        .DEPTH(DEPTH)
    ) u_table (
        .clk               (clk),
        .rst_n             (rst_n),
        .swap              (swap_now),
        .active_bank       (active_bank[i]),
        .fill_write        (fill_write),
        .fill_addr         (fill_addr),
        .fill_data         (fill_data),
        .build_write       (build_write[i]),
        .build_addr        (build_addr[i]),
        .build_data        (build_data_in[i]),
        .window_bank0_write(window_bank0_write[i]),
        .window_bank1_write(window_bank1_write[i]),
        .window_bank0_read (window_bank0_read[i]),
        .window_bank1_read (window_bank1_read[i]),
        .window_addr       (window_addr),
        .window_wdata      (window_wdata),
        .event_valid       (event_in[i]),
        .event_addr        (event_addr_in[i]),
        .entry_bank        (entry_bank[i]),
        .entry             (entry[i]),
        .bank0_write       (bank0_write[i]),
        .bank1_write       (bank1_write[i]),
        .bank0_read        (unused_bank0_read),
        .bank1_read        (unused_bank1_read),
        .lookup_bank0_read (lookup_bank0_read[i]),
        .lookup_bank1_read (lookup_bank1_read[i]),
        .write_addr        (unused_write_addr),
        .read_addr         (unused_read_addr),
        .bank0_rdata       (bank0_rdata[i]),
        .bank1_rdata       (bank1_rdata[i])
    );

    // The word the event's read returns, taken from the bank it read
    logic read_seen = 1'b0;
    logic read_bank;
    logic [TABLE_W-1:0] read_word;

    always_ff @(posedge clk) begin
      read_seen <= rst_n && event_in[i];
      if (event_in[i]) begin
        read_bank <= active_bank[i];
        read_word <= active_bank[i] ?
            u_table.u_bank1.g_flops.mem[ADDR_W'(event_addr_in[i])] :
            u_table.u_bank0.g_flops.mem[ADDR_W'(event_addr_in[i])];
      end
    end

    // The bank a build writes, from its first write on
    logic partial = 1'b0;
    logic partial_bank;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        partial <= 1'b0;
      end else if (build_write[i]) begin
        partial <= build_count[i] != ADDR_W'(DEPTH - 1);
        if (build_count[i] == '0) partial_bank <= bank1_write[i];
      end
    end

    // Properties
    always_comb begin
      if (rst_n) begin
        assert (!(lookup_bank0_read[i] && lookup_bank1_read[i]));
        assert (!event_in[i] || (active_bank[i] ? lookup_bank1_read[i] : lookup_bank0_read[i]));
        if (read_seen) begin
          assert (entry_bank[i] == read_bank);
          assert (entry[i] == read_word);
        end
        if (tables_ready) begin
          assert (!(active_bank[i] ? bank1_write[i] : bank0_write[i]));
        end
        if (partial) begin
          assert (partial_bank != active_bank[i]);
        end
      end
    end

    // Reachability of a swap between a read and its entry
    logic swap_after_read = 1'b0;

    always_ff @(posedge clk) begin
      swap_after_read <= rst_n && event_in[i] && swap_now;
    end

    always_comb begin
      if (rst_n) cover (swap_after_read && read_seen && entry_bank[i] != active_bank[i]);
    end
  end

endmodule
