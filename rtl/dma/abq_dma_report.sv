// Completion, moderation, pointer writeback and the bus-error state.
// B responses arrive in AW order, so the completed region grows one burst at a time; RING_WR is
// moved to its end, less the first word of a frame start whose second word is still out, when
// IRQ_COUNT words wait, the oldest has waited IRQ_TIMEOUT cycles, or a run has ended and the B
// of its last burst is in. A failing B freezes the completed region, collects every other B,
// discards the buffer and rewinds admission to it.
module abq_dma_report
  import abq_dma_pkg::*;
#(
    parameter int unsigned POS_W   = 29,
    parameter int unsigned CREDITS = 48
) (
    input logic clk,
    input logic rst_n,

    // Write responses
    input logic b_event,
    input logic [1:0] b_resp,
    input issued_t b_entry,

    // Configuration
    input logic [abq_pkg::AXI_ADDR_W-1:0] ring_base,
    input logic [POS_W-1:0] size_words,
    input logic wb_enable,
    input logic [abq_pkg::AXI_ADDR_W-1:3] wb_addr,
    input logic [IRQ_COUNT_W-1:0] irq_count,
    input logic [TIMEOUT_W-1:0] irq_timeout,
    input logic error_clear,
    input logic restart,
    input logic [STAMP_W-1:0] now,

    // Admission side
    input logic marker_push,
    input marker_t marker_value,
    input logic [DROP_W-1:0] records_admitted,
    input logic burst_formed,
    input logic run_end,
    input logic bus_quiet,

    // Pointer writeback
    output logic wb_request,
    input  logic wb_taken,

    // Ring
    output logic [POS_W-1:0] ring_wr,
    output logic ring_pulse,

    // Error state
    output logic error,
    output logic error_pulse,
    output logic [1:0] error_resp,
    output logic [abq_pkg::AXI_ADDR_W-1:0] error_addr,
    output logic halt,
    output logic jump,
    output logic [POS_W-1:0] jump_pos,
    output logic loss_valid,
    output logic [DROP_W-1:0] loss_records,
    output marker_t loss_marker,

    // Resources handed back to admission
    output logic credit_release,
    output logic [MARKER_COUNT_W-1:0] marker_release,

    output logic busy
);

  localparam int unsigned MARKER_PTR_W = $clog2(MARKER_DEPTH);
  localparam int unsigned HALT_CYCLES = 4;
  localparam int unsigned END_INDEX_W = CREDITS > 1 ? $clog2(CREDITS) : 1;
  localparam int unsigned END_SLOTS = 2 ** END_INDEX_W;
  localparam int unsigned END_SEQ_W = END_INDEX_W + 1;

  typedef enum logic [1:0] {
    STATE_RUN,
    STATE_COLLECT,
    STATE_GATHER,
    STATE_HALT
  } state_e;

  function automatic logic [POS_W-1:0] ring_add(input logic [POS_W-1:0] position,
                                                input logic [BURST_WORDS_W-1:0] words,
                                                input logic [POS_W-1:0] size);
    logic [POS_W:0] sum;
    logic [POS_W:0] wrapped;
    sum = {1'b0, position} + (POS_W + 1)'(words);
    wrapped = sum - {1'b0, size};
    return wrapped[POS_W] ? sum[POS_W-1:0] : wrapped[POS_W-1:0];
  endfunction

  state_e state;
  logic [2:0] halt_count;
  logic release_pending;
  logic [POS_W-1:0] complete_raw;
  logic [POS_W-1:0] complete;
  logic split_pending;
  logic [POS_W-1:0] unreported;
  logic [AGE_W-1:0] oldest_age;
  logic wb_busy;
  logic [DROP_W-1:0] records_done;

  // One B
  logic b_good;
  logic b_bad;
  logic b_data;
  logic good_data;
  logic [BURST_WORDS_W-1:0] advance;
  logic [STAMP_W-1:0] stamp_age;

  assign b_good = b_event && b_resp == AXI_RESP_OKAY;
  assign b_bad = b_event && b_resp != AXI_RESP_OKAY;
  assign b_data = b_event && !b_entry.writeback;
  assign good_data = state == STATE_RUN && b_good && !b_entry.writeback;
  assign advance = b_entry.burst.words - BURST_WORDS_W'(b_entry.burst.split_end)
      + BURST_WORDS_W'(split_pending);
  assign stamp_age = now - b_entry.burst.stamp;

  // Report decision
  logic count_hit;
  logic age_hit;
  logic end_due;
  logic report;

  assign count_hit = unreported >= POS_W'(irq_count);
  assign age_hit = oldest_age >= AGE_W'(irq_timeout);
  assign report = state == STATE_RUN && !wb_busy && !b_bad && unreported != '0
      && (count_hit || age_hit || end_due);

  // Run ends. Bursts are numbered as admission forms them and their Bs return in that order. A
  // run end marks the newest burst formed, which is the run's last, and falls due when that
  // burst's B is in, or at once when every burst formed has its B. A due end is met by the
  // next report, whatever the run state is by then, or dropped when no word waits. In the
  // error state ends fall due at once and wait for the release like any report.
  logic [END_SEQ_W-1:0] formed;
  logic [END_SEQ_W-1:0] answered;
  logic [END_SEQ_W-1:0] formed_next;
  logic [END_SEQ_W-1:0] in_flight;
  logic [END_INDEX_W-1:0] end_index;
  logic [END_SLOTS-1:0] end_mark;
  logic end_now;
  logic end_set;
  logic end_hit;
  logic end_taken;
  logic end_reset;

  assign formed_next = formed + END_SEQ_W'(burst_formed);
  assign in_flight = formed_next - answered - END_SEQ_W'(b_data);
  assign end_index = END_INDEX_W'(formed_next - 1'b1);
  assign end_now = run_end && (state != STATE_RUN || in_flight == '0);
  assign end_set = run_end && !end_now;
  assign end_hit = b_data && end_mark[answered[END_INDEX_W-1:0]];
  assign end_taken = end_due && state == STATE_RUN && (report || unreported == '0);
  assign end_reset = jump || restart;

  always_ff @(posedge clk) begin
    if (!rst_n || end_reset) begin
      formed   <= '0;
      answered <= '0;
      end_mark <= '0;
    end else begin
      formed <= formed_next;
      if (b_data) answered <= answered + 1'b1;
      if (end_set) end_mark[end_index] <= 1'b1;
      if (end_hit) end_mark[answered[END_INDEX_W-1:0]] <= 1'b0;
    end
  end

  // Bursts dropped at a rewind take their marks along, so their runs fall due there
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_due <= 1'b0;
    end else begin
      end_due <= (end_due && !end_taken) || end_now || end_hit
          || (end_reset && (end_mark != '0 || end_set));
    end
  end

  // Drop markers in flight, oldest first
  marker_t marker_mem[MARKER_DEPTH];
  logic [MARKER_PTR_W-1:0] marker_write;
  logic [MARKER_PTR_W-1:0] marker_read;
  logic [MARKER_COUNT_W-1:0] marker_count;
  logic [MARKER_COUNT_W-1:0] marker_pop;
  logic gather_step;
  marker_t gathered;

  assign gather_step = state == STATE_GATHER && marker_count != '0;
  assign marker_pop  = good_data ? b_entry.burst.markers : MARKER_COUNT_W'(gather_step);

  always_ff @(posedge clk) begin
    if (marker_push) marker_mem[marker_write] <= marker_value;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || jump) begin
      marker_write <= '0;
      marker_read  <= '0;
      marker_count <= '0;
    end else begin
      if (marker_push) marker_write <= marker_write + 1'b1;
      marker_read  <= marker_read + MARKER_PTR_W'(marker_pop);
      marker_count <= marker_count + MARKER_COUNT_W'(marker_push) - marker_pop;
    end
  end

  // Error state
  logic discard;
  logic releasing;

  assign discard   = state == STATE_GATHER && marker_count == '0;
  assign releasing = state == STATE_HALT && halt_count == '0 && (release_pending || error_clear);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= STATE_RUN;
      halt_count <= '0;
      release_pending <= 1'b0;
      error_pulse <= 1'b0;
      error_resp <= '0;
      error_addr <= '0;
      jump <= 1'b0;
      loss_valid <= 1'b0;
    end else begin
      error_pulse <= 1'b0;
      jump <= 1'b0;
      loss_valid <= 1'b0;
      case (state)
        STATE_RUN: begin
          release_pending <= 1'b0;
          if (b_bad) begin
            state <= STATE_COLLECT;
            error_pulse <= 1'b1;
            error_resp <= b_resp;
            error_addr <= b_entry.writeback ? {wb_addr, 3'b000} :
                ring_base + abq_pkg::AXI_ADDR_W'({complete_raw[POS_W-1:1], 4'b0000});
          end
        end
        STATE_COLLECT: begin
          if (bus_quiet) state <= STATE_GATHER;
        end
        STATE_GATHER: begin
          if (discard) begin
            state <= STATE_HALT;
            halt_count <= 3'(HALT_CYCLES);
            jump <= 1'b1;
            loss_valid <= 1'b1;
          end
        end
        default: begin
          if (halt_count != '0) halt_count <= halt_count - 1'b1;
          else if (release_pending || error_clear) state <= STATE_RUN;
        end
      endcase
      if (state != STATE_RUN && error_clear) release_pending <= 1'b1;
    end
  end

  // Lost records: every data record admitted and not completed, plus the counts of lost markers
  always_ff @(posedge clk) begin
    if (state == STATE_COLLECT) begin
      gathered <= '{reasons: REASON_W'(1) << abq_pkg::DROP_BUS_ERROR, count: '0};
    end else if (gather_step) begin
      gathered.reasons <= gathered.reasons | marker_mem[marker_read].reasons;
      gathered.count   <= add_saturate(gathered.count, marker_mem[marker_read].count);
    end
    if (discard) begin
      loss_records <= records_admitted - records_done;
      loss_marker.reasons <= gathered.reasons;
      loss_marker.count <= add_saturate(gathered.count, records_admitted - records_done);
      jump_pos <= complete;
    end
  end

  assign halt  = state != STATE_RUN;
  assign error = state != STATE_RUN;

  // Completed region, reports and writeback
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      complete_raw <= '0;
      complete <= '0;
      split_pending <= 1'b0;
      unreported <= '0;
      ring_wr <= '0;
      ring_pulse <= 1'b0;
      wb_busy <= 1'b0;
      wb_request <= 1'b0;
      records_done <= rst_n ? records_admitted : '0;
      credit_release <= 1'b0;
      marker_release <= '0;
    end else begin
      ring_pulse <= 1'b0;
      credit_release <= b_data;
      marker_release <= marker_pop;

      if (good_data) begin
        complete_raw <= ring_add(complete_raw, b_entry.burst.words, size_words);
        complete <= ring_add(complete, advance, size_words);
        split_pending <= b_entry.burst.split_end;
        records_done <= records_done + DROP_W'(b_entry.burst.records);
      end
      unreported <= (report ? '0 : unreported) + (good_data ? POS_W'(advance) : '0);

      if (report) begin
        ring_wr <= complete;
        wb_busy <= wb_enable;
        wb_request <= wb_enable;
        ring_pulse <= !wb_enable;
      end else if (wb_taken) begin
        wb_request <= 1'b0;
      end

      // The writeback's B sets RING whatever its response and whatever the state. A failing
      // one has already sent us to the error state, but RING_WR and its records are complete.
      if (b_event && b_entry.writeback) begin
        wb_busy <= 1'b0;
        ring_pulse <= 1'b1;
      end

      // WB_EN can be cleared in the error state, and the owed writeback is then a plain report
      if (releasing && !wb_enable && wb_request) begin
        wb_busy <= 1'b0;
        wb_request <= 1'b0;
        ring_pulse <= 1'b1;
      end

      // The good region before the failing record is reported once the error is cleared, and a
      // writeback that had no AW yet stays requested until then
      if (discard) begin
        complete_raw  <= complete;
        split_pending <= 1'b0;
        records_done  <= records_admitted;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (good_data && advance != '0 && (report || unreported == '0))) begin
      oldest_age <= rst_n && stamp_age < STAMP_W'(2 ** AGE_W) ? AGE_W'(stamp_age) : '1;
    end else if (oldest_age != '1) begin
      oldest_age <= oldest_age + 1'b1;
    end
  end

  // Words and a writeback waiting for the release do not keep the error state busy. The release
  // cycle counts as busy, so the registered IDLE never shows the cycle between.
  logic owed;

  assign owed = unreported != '0 || wb_busy || wb_request;
  assign busy = (state == STATE_RUN && owed) || releasing || state == STATE_COLLECT
      || state == STATE_GATHER || credit_release || marker_release != '0 || jump || loss_valid;

endmodule
