// Directed testbench of the slot map's checker alone: record streams that
// the specification allows, driven straight onto its ports
module tb_abq_slot_map_chk;
  import abq_pkg::*;

  localparam int unsigned OLD_LEN = 2048;
  localparam int unsigned NEW_LEN = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // Ports of the checker
  logic run;
  logic [LANES-1:0] rec_valid;
  record_t [LANES-1:0] rec_word;
  logic [LANES-1:0][SLOT_W-1:0] rec_mapped_slot;
  logic rec_frame_start;
  logic rec_run;
  abq_slot_pkg::len_t placed_len;
  logic [FRAME_W-1:0] frame_number;

  abq_slot_map_chk u_chk (
      .clk            (clk),
      .rst_n          (rst_n),
      .ready          (1'b1),
      .run            (run),
      .rec_valid      (rec_valid),
      .rec_word       (rec_word),
      .rec_mapped_slot(rec_mapped_slot),
      .rec_frame_start(rec_frame_start),
      .rec_covered    ('1),
      .rec_sift_cfg   (SIFT_CFG_RESET),
      .rec_run        (rec_run),
      .rec_restart    (1'b0),
      .rec_reconfig   (1'b0),
      .rec_decoy_cfg  (DECOY_CFG_RESET),
      .ctl_decoy      (DECOY_CFG_RESET),
      .ctl_decoy_write(1'b0),
      .placed_len     (placed_len),
      .frame_number   (frame_number),
      .queue_overflow (1'b0),
      .select_valid   ('0),
      .select_time    ('0),
      .new_valid      (1'b0),
      .old_valid      (1'b0),
      .new_epoch      ('0),
      .old_epoch      ('0),
      .epoch_publish  (1'b0),
      .epoch_restart  (1'b0),
      .publish_epoch  ('0)
  );

  // Stimulus, changed on the falling edge
  localparam record_flags_t FLAGS = '{
      in_gate: 1'b1,
      in_marker: 1'b0,
      afterpulse: 1'b0,
      unlocked: 1'b0
  };

  task automatic quiet(input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      rec_valid = '0;
      rec_frame_start = 1'b0;
    end
  endtask

  task automatic detection(input int unsigned slot, input int unsigned mapped);
    @(negedge clk);
    rec_valid = 2'b01;
    rec_frame_start = 1'b0;
    rec_word[0] = pack_detection(input_id_t'(3), FLAGS, PHASE_W'(100), SLOT_W'(slot), frame_number);
    rec_mapped_slot[0] = SLOT_W'(mapped);
  endtask

  // The frame stage moves the frame number one cycle before its frame start
  // reaches the records, with the frame's last detection going out
  task automatic boundary(input int unsigned last_slot, input int unsigned last_mapped);
    detection(last_slot, last_mapped);
    frame_number = frame_number + 1'b1;
    @(negedge clk);
    rec_valid = run ? 2'b11 : 2'b00;
    rec_frame_start = run;
    rec_word[0] = pack_frame_first(1'b0, 1'b0, frame_number);
    rec_word[1] = pack_frame_second(SERVO_OPEN_LOOP, '0, '0);
    rec_mapped_slot = '0;
  endtask

  task automatic set_run(input logic value);
    @(negedge clk);
    rec_valid = '0;
    rec_frame_start = 1'b0;
    run = value;
    rec_run = value;
  endtask

  // A frame of length slots from its frame start, offset 0, with a
  // detection every step slots from first on
  task automatic frame(input int unsigned length, input int unsigned first,
                       input int unsigned step);
    for (int unsigned slot = first; slot < length - 1; slot += step) detection(slot, slot);
    boundary(length - 1, length - 1);
  endtask

  // A LEN taken while RUN = 0, stop slots into a frame of the old LEN. The
  // numbering keeps its next boundary, and RUN rises 60 slots later: a
  // detection n slots before that boundary gets s = LEN - n, or 0 when n is
  // larger than LEN. With offset 0 its mapped slot is that of the old
  // numbering, old_len - n.
  task automatic len_at_run_low(input int unsigned old_len, input int unsigned new_len,
                                input int unsigned stop);
    frame(old_len, 0, 37);
    for (int unsigned slot = 0; slot < stop; slot += 37) detection(slot, slot);
    set_run(1'b0);
    quiet(30);
    placed_len = abq_slot_pkg::len_t'(new_len);
    quiet(30);
    set_run(1'b1);
    for (int unsigned slot = stop + 60; slot < old_len - 1; slot += 13) begin
      int unsigned distance;
      distance = old_len - slot;
      detection(distance > new_len ? 0 : new_len - distance, old_len - distance);
    end
    boundary(new_len - 1, old_len - 1);
    for (int unsigned count = 0; count < 4; count++) frame(new_len, 5, 11);
  endtask

  initial begin
    run = 1'b0;
    rec_run = 1'b0;
    rec_valid = '0;
    rec_word = '0;
    rec_mapped_slot = '0;
    rec_frame_start = 1'b0;
    placed_len = abq_slot_pkg::len_t'(OLD_LEN);
    frame_number = '0;
    quiet(4);
    rst_n = 1'b1;
    quiet(4);
    set_run(1'b1);
    frame(OLD_LEN, 3, 29);

    // Shorter, then longer, both mapped under the old LEN
    len_at_run_low(OLD_LEN, NEW_LEN, 350);
    len_at_run_low(NEW_LEN, OLD_LEN, 100);
    quiet(8);
    $display("TEST PASSED");
    $finish;
  end

endmodule
