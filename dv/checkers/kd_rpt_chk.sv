`include "kd_defs.vh"

module kd_rpt_chk #(
    parameter NLINK = `KD_NLINK,
    parameter NSLOT = 11,
    parameter DQ_DEPTH = 4,
    parameter RQ_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                 s_rpt_tvalid,
    input wire                 s_rpt_tready,
    input wire [`KD_REC_W-1:0] s_rpt_tdata,
    input wire                 m_drec_valid,
    input wire                 m_drec_ready,
    input wire [`KD_REC_W-1:0] m_drec_data,
    input wire                 m_req_valid,
    input wire                 m_req_ready,
    input wire [ `KD_RQ_W-1:0] m_req_data,
    input wire                 evt_valid,
    input wire                 evt_ready,
    input wire [         31:0] evt_data,

    input wire front_read,
    input wire back_read,
    input wire rd_ld_valid,
    input wire wr_ld_valid,

    // DYNAMIC WORD WRITES
    input wire [`KD_LINK_W-1:0] wr_ld_link,
    input wire [  `KD_LD_W-1:0] wr_ld_data,
    input wire                  ld_aux_wait,
    input wire                  ld_aux_valid,
    input wire [`KD_LINK_W-1:0] ld_aux_link,
    input wire [  `KD_LD_W-1:0] ld_aux_data,
    input wire                  rq_report,
    input wire [`KD_LINK_W-1:0] rq_link,
    input wire [ `KD_RTT_W-1:0] rq_rtt,

    input wire [           NSLOT-1:0] slot_valid,
    input wire [           NSLOT-1:0] slot_table,
    input wire [NSLOT*`KD_LINK_W-1:0] slot_link,

    // QUEUES
    input wire                            dq_push,
    input wire                            dq_pop,
    input wire [$clog2(DQ_DEPTH + 1)-1:0] dq_count,
    input wire                            rq_push,
    input wire                            rq_pop,
    input wire [$clog2(RQ_DEPTH + 1)-1:0] rq_count,
    input wire [                     3:0] rq_stages,

    // COMMIT POINT
    input wire                   rechecked,
    input wire                   held,
    input wire                   idle_hold,
    input wire                   issue,
    input wire [`KD_CYCLE_W-1:0] cycle,
    input wire [       NLINK-1:0] served,
    input wire                   commit_release,

    // LEVEL TABLE
    input wire                  table_push,
    input wire                  granted,
    input wire [`KD_LINK_W-1:0] grant_link,
    input wire                  tk_accept_valid,
    input wire                  credit_spare,
    input wire [     NLINK-1:0] live,
    input wire [     NLINK-1:0] active_vec,
    input wire [     NLINK-1:0] busy_vec,

    // RE-POLLS
    input wire                          cancel_valid,
    input wire [        `KD_LINK_W-1:0] cancel_link,
    input wire [      `KD_SERIAL_W-1:0] cancel_serial,
    input wire                          retire_valid,
    input wire [        `KD_LINK_W-1:0] retire_link,
    input wire [      `KD_SERIAL_W-1:0] retire_serial,
    input wire                          take,
    input wire [        `KD_LINK_W-1:0] take_link,
    input wire [             NLINK-1:0] window_pend,
    input wire [             NLINK-1:0] window_cancel,
    input wire [NLINK*`KD_SERIAL_W-1:0] window_serial,
    input wire [             NLINK-1:0] start_pend,
    input wire [             NLINK-1:0] await_vec,
    input wire [NLINK*`KD_SERIAL_W-1:0] serial_vec,

    // DECISION
    input wire                  decide,
    input wire                  hd_repoll,
    input wire [`KD_KIND_W-1:0] hd_kind,
    input wire                  hd_active,
    input wire                  hd_busy,
    input wire                  hd_await,
    input wire                  drop_state_inc,
    input wire                  drop_stale_inc,
    input wire                  hd_granted,
    input wire                  hd_stale,
    input wire                  hd_checked,     // REPORT past the state and LLID checks
    input wire                  hd_in_window,
    input wire                  hd_window_current,
    input wire                  drop_token_inc,
    input wire                  drop_window_inc,
    input wire                  reread_issue,
    input wire                  reread_busy,

    // INTAKE MEETING
    input wire                  report_waiting,
    input wire [`KD_LINK_W-1:0] report_link,
    input wire                  repoll_waiting,
    input wire [`KD_LINK_W-1:0] repoll_link
);

  // RESET
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_rpt_tready);

  a_ready_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !s_rpt_tready);

  // The MAC may drop a record when reset rises or falls, so the hold is
  // checked only where both clocks lie outside reset and its first clock.
  reg ports_open_reg;

  always @(posedge clk) begin
    ports_open_reg <= rst_n;
  end

  wire ports_open = rst_n & ports_open_reg;

  a_rpt_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ports_open && $past(
      ports_open && s_rpt_tvalid && !s_rpt_tready
  ) |-> s_rpt_tvalid && $stable(
      s_rpt_tdata
  ));

  // STREAMS HOLD THEIR PAYLOAD
  a_drec_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_drec_valid && !m_drec_ready |=> m_drec_valid && $stable(
      m_drec_data
  ));

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && !m_req_ready |=> m_req_valid && $stable(
      m_req_data
  ));

  a_evt_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && !evt_ready |=> evt_valid && $stable(
      evt_data
  ));

  // CONTEXT PORTS
  a_lc_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(front_read && back_read));

  a_ld_read_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_ld_valid && wr_ld_valid));

  // DYNAMIC WORD AGAINST AUX WRITES
  // An aux write lands only while every request that read the word before it
  // waits in the decision queue, and nothing is issued or decided while the
  // write waits, so no request carries or writes back a word older than it.
  a_dyn_wait_stops_intake :
  assert property (@(posedge clk) disable iff (!rst_n) ld_aux_wait |-> !issue && !dq_pop);

  a_dyn_lands_outside_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_aux_valid |-> (slot_valid & ~{{4{1'b0}}, {DQ_DEPTH{1'b1}}, {3{1'b0}}}) == '0);

  // Shadow of the RTT and its valid bit as the dynamic RAM holds them. A RAM
  // word is undefined until its first write.
  logic [`KD_RTT_W:0] dyn_shadow[NLINK];
  logic [NLINK-1:0] dyn_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dyn_known <= '0;
    end else if (ld_aux_valid) begin
      dyn_known[ld_aux_link] <= 1'b1;
      dyn_shadow[ld_aux_link] <= {ld_aux_data[`KD_LD_RTTVALID], ld_aux_data[`KD_LD_RTT]};
    end else if (wr_ld_valid) begin
      dyn_known[wr_ld_link] <= 1'b1;
      dyn_shadow[wr_ld_link] <= {wr_ld_data[`KD_LD_RTTVALID], wr_ld_data[`KD_LD_RTT]};
    end
  end

  logic [`KD_RTT_W:0] rq_shadow;
  logic rq_known;

  always_comb begin
    rq_shadow = dyn_shadow[rq_link];
    rq_known  = dyn_known[rq_link];
  end

  // A re-poll or table request carries the stored RTT, and a re-poll writes
  // back the stored RTT and valid bit. Only a REPORT changes them.
  a_repoll_keeps_rtt :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_push && !rq_report && rq_known |-> rq_rtt == rq_shadow[`KD_RTT_W-1:0]);

  a_repoll_keeps_rtt_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_ld_valid && !rq_report && rq_known |->
      wr_ld_data[`KD_LD_RTTVALID] == rq_shadow[`KD_RTT_W] &&
      wr_ld_data[`KD_LD_RTT] == rq_shadow[`KD_RTT_W-1:0]);

  c_dyn_replaced :
  cover property (@(posedge clk) disable iff (!rst_n)
      ld_aux_valid && dq_count != 0 && $past(ld_aux_wait));

  // DECISION QUEUE
  a_dq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) dq_push && !dq_pop |-> dq_count < DQ_DEPTH);

  a_dq_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) dq_pop |-> dq_count != 0);

  // REQUEST QUEUE
  a_rq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rq_push && !rq_pop |-> rq_count < RQ_DEPTH);

  a_rq_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) rq_pop |-> rq_count != 0);

  // Every request in the back stages already owns a queue slot.
  a_rq_slots_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) rq_count + $countones(
      rq_stages
  ) <= RQ_DEPTH);

  // COMMIT POINT
  a_hold_stops_decisions :
  assert property (@(posedge clk) disable iff (!rst_n) held |-> !dq_pop);

  a_idle_hold_stops_issue :
  assert property (@(posedge clk) disable iff (!rst_n) idle_hold |-> !issue);

  // The released commit-point request opens the next cycle whatever its outcome.
  a_point_opens_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rechecked && dq_pop |=> cycle == $past(
      cycle
  ) + 1'b1);

  // After a commit lands on the idle intake with a link served, the next
  // granted request opens a cycle.
  logic landed_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) landed_idle <= 1'b0;
    else if ($fell(idle_hold) && served != '0) landed_idle <= 1'b1;
    else if (granted || (rechecked && dq_pop)) landed_idle <= 1'b0;
  end

  a_idle_landing_opens_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) granted && landed_idle |=> cycle == $past(
      cycle
  ) + 1'b1);

  c_idle_landing_opens_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) granted && landed_idle);

  // ONE REQUEST PER LINK
  // A commit re-derivation may pass a request of its link that stands behind
  // the held request, so a table request and one other request may share a
  // link from the hold until the released request has left the stages.
  localparam RELEASE_TAIL = 8;

  function automatic bit repeated(input bit [NSLOT-1:0] valid, input bit [NSLOT-1:0] table_slot,
                                  input bit [NSLOT*`KD_LINK_W-1:0] links, input bit tolerate);
    repeated = 1'b0;
    for (int i = 0; i < NSLOT; i++) begin
      for (int j = i + 1; j < NSLOT; j++) begin
        if (valid[i] && valid[j] &&
            links[i*`KD_LINK_W+:`KD_LINK_W] == links[j*`KD_LINK_W+:`KD_LINK_W] &&
            !(tolerate && (table_slot[i] != table_slot[j]))) begin
          repeated = 1'b1;
        end
      end
    end
  endfunction

  int unsigned since_release;

  always @(posedge clk) begin
    if (!rst_n || commit_release) since_release <= 0;
    else if (since_release < RELEASE_TAIL) since_release <= since_release + 1;
  end

  wire tolerate = held || (since_release < RELEASE_TAIL);

  a_one_request_per_link :
  assert property (@(posedge clk) disable iff (!rst_n)
      !repeated(slot_valid, slot_table, slot_link, tolerate));

  // LEVEL TABLE
  a_table_takes_no_token :
  assert property (@(posedge clk) disable iff (!rst_n) table_push |=> !tk_accept_valid);

  a_table_opens_no_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_push |=> $stable(cycle) && $stable(served));

  a_table_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(table_push && granted));

  a_sync_request_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && m_req_data[`KD_RQ_SYNC] |-> !m_req_data[`KD_RQ_NEWCYC]);

  a_live_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) granted |=> live[$past(grant_link)]);

  // A live link that left the active set is zeroed within ZERO_BOUND clocks
  // in which the request queue could take a table request.
  localparam int ZERO_BOUND = 16 * NLINK;

  int unsigned zero_wait[NLINK];
  bit          zero_late;

  always @(posedge clk) begin
    zero_late <= 1'b0;
    for (int l = 0; l < NLINK; l++) begin
      if (!rst_n || !(live[l] && !active_vec[l] && !busy_vec[l])) zero_wait[l] <= 0;
      else if (credit_spare) zero_wait[l] <= zero_wait[l] + 1;
      if (rst_n && zero_wait[l] > ZERO_BOUND) zero_late <= 1'b1;
    end
  end

  a_zeroed_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) !zero_late);

  c_table_push :
  cover property (@(posedge clk) disable iff (!rst_n) table_push && m_req_valid);

  // PENDING WINDOW ENTRIES
  function automatic bit [`KD_SERIAL_W+1:0] entry(
      input bit [NLINK-1:0] pend, input bit [NLINK-1:0] cancel,
      input bit [NLINK*`KD_SERIAL_W-1:0] serials, input bit [`KD_LINK_W-1:0] link);
    entry = {pend[link], cancel[link], serials[link*`KD_SERIAL_W+:`KD_SERIAL_W]};
  endfunction

  wire [NLINK-1:0] taken = take ? NLINK'(1) << take_link : '0;
  wire cancel_live = await_vec[cancel_link] &&
      serial_vec[cancel_link*`KD_SERIAL_W+:`KD_SERIAL_W] == cancel_serial;
  wire retire_live = await_vec[retire_link] &&
      serial_vec[retire_link*`KD_SERIAL_W+:`KD_SERIAL_W] == retire_serial;
  wire same_link = retire_valid && cancel_valid && retire_link == cancel_link;

  // The simulator rejects $past of a variable part-select, so the previous
  // clock is kept in plain registers.
  reg [`KD_LINK_W-1:0] cancel_link_prev;
  reg [`KD_LINK_W-1:0] retire_link_prev;
  reg [`KD_SERIAL_W+1:0] cancel_entry_prev;
  reg [`KD_SERIAL_W+1:0] retire_entry_prev;
  reg [NLINK-1:0] window_kept_prev;

  always @(posedge clk) begin
    cancel_link_prev  <= cancel_link;
    retire_link_prev  <= retire_link;
    cancel_entry_prev <= entry(window_pend, window_cancel, window_serial, cancel_link);
    retire_entry_prev <= entry(window_pend, window_cancel, window_serial, retire_link);
    window_kept_prev  <= window_pend & ~taken;
  end

  wire [`KD_SERIAL_W+1:0] cancel_entry_after = entry(
      window_pend, window_cancel, window_serial, cancel_link_prev
  );
  wire [`KD_SERIAL_W+1:0] retire_entry_after = entry(
      window_pend, window_cancel, window_serial, retire_link_prev
  );

  a_window_cleared_by_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> (~window_pend & window_kept_prev) == '0);

  a_stale_cancel_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_valid && !cancel_live && !taken[cancel_link] && !same_link |=>
      cancel_entry_after == cancel_entry_prev);

  a_stale_retire_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid && !retire_live && !taken[retire_link] && !same_link |=>
      retire_entry_after == retire_entry_prev);

  a_cancel_over_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      same_link && cancel_live |=> cancel_entry_after[`KD_SERIAL_W+:2] == 2'b11);

  // DROPPED STARTS
  wire start_dropped = hd_repoll && hd_kind == `KD_KIND_START && !(hd_active && !hd_busy && !hd_await);

  a_start_drop_uncounted :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide && start_dropped |=> !drop_state_inc && !drop_stale_inc);

  c_start_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) decide && start_dropped);
  c_window_before_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      take && window_pend[take_link] && start_pend[take_link]);

  // TOKEN AGAINST WINDOW
  // The token and window drops follow the awaiting bit and the window of the
  // decision clock, never a table read made before a placement.
  wire report_checked = decide && !hd_repoll && hd_checked;

  a_window_current_at_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_checked && hd_await |-> hd_window_current);

  a_drop_token_follows_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_checked |=> drop_token_inc == !$past(hd_await));

  a_drop_window_follows_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_checked |=> drop_window_inc == $past(hd_await && !hd_in_window));

  a_reread_blocks_decision :
  assert property (@(posedge clk) disable iff (!rst_n) reread_busy |-> !decide);

  c_window_reread :
  cover property (@(posedge clk) disable iff (!rst_n) reread_issue);

  c_reread_window_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(reread_busy) && report_checked && hd_await && !hd_in_window);

  // COVER RE-POLL OUTCOMES
  wire repoll_decided = decide && hd_repoll;

  c_retire_granted :
  cover property (@(posedge clk) disable iff (!rst_n)
      repoll_decided && hd_kind == `KD_KIND_RETIRE && hd_granted);
  c_retire_stale :
  cover property (@(posedge clk) disable iff (!rst_n)
      repoll_decided && hd_kind == `KD_KIND_RETIRE && hd_stale);
  c_cancel_granted :
  cover property (@(posedge clk) disable iff (!rst_n)
      repoll_decided && hd_kind == `KD_KIND_CANCEL && hd_granted);
  c_cancel_stale :
  cover property (@(posedge clk) disable iff (!rst_n)
      repoll_decided && hd_kind == `KD_KIND_CANCEL && hd_stale);
  c_start_granted :
  cover property (@(posedge clk) disable iff (!rst_n)
      repoll_decided && hd_kind == `KD_KIND_START && hd_granted);

  c_report_meets_repoll :
  cover property (@(posedge clk) disable iff (!rst_n)
      report_waiting && repoll_waiting && report_link == repoll_link);

