// Register access to the table banks.
// A request is held until the fill after reset is done, then checked and
// carried out. A write goes straight to the shadow bank it names, and a read
// waits for a cycle in which its input has no lookup, at most one cycle
// because hits on one input are two cycles apart. The bank that a table
// build is writing is closed to both.
module abq_tdc_table_window (
    input logic clk,
    input logic rst_n,
    input logic tables_ready,
    input logic [abq_pkg::NUM_INPUTS-1:0] active_bank,
    input logic [abq_pkg::NUM_INPUTS-1:0] event_valid,
    input logic [abq_pkg::NUM_INPUTS-1:0] building,

    // Request and answer
    input logic request,
    input logic request_write,
    input logic [abq_pkg::INPUT_W-1:0] request_input,
    input logic request_bank,
    input logic [abq_pkg::TABLE_ADDR_W-1:0] request_addr,
    input logic [abq_pkg::TABLE_W-1:0] request_wdata,
    output logic ack,
    output logic error,
    output logic [abq_pkg::TABLE_W-1:0] rdata,

    // Table ports
    output logic [abq_pkg::NUM_INPUTS-1:0] bank0_write,
    output logic [abq_pkg::NUM_INPUTS-1:0] bank1_write,
    output logic [abq_pkg::NUM_INPUTS-1:0] bank0_read,
    output logic [abq_pkg::NUM_INPUTS-1:0] bank1_read,
    output logic [abq_pkg::TABLE_ADDR_W-1:0] window_addr,
    output logic [abq_pkg::TABLE_W-1:0] window_wdata,
    input logic [abq_pkg::NUM_INPUTS-1:0][abq_pkg::TABLE_W-1:0] bank0_rdata,
    input logic [abq_pkg::NUM_INPUTS-1:0][abq_pkg::TABLE_W-1:0] bank1_rdata
);
  import abq_pkg::*;

  logic pending;
  logic pending_write;
  logic [INPUT_W-1:0] pending_input;
  logic pending_bank;
  logic [TABLE_ADDR_W-1:0] pending_addr;
  logic [TABLE_W-1:0] pending_wdata;

  logic [NUM_INPUTS-1:0] input_select;
  logic input_ok;
  logic addr_ok;
  logic bank_active;
  logic input_busy;
  logic input_building;
  logic refuse;
  logic serve;
  logic refuse_now;
  logic write_now;
  logic read_now;

  logic read_data_due;
  logic [NUM_INPUTS-1:0] read_select;
  logic read_bank;
  logic [TABLE_W-1:0] read_word;
  logic ack_q;
  logic error_q;
  logic [TABLE_W-1:0] rdata_q;

  // Request hold
  always_ff @(posedge clk) begin
    if (request) begin
      pending_write <= request_write;
      pending_input <= request_input;
      pending_bank  <= request_bank;
      pending_addr  <= request_addr;
      pending_wdata <= request_wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else if (request) begin
      pending <= 1'b1;
    end else if (refuse_now || write_now || read_now) begin
      pending <= 1'b0;
    end
  end

  // Checks
  always_comb begin
    for (int i = 0; i < NUM_INPUTS; i++) begin
      input_select[i] = (pending_input == INPUT_W'(i));
    end
  end

  assign input_ok = |input_select;
  assign addr_ok = (pending_addr < TABLE_ADDR_W'(TABLE_DEPTH));
  assign bank_active = |(input_select & ~(active_bank ^{NUM_INPUTS{pending_bank}}));
  assign input_busy = |(input_select & event_valid);
  assign input_building = |(input_select & building);
  assign refuse = !input_ok || !addr_ok || (pending_write && bank_active)
      || (input_building && !bank_active);

  assign serve = pending && tables_ready;
  assign refuse_now = serve && refuse;
  assign write_now = serve && !refuse && pending_write;
  assign read_now = serve && !refuse && !pending_write && !input_busy;

  // Table ports
  assign bank0_write = {NUM_INPUTS{write_now && !pending_bank}} & input_select;
  assign bank1_write = {NUM_INPUTS{write_now && pending_bank}} & input_select;
  assign bank0_read = {NUM_INPUTS{read_now && !pending_bank}} & input_select;
  assign bank1_read = {NUM_INPUTS{read_now && pending_bank}} & input_select;
  assign window_addr = pending_addr;
  assign window_wdata = pending_wdata;

  // Answer
  always_ff @(posedge clk) begin
    if (read_now) begin
      read_select <= input_select;
      read_bank   <= pending_bank;
    end
  end

  always_comb begin
    read_word = '0;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      if (read_select[i]) begin
        read_word = read_bank ? bank1_rdata[i] : bank0_rdata[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_data_due <= 1'b0;
      ack_q <= 1'b0;
      error_q <= 1'b0;
    end else begin
      read_data_due <= read_now;
      ack_q <= refuse_now || write_now || read_data_due;
      error_q <= refuse_now;
    end
  end

  always_ff @(posedge clk) begin
    if (read_data_due) begin
      rdata_q <= read_word;
    end
  end

  assign ack   = ack_q;
  assign error = error_q;
  assign rdata = rdata_q;

endmodule
