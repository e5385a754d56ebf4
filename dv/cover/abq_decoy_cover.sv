// Cover points of the decoy counters: what closes a frame and why it is not
// whole, how the judge decides, how a window closes and becomes a result,
// and the table port
module abq_decoy_cover
  import abq_pkg::*;
  import abq_decoy_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Record side
    input logic push,
    input entry_kind_e entry_kind,
    input logic entry_whole,
    input logic frame_enable,
    input logic frame_broken,
    input logic at_limit,
    input logic start_realign,
    input logic start_unlocked,
    input logic restart,
    input logic reconfig,

    // Judge
    input logic done_valid,
    input entry_kind_e done_kind,
    input logic done_whole,
    input logic done_qualify,
    input logic done_reconfig,
    input logic track_full,
    input logic verdict_here,
    input logic add_now,
    input logic close_now,

    // Window and result
    input logic stage_valid,
    input logic reached,
    input logic taken,
    input logic lost,
    input logic release_result,
    input logic result_held,

    // Table
    input logic table_serve,
    input logic table_write,
    input logic [LANES-1:0] lookup
);

  // Why a frame is not whole, at its closing mark
  covergroup frame_cg with function sample (
      entry_kind_e kind,
      logic whole,
      logic enable,
      logic broken,
      logic limit,
      logic realign,
      logic unlocked,
      logic epoch_restart,
      logic change
  );
    cp_kind: coverpoint kind {
      bins none = {ENTRY_NONE}; bins frame = {ENTRY_FRAME}; bins run_end = {ENTRY_END};
    }
    cp_whole: coverpoint whole {bins whole = {1'b1}; bins not_whole = {1'b0};}
    cp_disabled: coverpoint enable {bins disabled = {1'b0};}
    cp_broken: coverpoint broken {bins unlocked_inside = {1'b1};}
    cp_limit: coverpoint limit {bins at_limit = {1'b1};}
    cp_realign: coverpoint realign {bins realign = {1'b1};}
    cp_unlocked: coverpoint unlocked {bins unlocked_start = {1'b1};}
    cp_restart: coverpoint epoch_restart {bins restart = {1'b1};}
    cp_change: coverpoint change {bins reconfig = {1'b1};}
  endgroup

  // The judge's decisions
  covergroup judge_cg with function sample (
      logic qualify, logic whole, logic full, logic verdict, logic add, logic close, logic change
  );
    cp_qualify: coverpoint qualify {bins alone = {1'b0}; bins tracked = {1'b1};}
    cp_full: coverpoint full {bins full = {1'b1};}
    cp_verdict: coverpoint verdict {bins verdict = {1'b1};}
    cp_outcome: coverpoint {
      add, close
    } {
      bins kept = {2'b00};
      bins discarded = {2'b01};
      bins added = {2'b10};
      bins added_closed = {2'b11};
    }
    cp_change: coverpoint change {bins reconfig = {1'b1};}
    // A whole frame with QUALIFY clear is always added, since every QUALIFY
    // change reaches the unit with a change mark that ends the stretch
    // before it; the judge's proof takes the discard with free inputs
    cp_tracked_outcome: coverpoint {
      qualify, add, close
    } {
      bins alone_added = {3'b010};
      bins alone_added_closed = {3'b011};
      bins tracked_kept = {3'b100};
      bins tracked_discarded = {3'b101};
      bins tracked_added = {3'b110};
      bins tracked_added_closed = {3'b111};
    }
  endgroup

  // A closing window and the held result
  covergroup result_cg with function sample (
      logic full_window, logic window_taken, logic window_lost, logic release_now, logic held
  );
    cp_reached: coverpoint full_window {bins reached = {1'b1}; bins closed_early = {1'b0};}
    cp_fate: coverpoint {window_taken, window_lost} {bins taken = {2'b10}; bins lost = {2'b01};}
    cp_release: coverpoint {
      release_now, held
    } {
      bins released_in_closing = {2'b11}; bins released_empty = {2'b10};
    }
  endgroup

  // Table accesses, and lookups on both lanes
  covergroup table_cg with function sample (logic access, logic written, logic [LANES-1:0] lanes);
    cp_access: coverpoint {access, written} {bins read = {2'b10}; bins write = {2'b11};}
    cp_lookup: coverpoint lanes {bins one = {2'b01}; bins two = {2'b11};}
  endgroup

  frame_cg  frames = new();
  judge_cg  decisions = new();
  result_cg results = new();
  table_cg  accesses = new();

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (push) begin
        frames.sample(entry_kind, entry_whole, frame_enable, frame_broken, at_limit, start_realign,
                      start_unlocked, restart, reconfig);
      end
      if (done_valid && done_kind == ENTRY_FRAME && done_whole) begin
        decisions.sample(done_qualify, done_whole, track_full, verdict_here, add_now, close_now,
                         done_reconfig);
      end
      if (stage_valid && (taken || lost))
        results.sample(reached, taken, lost, release_result, result_held);
      if (release_result && !taken && !lost) results.sample(1'b0, 1'b0, 1'b0, 1'b1, result_held);
      if (table_serve || lookup != '0) accesses.sample(table_serve, table_write, lookup);
    end
  end

endmodule

bind abq_decoy abq_decoy_cover u_decoy_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .push          (push),
    .entry_kind    (entry_kind),
    .entry_whole   (entry_whole),
    .frame_enable  (u_frame.frame_cfg.enable),
    .frame_broken  (u_frame.broken),
    .at_limit      (u_frame.at_limit),
    .start_realign (u_frame.start_realign),
    .start_unlocked(u_frame.start_unlocked),
    .restart       (out.restart),
    .reconfig      (out.reconfig),
    .done_valid    (done_valid),
    .done_kind     (done_kind),
    .done_whole    (done_whole),
    .done_qualify  (done_qualify),
    .done_reconfig (done_reconfig),
    .track_full    (u_judge.track_full),
    .verdict_here  (u_judge.verdict_here),
    .add_now       (u_judge.add_now),
    .close_now     (u_judge.close_now),
    .stage_valid   (u_judge.stage_valid),
    .reached       (u_judge.reached),
    .taken         (u_judge.taken),
    .lost          (u_judge.lost),
    .release_result(ctl.release_result),
    .result_held   (ctl.result_held),
    .table_serve   (u_table.serve),
    .table_write   (ctl.table_write),
    .lookup        (lookup)
);
