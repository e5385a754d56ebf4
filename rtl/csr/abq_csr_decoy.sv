// Decoy counter registers
//
// DECOY_CTRL and DECOY_CFG go to the slot map as written, with a pulse on
// every write, and the slot map commits them with FRAME_CFG. A TBL_DATA
// access is refused at decode while ENABLE as written is set or was set in
// the cycle before, or counting, the ENABLE committed at the slot map's
// output, is set. Otherwise it goes to the unit as one request and ends
// when both copies are written or the read data is back. ADDR steps only
// after an access the unit served.
module abq_csr_decoy (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic [abq_pkg::APB_ADDR_W-1:0] addr,
    input  logic                           write,
    input  logic [abq_pkg::APB_DATA_W-1:0] wdata,
    input  logic [abq_pkg::APB_DATA_W-1:0] wmask,
    input  logic                           write_commit,
    output logic [abq_pkg::APB_DATA_W-1:0] rdata,
    output logic                           hit,
    output logic                           error,

    // Table window
    output logic                           table_hit,
    input  logic                           table_start,
    output logic                           table_done,
    output logic [abq_pkg::APB_DATA_W-1:0] table_rdata,

    input logic counting,
    abq_decoy_ctl_if.csr decoy,
    output abq_pkg::decoy_cfg_t settings,
    output logic settings_write
);
  import abq_pkg::*;

  // DECOY_CTRL fields
  localparam int unsigned ENABLE_BIT = 0;
  localparam int unsigned QUALIFY_BIT = 1;

  // DECOY_STAT fields
  localparam int unsigned HELD_BIT = 0;
  localparam int unsigned OPEN_BIT = 1;
  localparam int unsigned COUNTING_BIT = 2;

  localparam int unsigned RELEASE_BIT = 0;
  localparam int unsigned FIRST_HIGH_W = FRAME_W - 32;

  // Register fields
  logic enable;
  logic enable_last;
  logic qualify;
  logic [DECOY_FRAMES_W-1:0] frames;
  logic [DECOY_WORD_ADDR_W-1:0] table_addr;

  // The fields leave the gaps of DECOY_CTRL and DECOY_CFG unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [APB_DATA_W-1:0] merged;
  /* verilator lint_on UNUSEDSIGNAL */
  logic read_only;
  logic refused;
  logic table_data;
  logic table_waiting;
  logic table_request;
  logic table_write;
  logic [APB_DATA_W-1:0] table_wdata;
  logic release_pulse;

  // Read image and decode
  always_comb begin
    rdata = '0;
    hit = 1'b1;
    read_only = 1'b0;
    table_data = 1'b0;
    case (addr)
      REG_DECOY_CTRL: begin
        rdata[ENABLE_BIT]  = enable;
        rdata[QUALIFY_BIT] = qualify;
      end
      REG_DECOY_CFG: rdata[DECOY_FRAMES_W-1:0] = frames;
      REG_DECOY_STAT: begin
        rdata[HELD_BIT] = decoy.result_held;
        rdata[OPEN_BIT] = decoy.window_open;
        rdata[COUNTING_BIT] = counting;
        read_only = 1'b1;
      end
      REG_DECOY_RELEASE: rdata = '0;
      REG_DECOY_TBL_ADDR: rdata[DECOY_WORD_ADDR_W-1:0] = table_addr;
      REG_DECOY_TBL_DATA: table_data = 1'b1;
      REG_DECOY_FRAMES: begin
        rdata = decoy.result_frames;
        read_only = 1'b1;
      end
      REG_DECOY_FIRST_LO: begin
        rdata = decoy.result_first[31:0];
        read_only = 1'b1;
      end
      REG_DECOY_FIRST_HI: begin
        rdata[FIRST_HIGH_W-1:0] = decoy.result_first[FRAME_W-1:32];
        read_only = 1'b1;
      end
      REG_DECOY_OVERRUN: begin
        rdata = decoy.overrun;
        read_only = 1'b1;
      end
      default: hit = 1'b0;
    endcase

    for (int n = 0; n < DECOY_COUNTERS; n++) begin
      if (addr == REG_DECOY_COUNT0 + APB_ADDR_W'(4 * n)) begin
        rdata = decoy.result_counts[n];
        hit = 1'b1;
        read_only = 1'b1;
      end
    end
  end

  // A commit of ENABLE = 1 in the access cycle of the write that clears it
  // reaches counting only one cycle after enable falls, so we also refuse
  // on the ENABLE of the cycle before. Nothing can then raise counting
  // while the access is on its way.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_last <= DECOY_CFG_RESET.enable;
    end else begin
      enable_last <= enable;
    end
  end

  assign refused = table_data && (enable || enable_last || counting);
  assign table_hit = table_data && !refused;
  assign error = hit && ((write && read_only) || refused);
  assign merged = (rdata & ~wmask) | (wdata & wmask);

  // Settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable  <= DECOY_CFG_RESET.enable;
      qualify <= DECOY_CFG_RESET.qualify;
      frames  <= DECOY_CFG_RESET.frames;
    end else if (write_commit) begin
      case (addr)
        REG_DECOY_CTRL: begin
          enable  <= merged[ENABLE_BIT];
          qualify <= merged[QUALIFY_BIT];
        end
        REG_DECOY_CFG: frames <= merged[DECOY_FRAMES_W-1:0];
        default: ;
      endcase
    end
  end

  assign settings = '{enable: enable, qualify: qualify, frames: frames};

  // Write pulse of the settings, in step with the new value
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settings_write <= 1'b0;
    end else begin
      settings_write <= write_commit && |wmask && addr inside {REG_DECOY_CTRL, REG_DECOY_CFG};
    end
  end

  // Release, a cycle after its write like every command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_pulse <= 1'b0;
    end else begin
      release_pulse <= write_commit && addr == REG_DECOY_RELEASE && wdata[RELEASE_BIT]
          && wmask[RELEASE_BIT];
    end
  end

  // Table window
  assign table_done  = table_waiting && decoy.table_ack;
  assign table_rdata = decoy.table_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_waiting <= 1'b0;
      table_request <= 1'b0;
    end else begin
      table_request <= table_start;
      if (table_start) begin
        table_waiting <= 1'b1;
      end else if (table_done) begin
        table_waiting <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (table_start) begin
      table_write <= write;
      table_wdata <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_addr <= '0;
    end else if (write_commit && addr == REG_DECOY_TBL_ADDR) begin
      table_addr <= merged[DECOY_WORD_ADDR_W-1:0];
    end else if (table_done) begin
      table_addr <= table_addr + 1'b1;
    end
  end

  // Unit controls
  assign decoy.table_request = table_request;
  assign decoy.table_write = table_write;
  assign decoy.table_addr = table_addr;
  assign decoy.table_wdata = table_wdata;
  assign decoy.release_result = release_pulse;

endmodule
