// Cover points of the sifting unit: words into and out of the queue, its
// fill, the tokens of a cycle, the ways a word closes and the decoy tap
module abq_sift_cover
  import abq_pkg::*;
  import abq_sift_pkg::*;
#(
    parameter int unsigned FILL_W = $clog2(QUEUE_DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic bypass,
    input logic enable,
    input grouped_t grouped,
    input logic [QUEUE_PORTS-1:0] push_valid,
    input logic [FILL_W-1:0] fill,
    input logic [LANES-1:0] out_valid,
    input logic out_frame_start,
    input tap_group_t [LANES-1:0] tap_groups,
    input logic tap_frame_start,
    input logic tap_run_end,
    input logic passed
);

  // Words pushed, the fill before them and the words sent
  covergroup queue_cg with function sample (int pushed, int level, int sent, logic frame_start);
    cp_pushed: coverpoint pushed {
      bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};
    }
    cp_fill: coverpoint level {
      bins empty = {0}; bins one = {1}; bins two = {2}; bins more = {[3 : 4]};
    }
    cp_sent: coverpoint sent {bins one = {1}; bins two = {2};}
    cp_frame: coverpoint frame_start {bins frame_start = {1'b1};}
  endgroup

  // Tokens of a cycle at the packer. A cycle never holds two squashed
  // events, because a group that lane 0 opens has one member when lane 1
  // closes it, so the rarer one, on lane 1, is what we cover.
  covergroup tokens_cg with function sample (
      token_kind_e first, token_kind_e second, logic frame_start, logic flush, logic squashed_second
  );
    cp_first: coverpoint first {bins event_token = {TOKEN_EVENT}; bins raw = {TOKEN_RAW};}
    cp_second: coverpoint second {bins event_token = {TOKEN_EVENT}; bins raw = {TOKEN_RAW};}
    cp_pair: cross cp_first, cp_second;
    cp_frame_start: coverpoint frame_start {bins yes = {1'b1};}
    cp_flush: coverpoint flush {bins yes = {1'b1};}
    cp_squashed_second: coverpoint squashed_second {bins yes = {1'b1};}
  endgroup

  // Pass-through against the pipeline in frames that are not sifted
  covergroup path_cg with function sample (logic straight);
    cp_path: coverpoint straight {bins held_back = {1'b0}; bins straight = {1'b1};}
  endgroup

  // Decoy tap: each outcome on either lane, two groups in a cycle, groups
  // closed by a frame start and by the end of a run, and frame starts and
  // ends of run that passed straight through
  covergroup tap_cg with function sample (
      int first, int second, logic frame_start, logic run_end, logic passed_straight
  );
    cp_first: coverpoint first {
      bins event_group = {TAP_CODE_EVENT};
      bins squashed = {TAP_CODE_SQUASHED};
      bins dropped = {TAP_CODE_DROPPED};
    }
    // The second of two groups closed in one cycle was opened by the first
    // lane's record in that cycle, so it is always a single click
    cp_second: coverpoint second {bins event_group = {TAP_CODE_EVENT};}
    cp_close: coverpoint {
      frame_start, run_end
    } iff (first >= 0) {
      bins by_frame_start = {2'b10}; bins by_run_end = {2'b01};
    }
    cp_passed: coverpoint {
      frame_start, run_end
    } iff (passed_straight) {
      bins frame_start = {2'b10}; bins run_end = {2'b01};
    }
  endgroup

  queue_cg  queue = new();
  tap_cg    tap = new();

  // A passed frame start or end of run reaches the tap a cycle after it
  // reaches the packer
  logic passed_last;

  always_ff @(posedge clk) begin
    passed_last <= rst_n && passed;
  end
  tokens_cg tokens = new();
  path_cg   path = new();

  always_ff @(posedge clk) begin
    if (rst_n) begin
      int pushed;
      int sent;
      pushed = 0;
      for (int port = 0; port < QUEUE_PORTS; port++) pushed += int'(push_valid[port]);
      sent = bypass ? 0 : int'(out_valid[0]) + int'(out_valid[1]);
      if (pushed != 0 || sent != 0)
        queue.sample(pushed, int'(fill), sent, out_frame_start && !bypass);
      if (grouped.tokens[0].kind != TOKEN_NONE || grouped.tokens[1].kind != TOKEN_NONE
          || grouped.frame_start || grouped.flush) begin
        tokens.sample(grouped.tokens[0].kind, grouped.tokens[1].kind, grouped.frame_start,
                      grouped.flush,
                      grouped.tokens[1].kind == TOKEN_EVENT && grouped.tokens[1].event_data.multi);
      end
      if (!enable && |out_valid) path.sample(bypass);
      if (tap_groups[0].valid || tap_frame_start || tap_run_end) begin
        tap.sample(tap_groups[0].valid ? int'(tap_groups[0].kind) : -1,
                   tap_groups[1].valid ? int'(tap_groups[1].kind) : -1, tap_frame_start,
                   tap_run_end, passed_last);
      end
    end
  end

endmodule

bind abq_sift abq_sift_cover u_sift_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .bypass         (bypass),
    .enable         (in.sift_cfg.enable),
    .grouped        (grouped),
    .push_valid     (push_valid),
    .fill           (fill),
    .out_valid      (out.valid),
    .out_frame_start(out.frame_start),
    .tap_groups     (tap_groups),
    .tap_frame_start(tap.frame_start),
    .tap_run_end    (tap.run_end),
    .passed         (passed_frame_start[1] || passed_run_end[1])
);
