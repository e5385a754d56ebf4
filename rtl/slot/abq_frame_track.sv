// Frame stage of the slot map. Mapped stream cycles wait in a short queue,
// and each cycle the stage either places the head's detections in their
// frame or sends a frame start, which takes a cycle of its own; the caller
// refunds that cycle with a one-cycle merge stall. Frames are tracked as
// stream positions (epoch serial, slot), so the next boundary is one compare
// per record and an idle watermark can end a frame with no records.
// An armed offset costs three stalled cycles to find its first boundary
// after the stream's position, the furthest of the placed records, the frame
// start and the watermark; that boundary replaces the old one. The mapped
// slot is counted from a point with m = 0 that follows the stream.
module abq_frame_track (
    input logic clk,
    input logic rst_n,

    // Mapped stream cycle and the watermark's position in it
    input abq_slot_pkg::entry_t in_entry,
    input logic                 in_w_valid,
    input abq_slot_pkg::pos_t   in_w_pos,

    // Shadowed configuration, RUN and offset requests
    input logic                                           run,
    input abq_slot_pkg::frame_cfg_t                       shadow,
    input logic                                           config_write,
    input logic                                           arm_ctl,
    input logic                     [abq_pkg::SLOT_W-1:0] offset_ctl,
    input logic                                           arm_sync,
    input logic                     [abq_pkg::SLOT_W-1:0] offset_sync,

    // Placed cycle, and the point with m = 0 and the modulus of its mapped slots
    output abq_slot_pkg::placed_cycle_t out,
    output abq_slot_pkg::pos_t          map_zero,
    output abq_slot_pkg::len_t          map_len,

    // Queue state for the merge stall
    output logic [$clog2(abq_slot_pkg::QUEUE_DEPTH+1)-1:0] queue_count,
    output logic                                           queue_overflow,

    // Status
    output logic [abq_pkg::FRAME_W-1:0] frame_number,
    output logic [ abq_pkg::SLOT_W-1:0] offset_active,
    output logic                        offset_pending,
    output logic                        applied
);
  import abq_pkg::*;
  import abq_slot_pkg::*;

  localparam logic [PILOT_INDEX_W-1:0] LEN_PILOTS_M1_RESET = 8'hFF;
  localparam logic [MARKER_LEN_W-1:0] MARKER_LEN_RESET = 11'd1024;
  localparam len_t LEN_RESET = frame_len(LEN_PILOTS_M1_RESET);
  localparam int unsigned TARGET_W = LEN_W + 1;

  typedef enum logic [1:0] {
    CALC_IDLE,
    CALC_DELTA,
    CALC_TARGET,
    CALC_APPLY
  } calc_e;

  // A position at or past a boundary, and one strictly more than a slot past it
  function automatic logic reached(input pos_t pos, input pos_t limit);
    pos_t diff;
    diff = pos - limit;
    return !diff[POS_W-1];
  endfunction

  function automatic logic passed(input pos_t pos, input pos_t limit);
    pos_t diff;
    diff = pos - limit;
    return !diff[POS_W-1] && diff != '0;
  endfunction

  // Slot in frame of a distance from the frame start, held inside [0, LEN)
  function automatic logic [SLOT_W-1:0] held_slot(input pos_t distance, input len_t frame_slots);
    if (distance[POS_W-1]) begin
      return '0;
    end else if (distance >= POS_W'(frame_slots)) begin
      return SLOT_W'(frame_slots - 1'b1);
    end else begin
      return SLOT_W'(distance);
    end
  endfunction

  function automatic pos_t offset_pos(input logic [SLOT_W-1:0] frame_offset);
    return POS_W'(frame_offset);
  endfunction

  // Frame state
  frame_cfg_t cfg;
  len_t len;
  pos_t next_pos;
  pos_t frame_pos;
  pos_t realign_pos;
  pos_t realign_base;
  pos_t stream_pos;
  logic armed;
  logic [SLOT_W-1:0] armed_offset;
  logic [SLOT_W-1:0] offset;
  logic [SLOT_W-1:0] last_slot;
  logic [FRAME_W-1:0] frame;
  logic half;

  // Offset requests and the search for their boundary
  calc_e calc;
  logic request;
  logic [SLOT_W-1:0] request_offset;
  logic [SLOT_W-1:0] calc_offset;
  len_t delta;
  pos_t calc_base;
  pos_t calc_distance;
  logic [TARGET_W-1:0] target;
  logic signed [TARGET_W-1:0] target_back;
  logic stall;
  logic calc_start;
  logic calc_abort;
  logic calc_arm;
  logic calc_now;
  logic apply_now;
  pos_t apply_pos;

  // Queue
  logic push;
  logic pop;
  entry_t head;
  logic queue_empty;

  assign push = in_entry.rec[0].valid || in_entry.rebase;
  assign queue_empty = queue_count == '0;

  abq_slot_queue #(
      .WIDTH($bits(entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(in_entry),
      .pop      (pop),
      .head     (head),
      .count    (queue_count),
      .overflow (queue_overflow)
  );

  // Decision for this cycle
  // The current record is valid whenever the head has one
  /* verilator lint_off UNUSEDSIGNAL */
  mapped_t current;
  /* verilator lint_on UNUSEDSIGNAL */
  mapped_t second;
  pos_t boundary;
  logic fire;
  logic fire_by_watermark;
  logic mark_seen;
  logic emit_current;
  logic emit_second;
  logic rebase;
  logic commit_idle;
  len_t new_len;
  len_t len_next;
  logic [SLOT_W-1:0] offset_in_effect;

  assign current = half ? head.rec[1] : head.rec[0];
  assign second = head.rec[1];
  assign boundary = armed ? realign_pos : next_pos;
  assign stall = calc != CALC_IDLE;
  assign new_len = frame_len(shadow.len_pilots_m1);

  always_comb begin
    fire = 1'b0;
    fire_by_watermark = 1'b0;
    mark_seen = 1'b0;
    emit_current = 1'b0;
    emit_second = 1'b0;
    pop = 1'b0;
    rebase = 1'b0;
    if (stall) begin
      // held while an offset's boundary is found
    end else if (!queue_empty) begin
      if (!head.rec[0].valid) begin
        pop = 1'b1;
        rebase = head.rebase;
      end else if (reached(current.pos, boundary)) begin
        fire = 1'b1;
      end else if (!half && second.valid && reached(second.pos, boundary)) begin
        emit_current = 1'b1;
      end else begin
        emit_current = 1'b1;
        emit_second = !half && second.valid;
        pop = 1'b1;
        rebase = head.rebase;
      end
    end else if (!push && in_w_valid && passed(in_w_pos, boundary)) begin
      fire = 1'b1;
      fire_by_watermark = 1'b1;
    end else if (!push && in_w_valid) begin
      mark_seen = 1'b1;
    end
  end

  // Stream position: the furthest placed record or, while nothing is queued,
  // the last point the watermark is more than a slot past, as for a frame
  // start. Only a restart sets it back.
  pos_t mark_distance;
  logic current_ahead;
  logic second_ahead;
  logic mark_ahead;

  assign mark_distance = in_w_pos - stream_pos;
  assign current_ahead = passed(current.pos, stream_pos);
  assign second_ahead  = passed(second.pos, stream_pos);
  assign mark_ahead    = !mark_distance[POS_W-1] && mark_distance[POS_W-2:1] != '0;

  // Commit at a frame start, and every cycle while RUN = 0
  assign commit_idle = !run && !stall;
  assign len_next = fire || commit_idle ? new_len : len;

  // The seed mark of the registers toggles on every SIFT_SEED write, so two
  // writes between commits would cancel out. We note every change of it
  // instead and toggle the committed mark once at the commit that follows.
  logic seed_mark_last;
  logic seed_written;
  logic seed_pending;
  sift_cfg_t sift_next;

  assign seed_pending = seed_written || shadow.sift.seed_mark != seed_mark_last;

  always_comb begin
    sift_next = shadow.sift;
    sift_next.seed_mark = cfg.sift.seed_mark ^ seed_pending;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seed_mark_last <= 1'b0;
      seed_written   <= 1'b0;
    end else begin
      seed_mark_last <= shadow.sift.seed_mark;
      seed_written   <= seed_pending && !(fire || commit_idle);
    end
  end

  // Marks: a commit that takes a write, and the first frame start after a
  // restart of the epochs
  logic config_written;
  logic config_pending;
  logic restart_seen;

  assign config_pending = config_written || config_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      config_written <= 1'b0;
      restart_seen   <= 1'b0;
    end else begin
      config_written <= config_pending && !(fire || commit_idle);
      restart_seen   <= rebase || restart_seen && !fire;
    end
  end

  // Slots in frame, never below the previous record's
  logic [SLOT_W-1:0] slot_current;
  logic [SLOT_W-1:0] slot_second;
  logic [SLOT_W-1:0] held_current;
  logic [SLOT_W-1:0] held_second;
  pos_t raw_current;
  pos_t raw_second;

  assign raw_current = current.pos - frame_pos;
  assign raw_second = second.pos - frame_pos;
  assign held_current = held_slot(raw_current, len);
  assign held_second = held_slot(raw_second, len);
  assign slot_current = held_current >= last_slot ? held_current : last_slot;
  assign slot_second = held_second >= held_current && held_second >= last_slot ?
      held_second : slot_current;

  // Offset in effect after a frame start or a restart of the epochs
  assign offset_in_effect = armed ? armed_offset : offset;

  // Frame state update
  pos_t rebase_pos;
  pos_t target_pos;
  logic [SLOT_W-1:0] offset_next;

  assign rebase_pos = offset_pos(offset_in_effect);
  assign target_pos = calc_base + POS_W'(target);

  // While RUN = 0 an offset takes effect at once, armed or just found
  assign apply_now  = calc_now || armed && commit_idle;
  assign apply_pos  = calc_now ? target_pos : realign_pos;

  always_comb begin
    if (fire || rebase) begin
      offset_next = offset_in_effect;
    end else if (calc_now) begin
      offset_next = calc_offset;
    end else if (apply_now) begin
      offset_next = armed_offset;
    end else begin
      offset_next = offset;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg <= '{
          len_pilots_m1: LEN_PILOTS_M1_RESET,
          marker_len: MARKER_LEN_RESET,
          gate_start: '0,
          gate_end: '0,
          ap_window: '0,
          sift: SIFT_CFG_RESET,
          decoy: DECOY_CFG_RESET
      };
      len <= LEN_RESET;
      next_pos <= '0;
      frame_pos <= '0 - POS_W'(LEN_RESET);
      stream_pos <= '1;
      last_slot <= '0;
      armed <= 1'b0;
      offset <= '0;
      frame <= '0;
      half <= 1'b0;
    end else begin
      if (fire || commit_idle) begin
        cfg <= shadow;
        cfg.sift <= sift_next;
      end
      len <= len_next;

      // An offset must stay below LEN; a shorter frame drops it to 0
      offset <= POS_W'(offset_next) < POS_W'(len_next) ? offset_next : '0;

      if (fire) begin
        next_pos <= boundary + POS_W'(new_len);
        frame_pos <= boundary;
        frame <= frame + 1'b1;
        armed <= 1'b0;
        last_slot <= '0;
      end else if (rebase) begin
        next_pos <= rebase_pos;
        frame_pos <= rebase_pos - POS_W'(len_next);
        armed <= 1'b0;
        stream_pos <= '1;
      end else if (apply_now) begin
        next_pos <= apply_pos;
        frame_pos <= apply_pos - POS_W'(len_next);
        armed <= 1'b0;
        last_slot <= '0;
      end else if (calc_arm) begin
        armed <= 1'b1;
      end else if (commit_idle) begin
        frame_pos <= next_pos - POS_W'(new_len);
      end

      if (emit_current) begin
        half <= !pop;
        last_slot <= emit_second ? slot_second : slot_current;
      end

      if (emit_current && !rebase) begin
        if (emit_second && second_ahead) begin
          stream_pos <= second.pos;
        end else if (current_ahead) begin
          stream_pos <= current.pos;
        end
      end else if (mark_seen && mark_ahead) begin
        stream_pos <= in_w_pos - 1'b1;
      end

      // Nothing goes out while RUN = 0, and the numbering may change at
      // once, so the slot floor starts afresh when RUN returns
      if (commit_idle) begin
        last_slot <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (calc_arm) begin
      realign_pos  <= target_pos;
      realign_base <= calc_base + POS_W'(target_back);
      armed_offset <= calc_offset;
    end
  end

  // Offset requests; the interface of the registers wins a tie
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request <= 1'b0;
    end else if (arm_ctl || arm_sync) begin
      request <= 1'b1;
    end else if (calc_start) begin
      request <= 1'b0;
    end else if (calc_abort) begin
      request <= 1'b1;
    end
    if (arm_ctl) begin
      request_offset <= offset_ctl;
    end else if (arm_sync) begin
      request_offset <= offset_sync;
    end else if (calc_abort) begin
      request_offset <= calc_offset;
    end
  end

  // Boundary of an armed offset: the first point after the stream's position
  // where the new numbering starts a frame. It is sought from a point of the
  // numbering in effect at most a frame behind that position: the frame
  // start, or while an offset is armed, one frame before its boundary.
  assign calc_start = calc == CALC_IDLE && request && POS_W'(request_offset) < POS_W'(len);
  assign calc_abort = calc == CALC_DELTA && POS_W'(calc_offset) >= POS_W'(len);
  assign calc_arm   = calc == CALC_APPLY && run;
  assign calc_now   = calc == CALC_APPLY && !run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      calc <= CALC_IDLE;
    end else begin
      case (calc)
        CALC_IDLE: if (calc_start) calc <= CALC_DELTA;
        CALC_DELTA: calc <= calc_abort ? CALC_IDLE : CALC_TARGET;
        CALC_TARGET: calc <= CALC_APPLY;
        default: calc <= CALC_IDLE;
      endcase
    end
  end

  pos_t reference_pos;
  logic [SLOT_W-1:0] reference_offset;
  logic signed [LEN_W:0] offset_from;
  logic signed [LEN_W:0] offset_to;
  logic signed [LEN_W:0] delta_signed;
  pos_t stream_distance;
  pos_t frame_distance;
  logic stream_behind;
  logic signed [POS_W:0] delta_wide;

  assign reference_pos = armed ? realign_base : frame_pos;
  assign reference_offset = armed ? armed_offset : offset;
  assign offset_from = $signed({1'b0, LEN_W'(reference_offset)});
  assign offset_to = $signed({1'b0, LEN_W'(calc_offset)});
  assign delta_signed = offset_to - offset_from;
  assign stream_distance = stream_pos - reference_pos;
  assign frame_distance = frame_pos - reference_pos;
  assign stream_behind = $signed(stream_distance) < $signed(frame_distance);
  assign delta_wide = $signed({1'b0, POS_W'(delta)});

  always_ff @(posedge clk) begin
    if (calc_start) begin
      calc_offset <= request_offset;
    end
    if (calc == CALC_DELTA) begin
      delta <= delta_signed < 0 ? LEN_W'(delta_signed) + len : LEN_W'(delta_signed);
      calc_base <= reference_pos;
      calc_distance <= stream_behind ? frame_distance : stream_distance;
    end
    if (calc == CALC_TARGET) begin
      if (delta_wide > $signed({calc_distance[POS_W-1], calc_distance})) begin
        target <= TARGET_W'(delta);
        target_back <= $signed(TARGET_W'(delta)) - $signed(TARGET_W'(len));
      end else begin
        target <= TARGET_W'(delta) + TARGET_W'(len);
        target_back <= $signed(TARGET_W'(delta));
      end
    end
  end

  // Mapped slot reference, a point with m = 0, and the modulus of m. Only a
  // frame start moves them, a cycle later from the frame state and after the
  // records placed before it, so the records up to the boundary of a LEN
  // taken while RUN = 0 keep the old numbering. Until the first frame start
  // after a reset or a restart of the epochs the origin is 0 and the modulus
  // follows the LEN in effect. In between, the point steps a frame at a time
  // to stay within two frames behind the stream.
  logic map_fresh;
  logic map_restart;
  logic map_refresh;
  logic map_behind;
  pos_t map_distance;

  assign map_distance = stream_pos - map_zero;
  assign map_behind = !map_distance[POS_W-1] && map_distance >= POS_W'({map_len, 1'b0});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_zero <= '0 - POS_W'(LEN_RESET);
      map_len <= LEN_RESET;
      map_fresh <= 1'b1;
      map_restart <= 1'b0;
      map_refresh <= 1'b0;
    end else begin
      map_fresh <= rebase || map_fresh && !fire;
      map_restart <= rebase || map_fresh && commit_idle;
      map_refresh <= fire;
      if (map_refresh) begin
        map_zero <= next_pos - POS_W'(offset) - POS_W'(len);
        map_len  <= len;
      end else if (map_restart) begin
        map_zero <= '0 - POS_W'(len);
        map_len  <= len;
      end else if (map_behind) begin
        map_zero <= map_zero + POS_W'(map_len);
      end
    end
  end

  // Placed cycle. A frame start carries the sifting and decoy settings of
  // the frame it opens, so that the units after the slot map see the new
  // frame's mode with it. The decoy settings also change with a lone
  // reconfig mark while RUN = 0.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.frame_start  <= 1'b0;
      out.restart      <= 1'b0;
      out.reconfig     <= 1'b0;
      out.rec[0].valid <= 1'b0;
      out.rec[1].valid <= 1'b0;
      out.cfg.sift     <= SIFT_CFG_RESET;
      out.cfg.decoy    <= DECOY_CFG_RESET;
    end else begin
      out.frame_start  <= fire;
      out.restart      <= fire && restart_seen;
      out.reconfig     <= (fire || commit_idle) && config_pending;
      out.rec[0].valid <= emit_current;
      out.rec[1].valid <= emit_second;
      out.cfg.sift     <= fire ? sift_next : cfg.sift;
      out.cfg.decoy    <= fire || commit_idle ? shadow.decoy : cfg.decoy;
    end
    out.realign <= armed;
    out.info <= fire_by_watermark ? in_entry.info : head.info;
    out.frame <= fire ? frame + 1'b1 : frame;
    out.cfg.len_pilots_m1 <= cfg.len_pilots_m1;
    out.cfg.marker_len <= cfg.marker_len;
    out.cfg.gate_start <= cfg.gate_start;
    out.cfg.gate_end <= cfg.gate_end;
    out.cfg.ap_window <= cfg.ap_window;

    out.rec[0].phase <= current.phase;
    out.rec[0].covered <= current.covered;
    out.rec[0].unlocked <= current.unlocked;
    out.rec[0].tag <= current.tag;
    out.rec[0].slot <= slot_current;
    out.rec[0].pos <= current.pos;

    out.rec[1].phase <= second.phase;
    out.rec[1].covered <= second.covered;
    out.rec[1].unlocked <= second.unlocked;
    out.rec[1].tag <= second.tag;
    out.rec[1].slot <= slot_second;
    out.rec[1].pos <= second.pos;
  end

  // Status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      applied <= 1'b0;
    end else begin
      applied <= (fire || rebase) && armed || apply_now;
    end
  end

  assign frame_number   = frame;
  assign offset_active  = offset;
  assign offset_pending = request || calc != CALC_IDLE || armed;

endmodule
