// Bound checker of the configuration unit.
`include "kd_defs.vh"

module kd_cfg_chk #(
    parameter COUNT_W = 10
) (
    input wire clk,
    input wire rst_n,

    input wire ctrl_enable,

    // COMMIT
    input wire                   commit_hold,
    input wire                   swap_defer,
    input wire                   rederive_busy,
    input wire                   commit_swap,
    input wire                   commit_release,
    input wire                   old_inflight,
    input wire [`KD_EPOCH_W-1:0] epoch,
    input wire                   cfg_busy,
    input wire                   cfg_done,
    input wire                   cfg_fail,

    // IN-FLIGHT COUNTS
    input wire                   rq_start_valid,
    input wire [`KD_EPOCH_W-1:0] rq_start_epoch,
    input wire                   rq_end_valid,
    input wire [`KD_EPOCH_W-1:0] rq_end_epoch,
    input wire                   sync_end_valid,
    input wire [`KD_EPOCH_W-1:0] sync_end_epoch,
    input wire [    COUNT_W-1:0] current_count,
    input wire [    COUNT_W-1:0] previous_count,

    // HANDSHAKES
    input wire                  aux_valid,
    input wire                  aux_ready,
    input wire [ `KD_TGT_W-1:0] aux_tgt,
    input wire                  aux_active,
    input wire [`KD_LINK_W-1:0] aux_index,
    input wire                  st_wr_valid,
    input wire                  drain_valid,
    input wire                  drain_ready,
    input wire [`KD_LINK_W-1:0] drain_link,
    input wire                  evt_valid,
    input wire                  evt_ready,
    input wire [          31:0] evt_data,
    input wire [  `KD_CE_W-1:0] cfg_cause
);

  // verilog_format: off
  wire [`KD_EPOCH_W-1:0] previous_epoch = epoch - 1'b1;

  reg rst_past_reg;
  always @(posedge clk) rst_past_reg <= rst_n;

  // SWAP CONDITIONS
  a_swap_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_swap |-> commit_hold && !old_inflight);

  a_swap_not_deferred :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_swap && rst_past_reg |-> !$past(swap_defer));

  a_swap_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) commit_swap |=> !commit_swap);

  a_epoch_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_swap |=> epoch == $past(epoch) + 1'b1);

  a_epoch_still :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_swap |=> $stable(epoch));

  // The held request is released once after every swap, and only when the
  // intake has sent the commit's table requests.
  reg swapped_reg;

  always @(posedge clk) begin
    if (!rst_n || commit_release) swapped_reg <= 1'b0;
    else if (commit_swap) swapped_reg <= 1'b1;
  end

  a_release_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n) commit_release |-> swapped_reg);

  a_release_after_rederive :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_release && rst_past_reg |-> $past(!rederive_busy) && !$past(commit_swap));

  a_swap_once :
  assert property (@(posedge clk) disable iff (!rst_n) commit_swap |-> !swapped_reg);

  a_done_or_fail :
  assert property (@(posedge clk) disable iff (!rst_n) !(cfg_done && cfg_fail));

  a_busy_on_swap :
  assert property (@(posedge clk) disable iff (!rst_n) commit_swap |-> cfg_busy);

  // IN-FLIGHT COUNTS
  a_start_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_start_valid |-> rq_start_epoch == epoch || rq_start_epoch == previous_epoch);

  a_end_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_end_valid |-> rq_end_epoch == epoch || rq_end_epoch == previous_epoch);

  a_sync_end_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_end_valid |-> sync_end_epoch == epoch || sync_end_epoch == previous_epoch);

  // Starts and ends balance per epoch: a grant placed and a table request
  // ended in one clock are both counted, and no count goes below zero.
  wire [1:0] ends_current = 2'(rq_end_valid && rq_end_epoch == epoch) +
      2'(sync_end_valid && sync_end_epoch == epoch);
  wire [1:0] ends_previous = 2'(rq_end_valid && rq_end_epoch == previous_epoch) +
      2'(sync_end_valid && sync_end_epoch == previous_epoch);
  wire [1:0] starts_current = 2'(rq_start_valid && rq_start_epoch == epoch);
  wire [1:0] starts_previous = 2'(rq_start_valid && rq_start_epoch == previous_epoch);

  a_current_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      COUNT_W'(ends_current) <= current_count + COUNT_W'(starts_current));

  a_previous_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      COUNT_W'(ends_previous) <= previous_count + COUNT_W'(starts_previous));

  a_current_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !commit_swap |=> current_count == $past(
      current_count + COUNT_W'(starts_current) - COUNT_W'(ends_current)
  ));

  a_swap_no_old_traffic :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_swap |-> !(rq_start_valid && rq_start_epoch == previous_epoch) &&
      !(rq_end_valid && rq_end_epoch == previous_epoch) &&
      !(sync_end_valid && sync_end_epoch == previous_epoch));

  c_two_ends :
  cover property (@(posedge clk) disable iff (!rst_n)
      rq_end_valid && sync_end_valid && rq_end_epoch == sync_end_epoch);

  a_old_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) old_inflight == (previous_count != '0));

  // HANDSHAKES
  a_aux_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      aux_valid && !aux_ready |=>
      aux_valid && $stable(aux_tgt) && $stable(aux_active) && $stable(aux_index));

  // The request drops in a swap clock and when its link no longer drains, and keeps its link
  // while it waits.
  a_drain_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid && !drain_ready |=> $stable(drain_link));

  // A drained link is freed only while CTRL.ENABLE is 1, when its DEREGISTER request can go.
  a_drain_free_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) st_wr_valid |-> ctrl_enable);
  c_drain_waits_enable :
  cover property (@(posedge clk) disable iff (!rst_n) drain_valid && !ctrl_enable);

  a_evt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && !evt_ready |=> evt_valid && $stable(evt_data));

  a_no_drain_in_swap :
  assert property (@(posedge clk) disable iff (!rst_n) !(st_wr_valid && commit_swap));
  // verilog_format: on

  // COVER COMMIT ERRORS
  // Causes MAP_LEAD and FRAME_LEN belong to the framed build.
  c_fail_base_sum :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_fail && cfg_cause == `KD_CE_BASE_SUM);
  c_fail_fa_peak :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_fail && cfg_cause == `KD_CE_FA_PEAK);
  c_fail_gmax :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_fail && cfg_cause == `KD_CE_GMAX);
  c_fail_weight :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_fail && cfg_cause == `KD_CE_WEIGHT);
  c_fail_margin :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_fail && cfg_cause == `KD_CE_MARGIN);
  c_fail_lookahead :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_fail && cfg_cause == `KD_CE_LOOKAHEAD);
  c_fail_limited_sum :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_fail && cfg_cause == `KD_CE_LIMITED_SUM);
  c_fail_rebind :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_fail && cfg_cause == `KD_CE_REBIND);
  c_fail_rtt_range :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_fail && cfg_cause == `KD_CE_RTT_RANGE);
  c_fail_mode :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_fail && cfg_cause == `KD_CE_MODE);
  c_fail_draining :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_fail && cfg_cause == `KD_CE_DRAINING);

endmodule

bind kd_cfg kd_cfg_chk #(
    .COUNT_W(COUNT_W)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctrl_enable   (ctrl_enable),
    .commit_hold   (commit_hold),
    .swap_defer    (swap_defer),
    .rederive_busy (rederive_busy),
    .commit_swap   (commit_swap),
    .commit_release(commit_release),
    .old_inflight  (old_inflight),
    .epoch         (epoch),
    .cfg_busy      (cfg_busy),
    .cfg_done      (cfg_done),
    .cfg_fail      (cfg_fail),
    .rq_start_valid(rq_start_valid),
    .rq_start_epoch(rq_start_epoch),
    .rq_end_valid  (rq_end_valid),
    .rq_end_epoch  (rq_end_epoch),
    .sync_end_valid(sync_end_valid),
    .sync_end_epoch(sync_end_epoch),
    .current_count (current_count_reg),
    .previous_count(previous_count_reg),
    .aux_valid     (aux_valid),
    .aux_ready     (aux_ready),
    .aux_tgt       (aux_tgt),
    .aux_active    (aux_active),
    .aux_index     (aux_index),
    .st_wr_valid   (st_wr_valid),
    .drain_valid   (drain_valid),
    .drain_ready   (drain_ready),
    .drain_link    (drain_link),
    .evt_valid     (evt_valid),
    .evt_ready     (evt_ready),
    .evt_data      (evt_data),
    .cfg_cause     (cfg_cause)
);
