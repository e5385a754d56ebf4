// Code-density histogram and table build of one input.
// A pass clears the 192 bins, counts samples until H = 2^limit_log2 of them
// are in, then reads the bins once in order and turns the running sum into
// table entries for the shadow bank. A count is a read in one cycle and a
// write of the incremented bin in the next, so a sample right behind a
// counted one is skipped. A build, once begun, always runs to its end.
module abq_tdc_hist #(
    parameter int unsigned HITS_LOG2_W = 5
) (
    input logic clk,
    input logic rst_n,

    // Pass control
    input logic start,
    input logic stop,
    input logic [HITS_LOG2_W-1:0] hits_log2,
    output logic building,
    output logic built,
    output logic [abq_pkg::CODE_W-1:0] span,

    // Samples
    input logic sample_valid,
    input logic [abq_pkg::CODE_W-1:0] sample_code,

    // Shadow table writes
    output logic build_write,
    output logic [abq_pkg::TABLE_ADDR_W-1:0] build_addr,
    output logic [abq_pkg::TABLE_W-1:0] build_data
);
  import abq_pkg::*;

  // Count of samples up to 2^24, running sum of bins, 2 * sum + bin, and
  // that value times 2048 ahead of the shift by limit_log2
  localparam int unsigned HITS_LOG2_RESET = 8;
  localparam int unsigned HITS_W = HIST_W + 1;
  localparam int unsigned SUM_W = HIST_W + 1;
  localparam int unsigned VALUE_W = SUM_W + 1;
  localparam int unsigned SCALE_LOG2 = FINE_W - 1;
  localparam int unsigned SCALED_W = VALUE_W + SCALE_LOG2;
  localparam logic [TABLE_ADDR_W-1:0] LAST_ADDR = TABLE_ADDR_W'(TABLE_DEPTH - 1);
  localparam logic [SCALED_W-1:0] ENTRY_MAX = SCALED_W'(TABLE_MAX);

  typedef enum logic [2:0] {
    HIST_IDLE,
    HIST_CLEAR,
    HIST_COUNT,
    HIST_BUILD,
    HIST_BUILT
  } hist_state_e;

  // building and built are flop copies of state == HIST_BUILD and
  // state == HIST_BUILT, so that the swap and restart logic behind them
  // starts at a register.
  hist_state_e state;
  logic restart;
  logic [HITS_LOG2_W-1:0] limit_log2;
  logic [HITS_LOG2_W-1:0] next_log2;
  logic [HITS_W-1:0] limit;
  logic [HITS_W-1:0] hits;
  logic reached;
  logic [TABLE_ADDR_W-1:0] sweep_addr;
  logic reading;

  logic [TABLE_ADDR_W-1:0] sample_addr;
  logic take;
  logic write_pending;
  logic [TABLE_ADDR_W-1:0] write_addr;

  logic ram_en;
  logic ram_we;
  logic [TABLE_ADDR_W-1:0] ram_addr;
  logic [HIST_W-1:0] ram_wdata;
  logic [HIST_W-1:0] ram_rdata;
  logic [HIST_W-1:0] bin_next;

  logic bin_valid;
  logic [TABLE_ADDR_W-1:0] bin_addr;
  logic value_valid;
  logic [TABLE_ADDR_W-1:0] value_addr;
  logic [SUM_W-1:0] sum;
  logic [VALUE_W-1:0] value;
  logic [CODE_W-1:0] span_work;
  logic shift_valid;
  logic [TABLE_ADDR_W-1:0] shift_addr;
  logic [SCALED_W-1:0] shifted;
  logic last_write;

  // Pass state
  assign reached = |(hits & limit);
  assign last_write = shift_valid && (shift_addr == LAST_ADDR);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= HIST_IDLE;
      restart <= 1'b0;
      limit_log2 <= HITS_LOG2_W'(HITS_LOG2_RESET);
      next_log2 <= HITS_LOG2_W'(HITS_LOG2_RESET);
      sweep_addr <= '0;
      reading <= 1'b0;
      hits <= '0;
      span <= '0;
      building <= 1'b0;
      built <= 1'b0;
    end else begin
      if (start) begin
        next_log2 <= hits_log2;
      end

      case (state)
        HIST_BUILD: begin
          if (start) begin
            restart <= 1'b1;
          end else if (stop) begin
            restart <= 1'b0;
          end
          if (reading) begin
            sweep_addr <= sweep_addr + 1'b1;
            if (sweep_addr == LAST_ADDR) begin
              reading <= 1'b0;
            end
          end
          if (last_write) begin
            span <= span_work;
            sweep_addr <= '0;
            restart <= 1'b0;
            building <= 1'b0;
            if (restart || start) begin
              state <= HIST_CLEAR;
              limit_log2 <= start ? hits_log2 : next_log2;
            end else begin
              state <= HIST_BUILT;
              built <= 1'b1;
            end
          end
        end

        HIST_CLEAR: begin
          if (start) begin
            sweep_addr <= '0;
            limit_log2 <= hits_log2;
          end else if (stop) begin
            state <= HIST_IDLE;
          end else begin
            sweep_addr <= sweep_addr + 1'b1;
            if (sweep_addr == LAST_ADDR) begin
              sweep_addr <= '0;
              hits <= '0;
              state <= HIST_COUNT;
            end
          end
        end

        HIST_COUNT: begin
          if (start) begin
            state <= HIST_CLEAR;
            sweep_addr <= '0;
            limit_log2 <= hits_log2;
          end else if (stop) begin
            state <= HIST_IDLE;
          end else if (reached && !write_pending) begin
            state    <= HIST_BUILD;
            reading  <= 1'b1;
            building <= 1'b1;
          end else if (take) begin
            hits <= hits + 1'b1;
          end
        end

        default: begin
          if (start) begin
            state <= HIST_CLEAR;
            sweep_addr <= '0;
            limit_log2 <= hits_log2;
            built <= 1'b0;
          end else if (stop) begin
            state <= HIST_IDLE;
            built <= 1'b0;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    limit <= HITS_W'(1) << limit_log2;
  end

  // Sample counting. A count-up of the bin read last cycle blocks the port.
  assign sample_addr = (sample_code == '0) ? '0 : TABLE_ADDR_W'(sample_code - 1'b1);
  assign take = sample_valid && (state == HIST_COUNT) && !reached && !write_pending && !start
      && !stop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pending <= 1'b0;
    end else begin
      write_pending <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      write_addr <= sample_addr;
    end
  end

  // A bin stops at all ones, which only a broken line could reach
  assign bin_next = (&ram_rdata) ? ram_rdata : ram_rdata + 1'b1;

  // Histogram port
  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = sweep_addr;
    ram_wdata = '0;
    if (state == HIST_CLEAR) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
    end else if (write_pending) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = write_addr;
      ram_wdata = bin_next;
    end else if (take) begin
      ram_en   = 1'b1;
      ram_addr = sample_addr;
    end else if (reading) begin
      ram_en = 1'b1;
    end
  end

  abq_ram_sp #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH(HIST_W)
  ) u_bins (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Build, stage 1: bin read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bin_valid   <= 1'b0;
      value_valid <= 1'b0;
      shift_valid <= 1'b0;
    end else begin
      bin_valid   <= reading;
      value_valid <= bin_valid;
      shift_valid <= value_valid;
    end
  end

  always_ff @(posedge clk) begin
    bin_addr <= sweep_addr;
  end

  // Build, stage 2: 2 * sum + bin, and the span
  always_ff @(posedge clk) begin
    if (state != HIST_BUILD) begin
      sum <= '0;
      span_work <= '0;
    end else if (bin_valid) begin
      sum <= sum + SUM_W'(ram_rdata);
      if (ram_rdata != '0) begin
        span_work <= CODE_W'(bin_addr) + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    value <= {sum, 1'b0} + VALUE_W'(ram_rdata);
    value_addr <= bin_addr;
  end

  // Build, stage 3: times 2048, truncated by the shift
  always_ff @(posedge clk) begin
    shifted <= ({value, SCALE_LOG2'(0)}) >> limit_log2;
    shift_addr <= value_addr;
  end

  // Build, stage 4: clamp and write
  assign build_write = shift_valid;
  assign build_addr  = shift_addr;
  assign build_data  = (shifted > ENTRY_MAX) ? TABLE_W'(TABLE_MAX) : TABLE_W'(shifted);


endmodule
