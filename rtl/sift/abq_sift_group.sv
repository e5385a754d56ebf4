// Group stage of the sifting unit. Kept records of one mapped slot form a
// group across both lanes and over cycles; the next kept record of another
// slot, a frame start or the end of a run closes it. Each lane hands on at
// most one token, the event of the group its record closed or its raw record,
// and a dropped multi-click makes no token, only a mark for the decoy tap.
module abq_sift_group (
    input logic clk,
    input logic rst_n,
    input abq_sift_pkg::classified_t classified,
    output abq_sift_pkg::grouped_t grouped,
    output logic group_open
);
  import abq_pkg::*;
  import abq_sift_pkg::*;

  typedef struct packed {
    logic open;
    logic [SLOT_W-1:0] mapped_slot;
    logic squash;
    sift_event_t event_data;
  } group_t;

  group_t group;
  group_t group_next;
  grouped_t next;

  // Group through lane 0 and lane 1
  group_t grown;
  logic [LANES-1:0] kept;
  logic [LANES-1:0] closes;
  sift_event_t [LANES-1:0] closing;
  logic [LANES-1:0] closing_squash;
  logic records;
  logic finish_close;

  always_comb begin
    group_t current;
    current = group;
    records = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic joins;
      kept[lane] = classified.lanes[lane].record_class == CLASS_KEPT;
      records |= classified.lanes[lane].record_class inside {CLASS_RAW, CLASS_KEPT};
      joins = current.open && classified.lanes[lane].mapped_slot == current.mapped_slot;
      closes[lane] = kept[lane] && !joins && current.open;
      closing[lane] = current.event_data;
      closing_squash[lane] = current.squash;
      if (kept[lane] && joins) begin
        // Joins: basis and bit against the first member
        if (classified.lanes[lane].basis != current.event_data.basis) begin
          current.event_data.mixed = 1'b1;
          current.event_data.multi = 1'b1;
        end
        if (classified.lanes[lane].bit_value != current.event_data.bit_value) begin
          current.event_data.multi = 1'b1;
        end
      end else if (kept[lane]) begin
        current.open = 1'b1;
        current.mapped_slot = classified.lanes[lane].mapped_slot;
        current.squash = classified.squash;
        current.event_data.slot = classified.lanes[lane].slot;
        current.event_data.check = classified.lanes[lane].check;
        current.event_data.slot_class = classified.lanes[lane].slot_class;
        current.event_data.multi = 1'b0;
        current.event_data.mixed = 1'b0;
        current.event_data.basis = classified.lanes[lane].basis;
        current.event_data.bit_value = classified.lanes[lane].bit_value;
      end
    end
    grown = current;
  end

  // A frame start closes the group, and so does the end of a run, which
  // comes in a cycle of its own
  assign finish_close = classified.frame_start || (!records && classified.run_end);

  always_comb begin
    next = '0;
    next.reload = classified.reload;
    next.seed = classified.seed;
    next.frame_start = classified.frame_start;
    next.flush = finish_close && !classified.frame_start;
    next.run_end = classified.run_end;
    for (int lane = 0; lane < LANES; lane++) begin
      logic close_lane;
      sift_event_t event_data;
      logic squash;
      close_lane = finish_close ? lane == 0 && group.open : closes[lane];
      event_data = finish_close ? group.event_data : closing[lane];
      squash = finish_close ? group.squash : closing_squash[lane];
      next.tokens[lane].word = classified.lanes[lane].word;
      next.tokens[lane].slot_class = classified.lanes[lane].slot_class;
      next.tokens[lane].event_data = event_data;
      if (!finish_close && classified.lanes[lane].record_class == CLASS_RAW) begin
        next.tokens[lane].kind = TOKEN_RAW;
      end
      if (close_lane) begin
        if (event_data.multi && !squash) begin
          next.tokens[lane].dropped = 1'b1;
          next.closed[SIFT_CNT_MULTI_DROP] += INCREMENT_W'(1);
        end else begin
          next.tokens[lane].kind = TOKEN_EVENT;
          if (event_data.multi) begin
            next.closed[SIFT_CNT_SQUASHED] += INCREMENT_W'(1);
          end
        end
      end
    end
    group_next = grown;
    if (finish_close) begin
      group_next.open = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group.open <= 1'b0;
      grouped.frame_start <= 1'b0;
      grouped.flush <= 1'b0;
      grouped.run_end <= 1'b0;
      grouped.reload <= 1'b0;
      grouped.closed <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        grouped.tokens[lane].kind <= TOKEN_NONE;
        grouped.tokens[lane].dropped <= 1'b0;
      end
    end else begin
      group.open <= group_next.open;
      grouped.frame_start <= next.frame_start;
      grouped.flush <= next.flush;
      grouped.run_end <= next.run_end;
      grouped.reload <= next.reload;
      grouped.closed <= next.closed;
      for (int lane = 0; lane < LANES; lane++) begin
        grouped.tokens[lane].kind <= next.tokens[lane].kind;
        grouped.tokens[lane].dropped <= next.tokens[lane].dropped;
      end
    end
    group.mapped_slot <= group_next.mapped_slot;
    group.squash <= group_next.squash;
    group.event_data <= group_next.event_data;
    grouped.seed <= next.seed;
    for (int lane = 0; lane < LANES; lane++) begin
      grouped.tokens[lane].event_data <= next.tokens[lane].event_data;
      grouped.tokens[lane].slot_class <= next.tokens[lane].slot_class;
      grouped.tokens[lane].word <= next.tokens[lane].word;
    end
  end

  assign group_open = group.open;

endmodule