endmodule

bind kd_rpt kd_rpt_chk #(
    .NLINK   (NLINK),
    .NSLOT   (NSLOT),
    .DQ_DEPTH(DQ_DEPTH),
    .RQ_DEPTH(RQ_DEPTH)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_rpt_tvalid  (s_rpt_tvalid),
    .s_rpt_tready  (s_rpt_tready),
    .s_rpt_tdata   (s_rpt_tdata),
    .m_drec_valid  (m_drec_valid),
    .m_drec_ready  (m_drec_ready),
    .m_drec_data   (m_drec_data),
    .m_req_valid   (m_req_valid),
    .m_req_ready   (m_req_ready),
    .m_req_data    (m_req_data),
    .evt_valid     (evt_valid),
    .evt_ready     (evt_ready),
    .evt_data      (evt_data),
    .front_read    (front_lc_valid),
    .back_read     (back_lc_valid),
    .rd_ld_valid   (rd_ld_valid),
    .wr_ld_valid   (wr_ld_valid),
    .wr_ld_link    (wr_ld_link),
    .wr_ld_data    (wr_ld_data),
    .ld_aux_wait   (ld_aux_wait),
    .ld_aux_valid  (ld_aux_valid),
    .ld_aux_link   (ld_aux_link),
    .ld_aux_data   (ld_aux_data),
    .rq_report     (u_out.s4_fields_reg[u_out.P_REPORT]),
    .rq_link       (u_out.s4_link),
    .rq_rtt        (u_out.s4_rtt),
    .slot_valid    (slot_valid),
    .slot_table    ({
      u_out.s4_sync,
      u_out.s3_fields_reg[u_out.P_SYNC],
      u_out.s2_fields_reg[u_out.P_SYNC],
      u_out.s1_fields_reg[u_out.P_SYNC],
      {DQ_DEPTH{1'b0}},
      stage_tables
    }),
    .slot_link     (slot_link),
    .dq_push       (u_dec.dq_push),
    .dq_pop        (decide),
    .dq_count      (dq_count),
    .rq_push       (u_out.s4_valid_reg),
    .rq_pop        (u_out.pop),
    .rq_count      (u_out.count_reg),
    .rq_stages     (u_out.stage_valid),
    .rechecked     (rechecked_reg),
    .held          (held_reg),
    .idle_hold     (commit_idle_reg),
    .issue         (issue),
    .cycle         (cycle_reg),
    .served        (served_reg),
    .commit_release(commit_release),
    .table_push    (table_push),
    .granted       (granted),
    .grant_link    (hd_link),
    .tk_accept_valid(tk_accept_valid),
    .credit_spare  (out_credit_spare),
    .live          (u_table.live_reg),
    .active_vec    (active_vec),
    .busy_vec      (busy_vec),
    .cancel_valid  (cx_gate),
    .cancel_link   (cx_data[`KD_CX_LINK]),
    .cancel_serial (cx_data[`KD_CX_SERIAL]),
    .retire_valid  (rp_retire_valid),
    .retire_link   (rp_retire_link),
    .retire_serial (rp_retire_serial),
    .take          (rp_take),
    .take_link     (rp_cand_link),
    .window_pend   (u_pend.window_reg),
    .window_cancel (u_pend.cancel_reg),
    .window_serial (u_pend.serial_reg),
    .start_pend    (u_pend.start_reg),
    .await_vec     (await_vec),
    .serial_vec    (serial_vec),
    .decide        (decide),
    .hd_repoll     (hd_repoll),
    .hd_kind       (hd_kind),
    .hd_active     (u_dec.hd_active),
    .hd_busy       (u_dec.hd_busy),
    .hd_await      (u_dec.hd_await),
    .drop_state_inc(cnt_inc[`KD_C_DROP_STATE]),
    .drop_stale_inc(cnt_inc[`KD_C_DROP_STALE]),
    .hd_granted    (hd_grant),
    .hd_stale      (u_dec.hd_stale),
    .hd_checked    ((u_dec.hd_active | u_dec.hd_draining) & (u_dec.hd_llid == hd_lc_llid)),
    .hd_in_window  (u_dec.in_window),
    .hd_window_current(hd_serial == u_dec.hd_snap_serial),
    .drop_token_inc(cnt_inc[`KD_C_DROP_TOKEN]),
    .drop_window_inc(cnt_inc[`KD_C_DROP_WINDOW]),
    .reread_issue  (issue_reread),
    .reread_busy   (reread_busy),
    .report_waiting(in_valid_reg & in_to_pipe),
    .report_link   (in_link),
    .repoll_waiting(rp_cand_valid & ctrl_enable),
    .repoll_link   (rp_cand_link)
);
