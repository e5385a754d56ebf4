// Cover points of the record stream, the host ring and bus errors
module abq_dma_cover
  import abq_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic            [    LANES-1:0] rec_valid,
    input record_t         [    LANES-1:0] rec_word,
    input logic            [AXI_ADDR_W-1:0] awaddr,
    input logic                            awvalid,
    input logic                            awready,
    input logic            [AXI_DATA_W-1:0] wdata,
    input logic            [AXI_STRB_W-1:0] wstrb,
    input logic                            wvalid,
    input logic                            wready,
    input logic            [          1:0] bresp,
    input logic                            bvalid,
    input logic                            bready
);

  typedef enum logic [2:0] {
    KIND_DETECTION,
    KIND_FRAME_FIRST,
    KIND_FRAME_SECOND,
    KIND_DROP
  } kind_e;

  localparam int unsigned WORDS_PER_BEAT = AXI_DATA_W / REC_W;

  function automatic kind_e kind_of(input record_t word);
    if (word[REC_INPUT_LSB+:INPUT_W] == REC_CODE_DROP) return KIND_DROP;
    if (word[REC_INPUT_LSB+:INPUT_W] != REC_CODE_FRAME) return KIND_DETECTION;
    if (word[REC_FLAGS_LSB+FRAME_FLAG_SECOND]) return KIND_FRAME_SECOND;
    return KIND_FRAME_FIRST;
  endfunction

  // Records from the slot map, lane by lane
  covergroup record_in_cg with function sample (int lane, record_t word);
    cp_lane: coverpoint lane {bins lane[] = {[0 : LANES - 1]};}
    cp_kind: coverpoint kind_of(word) {
      bins detection = {KIND_DETECTION};
      bins frame_first = {KIND_FRAME_FIRST};
      bins frame_second = {KIND_FRAME_SECOND};
    }
    cp_in_gate: coverpoint word[REC_FLAGS_LSB+FLAG_IN_GATE] iff (kind_of(word) == KIND_DETECTION);
    cp_in_marker: coverpoint word[REC_FLAGS_LSB+FLAG_IN_MARKER] iff (kind_of(word) == KIND_DETECTION);
    cp_afterpulse: coverpoint word[REC_FLAGS_LSB+FLAG_AFTERPULSE] iff (kind_of(word) == KIND_DETECTION);
    cp_unlocked: coverpoint word[REC_FLAGS_LSB+FLAG_UNLOCKED] iff (kind_of(word) == KIND_DETECTION);
    cp_realign: coverpoint word[REC_FLAGS_LSB+FRAME_FLAG_REALIGN] iff (kind_of(word) == KIND_FRAME_FIRST);

    // A frame start always leaves as a pair, first word on lane 0 and second
    // on lane 1, so the other two lane and kind pairs cannot occur.
    cp_lane_kind: coverpoint {lane[0], kind_of(word)} {
      bins lane0_detection = {{1'b0, KIND_DETECTION}};
      bins lane1_detection = {{1'b1, KIND_DETECTION}};
      bins lane0_frame_first = {{1'b0, KIND_FRAME_FIRST}};
      bins lane1_frame_second = {{1'b1, KIND_FRAME_SECOND}};
    }
  endgroup

  // Words written into the ring, with the drop reasons
  covergroup record_out_cg with function sample (record_t word);
    cp_kind: coverpoint kind_of(word) {
      bins detection = {KIND_DETECTION};
      bins frame_first = {KIND_FRAME_FIRST};
      bins frame_second = {KIND_FRAME_SECOND};
      bins drop = {KIND_DROP};
    }
    cp_ring_full: coverpoint word[REC_FLAGS_LSB+DROP_RING_FULL] iff (kind_of(word) == KIND_DROP) {
      bins set = {1'b1};
    }
    cp_buffer_full: coverpoint word[REC_FLAGS_LSB+DROP_BUFFER_FULL] iff (kind_of(word) == KIND_DROP) {
      bins set = {1'b1};
    }
    cp_bus_error: coverpoint word[REC_FLAGS_LSB+DROP_BUS_ERROR] iff (kind_of(word) == KIND_DROP) {
      bins set = {1'b1};
    }
  endgroup

  // Bursts: ring wrap, bus errors and the first burst after one
  covergroup burst_cg with function sample (logic wrapped, logic after_error);
    cp_wrap: coverpoint wrapped {bins wrap = {1'b1};}
    cp_resume: coverpoint after_error {bins resumed = {1'b1};}
  endgroup

  covergroup response_cg with function sample (logic [1:0] response);
    cp_response: coverpoint response {
      bins okay = {2'b00};
      bins slverr = {2'b10};
      bins decerr = {2'b11};
    }
  endgroup

  record_in_cg record_in = new();
  record_out_cg record_out = new();
  burst_cg burst = new();
  response_cg response = new();

  logic [AXI_ADDR_W-1:0] last_awaddr;
  logic burst_seen;
  logic error_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_seen <= 1'b0;
      error_seen <= 1'b0;
      last_awaddr <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (rec_valid[lane]) record_in.sample(lane, rec_word[lane]);
      end

      if (wvalid && wready) begin
        for (int half = 0; half < WORDS_PER_BEAT; half++) begin
          if (wstrb[half*REC_W/8]) record_out.sample(wdata[half*REC_W+:REC_W]);
        end
      end

      if (awvalid && awready) begin
        burst.sample(burst_seen && awaddr < last_awaddr, error_seen);
        last_awaddr <= awaddr;
        burst_seen <= 1'b1;
        error_seen <= 1'b0;
      end

      if (bvalid && bready) begin
        response.sample(bresp);
        if (bresp[1]) error_seen <= 1'b1;
      end
    end
  end

endmodule

bind abq_dma abq_dma_cover u_dma_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .rec_valid(rec.valid),
    .rec_word (rec.word),
    .awaddr   (axi.awaddr),
    .awvalid  (axi.awvalid),
    .awready  (axi.awready),
    .wdata    (axi.wdata),
    .wstrb    (axi.wstrb),
    .wvalid   (axi.wvalid),
    .wready   (axi.wready),
    .bresp    (axi.bresp),
    .bvalid   (axi.bvalid),
    .bready   (axi.bready)
);
