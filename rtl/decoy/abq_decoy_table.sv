// Class table of the decoy counters, kept twice so that each lane has a copy
// to itself. A register access writes both copies in one cycle, or reads
// copy 0, in a cycle without lookups, and is acknowledged one cycle later.
module abq_decoy_table #(
    parameter int unsigned DEPTH = abq_pkg::DECOY_TABLE_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Lookups
    input  logic [abq_pkg::LANES-1:0]                             lookup,
    input  logic [abq_pkg::LANES-1:0][         $clog2(DEPTH)-1:0] slot,
    output logic [abq_pkg::LANES-1:0][abq_pkg::DECOY_CLASS_W-1:0] slot_class,

    // Register access
    input  logic                                                     request,
    input  logic                                                     write,
    input  logic [$clog2(DEPTH/abq_pkg::DECOY_ENTRIES_PER_WORD)-1:0] addr,
    input  logic [                          abq_pkg::APB_DATA_W-1:0] wdata,
    output logic                                                     ack,
    output logic [                          abq_pkg::APB_DATA_W-1:0] rdata
);
  import abq_pkg::*;

  localparam int unsigned INDEX_W = $clog2(DECOY_ENTRIES_PER_WORD);
  localparam int unsigned WORDS = DEPTH / DECOY_ENTRIES_PER_WORD;
  localparam int unsigned WORD_ADDR_W = $clog2(WORDS);
  localparam int unsigned MACRO_WORDS = 2048;
  localparam int unsigned BANK_WORDS = WORDS > MACRO_WORDS ? MACRO_WORDS : WORDS;
  localparam int unsigned BANKS = WORDS / BANK_WORDS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned BANK_W = BANKS > 1 ? $clog2(BANKS) : 1;

  typedef logic [WORD_ADDR_W-1:0] word_addr_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;

  function automatic bank_t bank_of(input word_addr_t word_addr);
    return BANKS > 1 ? bank_t'(word_addr >> BANK_ADDR_W) : '0;
  endfunction

  // Lookup addresses
  word_addr_t [LANES-1:0] slot_word;
  logic [LANES-1:0][INDEX_W-1:0] slot_index;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      slot_word[lane]  = word_addr_t'(slot[lane] >> INDEX_W);
      slot_index[lane] = slot[lane][INDEX_W-1:0];
    end
  end

  // An access waits for a cycle with no lookup
  logic  pending;
  logic  serve;
  bank_t access_bank;

  assign serve = (request || pending) && lookup == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
      ack <= 1'b0;
    end else begin
      pending <= (request || pending) && !serve;
      ack <= serve;
    end
  end

  always_ff @(posedge clk) begin
    if (serve) begin
      access_bank <= bank_of(addr);
    end
  end

  // Two copies of the banks
  logic [LANES-1:0][BANKS-1:0][APB_DATA_W-1:0] bank_rdata;

  for (genvar copy = 0; copy < LANES; copy++) begin : g_copy
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic lookup_here;
      logic access_here;
      bank_addr_t bank_addr;

      assign lookup_here = lookup[copy] && bank_of(slot_word[copy]) == bank_t'(bank);
      assign access_here = serve && bank_of(addr) == bank_t'(bank);
      assign bank_addr   = access_here ? bank_addr_t'(addr) : bank_addr_t'(slot_word[copy]);

      abq_ram_sp #(
          .DEPTH(BANK_WORDS),
          .WIDTH(APB_DATA_W)
      ) u_ram (
          .clk  (clk),
          .en   (lookup_here || access_here),
          .we   (access_here && write),
          .addr (bank_addr),
          .wdata(wdata),
          .rdata(bank_rdata[copy][bank])
      );
    end
  end

  // Entry select, in the cycle after the lookup
  bank_t [LANES-1:0] lookup_bank;
  logic [LANES-1:0][INDEX_W-1:0] lookup_index;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lookup[lane]) begin
        lookup_bank[lane]  <= bank_of(slot_word[lane]);
        lookup_index[lane] <= slot_index[lane];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [APB_DATA_W-1:0] word;
      word = bank_rdata[lane][lookup_bank[lane]];
      slot_class[lane] = word[DECOY_CLASS_W*lookup_index[lane]+:DECOY_CLASS_W];
    end
  end

  assign rdata = bank_rdata[0][access_bank];

endmodule
