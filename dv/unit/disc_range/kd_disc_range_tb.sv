// Unit testbench of kd_disc_range under random commits and directed ranging cases.
`include "kd_defs.vh"

/* verilator lint_off UNUSEDSIGNAL */

module kd_disc_range_tb;

  localparam int NLINK = `KD_NLINK;
  localparam int LINK = 5;
  localparam int ATTEMPTS = 4000;

  typedef enum {
    AT_ONCE,
    AT_ONU_READ,
    AT_DYN_WRITE,
    AT_DEREGISTER
  } change_e;

  logic clk;
  logic rst_n = 0;
  logic [31:0] now = 0;
  logic time_jump = 0;
  logic commit_swap = 0;
  logic [7:0] epoch = 0;  // epoch register of kd_cfg, moved by the clock after a swap
  logic port_free = 0;
  logic grant_ready = 0;
  logic aux_ready = 0;
  logic aux_rvalid = 0;
  logic [`KD_AUX_DW-1:0] aux_rdata = '0;
  logic [NLINK*`KD_ST_W-1:0] st_vec;
  logic evt_ready;

  // DIRECTED CASE INPUTS
  // Driven by the case tasks only, with nonblocking assignments.
  bit directed = 0;
  logic ctrl_enable = 1'b1;
  logic [15:0] random_value = 16'h0000;
  logic [15:0] rx_tolerance = 16'd40;
  logic [15:0] miss_timeout = 16'd400;
  logic [3:0] range_retries = 4'd3;
  logic [4:0] backoff_log2 = 5'd0;
  logic [NLINK-1:0] await_vec = '0;
  logic [NLINK-1:0] busy_vec = '0;
  logic [NLINK-1:0] pending_vec = '0;
  logic ack_valid = 1'b0;
  logic [`KD_LINK_W-1:0] ack_link = '0;
  logic [`KD_LLID_W-1:0] ack_llid = '0;
  logic ack_nack = 1'b0;
  logic [31:0] ack_rx = '0;
  logic [31:0] ack_stamp = '0;
  logic [31:0] ack_meas = '0;
  logic pw_valid = 1'b0;
  logic [`KD_PW_W-1:0] pw_data = '0;

  wire uses_port;
  wire swap_defer;
  wire grant_valid;
  wire [`KD_GR_W-1:0] grant_data;
  wire aux_valid;
  wire [`KD_TGT_W-1:0] aux_tgt;
  wire aux_write;
  wire aux_active;
  wire [`KD_LINK_W-1:0] aux_index;
  wire [`KD_AUX_DW-1:0] aux_wdata;
  wire st_wr_valid;
  wire [`KD_LINK_W-1:0] st_wr_link;
  wire [`KD_ST_W-1:0] st_wr_from;
  wire [`KD_ST_W-1:0] st_wr_to;
  wire rp_start_valid;
  wire [`KD_LINK_W-1:0] rp_start_link;
  wire evt_valid;
  wire [31:0] evt_data;
  wire range_ok;
  wire range_fail;

  // VALUES OF AN EPOCH
  // Every epoch gives other RTT bounds and another ONU word, so a value taken from
  // the wrong epoch shows in the ranging request.
  function automatic logic [15:0] rtt_min_of(logic [7:0] e);
    return 16'(100 + 3 * e);
  endfunction

  function automatic logic [15:0] rtt_max_of(logic [7:0] e);
    return 16'(900 + 7 * e);
  endfunction

  function automatic logic [`KD_OP_W-1:0] onu_word_of(logic [7:0] e);
    return {e, 8'h5a, 16'(e * 13), 16'(e * 29 + 1), 16'(e ^ 8'ha5), 16'(e + 3)};
  endfunction

  // LINK ENTRIES
  function automatic logic [`KD_LLID_W-1:0] llid_of(logic [`KD_LINK_W-1:0] link);
    return 15'h100 + 15'(link);
  endfunction

  function automatic logic [`KD_ONU_W-1:0] onu_of(logic [`KD_LINK_W-1:0] link);
    return 7'(32 + link);
  endfunction

  kd_disc_range #(
      .NLINK(NLINK)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .now           (now),
      .time_jump     (time_jump),
      .commit_swap   (commit_swap),
      .ctrl_enable   (ctrl_enable),
      .random        (random_value),
      .rtt_min       (rtt_min_of(epoch)),
      .rtt_max       (rtt_max_of(epoch)),
      .rx_tolerance  (rx_tolerance),
      .miss_timeout  (miss_timeout),
      .range_retries (range_retries),
      .backoff_log2  (backoff_log2),
      .st_vec        (st_vec),
      .await_vec     (await_vec),
      .busy_vec      (busy_vec),
      .pending_vec   (pending_vec),
      .ack_valid     (ack_valid),
      .ack_link      (ack_link),
      .ack_llid      (ack_llid),
      .ack_nack      (ack_nack),
      .ack_rx        (ack_rx),
      .ack_stamp     (ack_stamp),
      .ack_meas      (ack_meas),
      .port_free     (port_free),
      .uses_port     (uses_port),
      .swap_defer    (swap_defer),
      .grant_valid   (grant_valid),
      .grant_ready   (grant_ready),
      .grant_data    (grant_data),
      .pw_valid      (pw_valid),
      .pw_data       (pw_data),
      .aux_valid     (aux_valid),
      .aux_ready     (aux_ready),
      .aux_tgt       (aux_tgt),
      .aux_write     (aux_write),
      .aux_active    (aux_active),
      .aux_index     (aux_index),
      .aux_wdata     (aux_wdata),
      .aux_rvalid    (aux_rvalid),
      .aux_rdata     (aux_rdata),
      .st_wr_valid   (st_wr_valid),
      .st_wr_link    (st_wr_link),
      .st_wr_from    (st_wr_from),
      .st_wr_to      (st_wr_to),
      .rp_start_valid(rp_start_valid),
      .rp_start_link (rp_start_link),
      .evt_valid     (evt_valid),
      .evt_ready     (evt_ready),
      .evt_data      (evt_data),
      .range_ok      (range_ok),
      .range_fail    (range_fail)
  );

  initial clk = 0;
  always #5 clk = ~clk;

  `include "kd_unit_util.svh"

  // In the random phase the link under test stays RANGING, so the unit ranges it again after
  // every give-up.
  logic [`KD_ST_W-1:0] link_state[NLINK];

  always_comb begin
    for (int l = 0; l < NLINK; l++) st_vec[l*`KD_ST_W+:`KD_ST_W] = link_state[l];
  end

  // STIMULUS KNOBS
  int ready_pct = 30;  // grant ready in a clock while no long stall runs
  int stall_pct = 20;  // chance that an offered REGISTER meets a long stall
  int commit_permille = 30;  // chance per clock that software asks for a commit
  int swap_pct = 60;  // chance per clock that a pending commit reaches its boundary
  int port_free_pct = 80;
  int port_ready_pct = 70;  // context port ready in a clock while its slot is free
  bit jump_after_range = 1;  // a time load follows every ranging request

  // CONTEXT PORT MODEL
  // One request slot, as in kd_ctx. A request goes one to four clocks after its grant, or
  // write_go_wait clocks for a write when a case sets it, and the slot takes the next request
  // in the clock after. Every request, a write as well, is answered two clocks after it goes.
  // The bank of an ONU read is picked in the epoch of the clock in which it goes, and the answer
  // to a write matches no link entry.
  int write_go_wait = 0;
  bit slot_open;
  int slot_wait;
  logic slot_write;
  logic [`KD_TGT_W-1:0] slot_tgt;
  logic [`KD_LINK_W-1:0] slot_index;
  bit answer_valid;
  logic [`KD_TGT_W-1:0] answer_tgt;
  logic [`KD_AUX_DW-1:0] answer_word;
  logic [`KD_TGT_W-1:0] read_tgt;  // target of the request answered in this clock
  logic [`KD_LINK_W-1:0] entry_link;  // link of the last link entry read
  int n_dyn_writes;
  logic [`KD_LINK_W-1:0] dyn_index;
  logic [`KD_AUX_DW-1:0] dyn_word;

  wire slot_go = slot_open && slot_wait <= 1;

  always @(posedge clk) begin
    aux_rvalid   <= answer_valid;
    aux_rdata    <= answer_word;
    read_tgt     <= answer_tgt;
    answer_valid <= 1'b0;
    if (!rst_n) begin
      slot_open <= 0;
      aux_ready <= 1'b0;
      n_dyn_writes <= 0;
      aux_rvalid <= 1'b0;
    end else begin
      if (aux_valid && aux_ready) begin
        aux_ready  <= 1'b0;
        slot_open  <= 1;
        slot_wait  <= aux_write && write_go_wait > 0 ? write_go_wait : $urandom_range(4, 1);
        slot_write <= aux_write;
        slot_tgt   <= aux_tgt;
        slot_index <= aux_index;
        if (!aux_write && aux_tgt == `KD_TGT_LINKCFG) entry_link <= aux_index;
        if (aux_write) begin
          n_dyn_writes <= n_dyn_writes + 1;
          dyn_index <= aux_index;
          dyn_word <= aux_wdata;
          if (aux_tgt != `KD_TGT_DYN) fail($sformatf("context write to target %0d", aux_tgt));
        end
      end else if (!slot_open || slot_go) begin
        aux_ready <= $urandom_range(99, 0) < port_ready_pct;
      end

      if (slot_open && !slot_go) slot_wait <= slot_wait - 1;

      if (slot_go) begin
        slot_open    <= 0;
        answer_valid <= 1'b1;
        answer_tgt   <= slot_tgt;
        answer_word  <= '0;
        if (slot_write) begin
          answer_word <= '1;
        end else if (slot_tgt == `KD_TGT_ONU) begin
          answer_word[`KD_OP_W-1:0] <= onu_word_of(epoch);
          if (slot_index != {1'b0, onu_of(entry_link)}) begin
            fail($sformatf("ONU read of entry %0d for link %0d", slot_index, entry_link));
          end
        end else begin
          answer_word[`KD_LC_LLID] <= llid_of(slot_index);
          answer_word[`KD_LC_ONU]  <= onu_of(slot_index);
        end
      end
    end
  end

  // COMMIT MODEL
  // A pending commit swaps one clock after the clock in which it reaches its boundary
  // without swap_defer, and the epoch moves at the end of the swap clock.
  bit commit_pending;
  int n_commits;
  int n_deferred;  // clocks in which a pending commit at its boundary was held

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_pending <= 0;
      commit_swap <= 1'b0;
      epoch <= '0;
    end else begin
      commit_swap <= 1'b0;
      if (commit_swap) begin
        epoch <= epoch + 1'b1;
        n_commits++;
      end

      if (!commit_pending) begin
        commit_pending <= $urandom_range(999, 0) < commit_permille;
      end else if (!commit_swap && $urandom_range(99, 0) < swap_pct) begin
        if (swap_defer) begin
          n_deferred++;
        end else begin
          commit_swap <= 1'b1;
          commit_pending <= 0;
        end
      end
    end
  end

  // GRANT PORT AND ATTEMPT CHECKS
  wire [`KD_GT_W-1:0] grant_type = grant_data[`KD_GR_TYPE];
  wire [`KD_LINK_W-1:0] grant_link = grant_data[`KD_GR_LINK];
  wire [`KD_LLID_W-1:0] entry_llid = llid_of(grant_link);
  wire [`KD_ONU_W-1:0] entry_onu = onu_of(grant_link);
  wire register_offered = grant_valid && grant_type == `KD_GT_REGISTER;
  wire grant_take = grant_valid && grant_ready;

  int stall;
  bit attempt_taken;  // REGISTER taken, ranging request not yet
  logic [7:0] take_epoch;
  bit landed_in_wait;  // a commit landed while this REGISTER record waited
  int landed_count;
  bit defer_owed;  // the word is read again after the take, commits held until it returns
  bit reread_seen;
  int jump_in;
  int n_ranges;
  int n_registers;
  int n_rereads;
  int n_early_rereads;  // ONU word read twice before the REGISTER was offered
  int n_take_commits;  // commit in the clock of the take
  int onu_reads_this_attempt;
  bit [31:0] clocks;
  int jump_count;  // time loads asked for by a directed case
  int jumps_done;
  logic [31:0] jump_tq = '0;  // TQ that such a load moves now on
  int skip_count;  // moves of now without a load, asked for by a directed case
  int skips_done;
  logic [31:0] skip_tq = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_ready <= 1'b0;
      stall <= 0;
      attempt_taken <= 0;
      landed_in_wait <= 0;
      landed_count <= 0;
      defer_owed <= 0;
      jump_in <= 0;
      time_jump <= 1'b0;
      port_free <= 1'b0;
      onu_reads_this_attempt <= 0;
      jumps_done <= jump_count;
      skips_done <= skip_count;
    end else begin
      clocks <= clocks + 1;
      now <= now + 1;
      port_free <= $urandom_range(99, 0) < port_free_pct;

      // Ready of the next clock
      if (stall > 0) begin
        stall <= stall - 1;
        grant_ready <= 1'b0;
      end else if (register_offered && !grant_ready && $urandom_range(99, 0) < stall_pct) begin
        stall <= $urandom_range(60, 5);
        grant_ready <= 1'b0;
      end else begin
        grant_ready <= $urandom_range(99, 0) < ready_pct;
      end
      if (grant_take) grant_ready <= 1'b0;

      // Commits held behind a REGISTER record
      if (swap_defer != (landed_in_wait || defer_owed)) begin
        fail($sformatf("swap_defer %0d, expected %0d", swap_defer, landed_in_wait || defer_owed));
      end

      if (register_offered && !grant_ready && commit_swap) begin
        landed_in_wait <= 1;
        landed_count   <= landed_count + 1;
        if (landed_count >= 1) fail("second commit landed while one REGISTER record waited");
      end
      if (register_offered && grant_ready && commit_swap) n_take_commits++;

      if (aux_valid && aux_ready && aux_tgt == `KD_TGT_ONU) begin
        onu_reads_this_attempt <= onu_reads_this_attempt + 1;
        if (onu_reads_this_attempt == 1 && !attempt_taken) n_early_rereads++;
      end
      if (aux_valid && aux_ready && aux_tgt == `KD_TGT_LINKCFG) onu_reads_this_attempt <= 0;
      if (defer_owed && aux_rvalid && read_tgt == `KD_TGT_ONU) begin
        defer_owed  <= 0;
        reread_seen <= 1;
      end

      if (grant_take && grant_type == `KD_GT_REGISTER) begin
        n_registers++;
        attempt_taken <= 1;
        take_epoch <= epoch;
        reread_seen <= 0;
        defer_owed <= landed_in_wait;
        if (landed_in_wait) n_rereads++;
        landed_in_wait <= 0;
        landed_count   <= 0;
        if (grant_data[`KD_GR_LLID] != entry_llid || grant_data[`KD_GR_ONU] != entry_onu ||
            (!directed && grant_link != 8'(LINK))) begin
          fail("REGISTER record names another link, LLID or ONU");
        end
      end

      if (grant_take && grant_type == `KD_GT_RANGE) begin
        n_ranges++;
        if (!attempt_taken) fail("ranging request without a REGISTER record");
        attempt_taken <= 0;
        if (grant_data[`KD_GR_RTT] != rtt_min_of(take_epoch)) begin
          fail($sformatf(
               "ranging RTT %0d, expected RTT_MIN %0d of epoch %0d",
               grant_data[`KD_GR_RTT],
               rtt_min_of(
                   take_epoch
               ),
               take_epoch
               ));
        end
        if (grant_data[`KD_GR_GRANT] != 24'(rtt_max_of(take_epoch) - rtt_min_of(take_epoch))) begin
          fail($sformatf(
               "ranging span %0d, expected that of epoch %0d", grant_data[`KD_GR_GRANT], take_epoch
               ));
        end
        if (grant_data[`KD_GR_OP] != onu_word_of(take_epoch)) begin
          fail($sformatf(
               "ranging ONU word %h, expected that of epoch %0d", grant_data[`KD_GR_OP], take_epoch
               ));
        end
        if (jump_after_range) jump_in <= $urandom_range(6, 2);
      end

      // A time load fails the attempt once its ranging request is out
      time_jump <= 1'b0;
      if (jump_in > 0) begin
        jump_in <= jump_in - 1;
        if (jump_in == 1) time_jump <= 1'b1;
      end
      if (jump_count != jumps_done) begin
        time_jump  <= 1'b1;
        jumps_done <= jump_count;
        now        <= now + 1 + jump_tq;
      end
      if (skip_count != skips_done) begin
        skips_done <= skip_count;
        now        <= now + 1 + skip_tq;
      end

      if (!directed && evt_valid && evt_data[31:28] != `KD_EVC_RANGE_FAIL) begin
        fail("event other than RANGE_FAIL");
      end
      if (!directed && st_wr_valid && (st_wr_link != 8'(LINK) || st_wr_to != `KD_ST_FREE)) begin
        fail("state write other than the give-up of the link");
      end
    end
  end

  // LINK STATES AND OUTPUT MONITOR
  // A state write takes effect only while the link is in the state it names, and a commit in
  // the same clock wins, as in kd_ctx. Every event is stalled for one clock before it is taken.
  string case_name = "random";
  int change_count;  // state changes asked for by a directed case
  int change_done;
  logic [`KD_LINK_W-1:0] change_link;
  logic [`KD_ST_W-1:0] change_to;
  change_e change_when;

  wire change_due = change_when == AT_ONCE ||
      (change_when == AT_ONU_READ && aux_valid && aux_ready && aux_tgt == `KD_TGT_ONU) ||
      (change_when == AT_DYN_WRITE && aux_valid && aux_ready && aux_write) ||
      (change_when == AT_DEREGISTER && grant_take && grant_type == `KD_GT_DEREGISTER);
  wire link_held = await_vec[st_wr_link] || busy_vec[st_wr_link] || pending_vec[st_wr_link];
  wire entry_request = aux_valid && !aux_write && aux_tgt == `KD_TGT_LINKCFG;

  bit offer_open;
  bit evt_held;
  logic [31:0] held_event;
  int n_offers;  // REGISTER records offered, each counted once
  int n_takes;  // REGISTER records taken
  int n_range_takes;
  int n_deregs;
  int n_writes;  // state writes that took effect
  int n_events;
  int n_ok;
  int n_fail;
  int n_starts;
  int n_entry_reads;  // link entry reads offered, each counted once
  bit entry_open;
  logic [31:0] entry_clock;
  bit go_past;
  logic [31:0] go_clock;  // last clock in which CTRL.ENABLE and a free port came together
  logic [31:0] offer_now;
  logic [`KD_LINK_W-1:0] offer_link;
  logic [`KD_GR_W-1:0] range_record;
  logic [`KD_GR_W-1:0] dereg_record;
  logic [31:0] dereg_clock;
  logic [`KD_LINK_W-1:0] write_link;
  logic [`KD_ST_W-1:0] write_to;
  logic [`KD_LINK_W-1:0] free_link;
  logic [31:0] free_clock;
  logic [31:0] last_event;
  logic [`KD_LINK_W-1:0] start_link;
  logic [31:0] ack_clock;  // clock of the last REGISTER_ACK
  logic [31:0] load_clock;  // clock of the last time_jump
  logic [31:0] load_now;  // now in the clock before that time_jump, the clock of the load itself
  logic [31:0] last_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < NLINK; l++) link_state[l] <= `KD_ST_FREE;
      if (!directed) link_state[LINK] <= `KD_ST_RANGING;
      evt_ready <= 1'b0;
      evt_held <= 0;
      offer_open <= 0;
      n_offers <= 0;
      n_takes <= 0;
      n_range_takes <= 0;
      n_deregs <= 0;
      n_writes <= 0;
      n_events <= 0;
      n_ok <= 0;
      n_fail <= 0;
      n_starts <= 0;
      n_entry_reads <= 0;
      entry_open <= 0;
      go_past <= 0;
    end else begin
      // State writes
      if (directed && st_wr_valid && link_state[st_wr_link] == st_wr_from) begin
        link_state[st_wr_link] <= st_wr_to;
        n_writes <= n_writes + 1;
        write_link <= st_wr_link;
        write_to <= st_wr_to;
        if (st_wr_to == `KD_ST_FREE) begin
          free_link  <= st_wr_link;
          free_clock <= clocks;
        end
      end
      if (directed && st_wr_valid && st_wr_from == `KD_ST_QUARANTINED &&
          (!ctrl_enable || link_held || link_state[st_wr_link] != `KD_ST_QUARANTINED)) begin
        fail($sformatf(
             "%s: reranging of link %0d while disabled, held or not QUARANTINED",
             case_name,
             st_wr_link
             ));
      end
      if (change_count != change_done && change_due) begin
        link_state[change_link] <= change_to;
        change_done <= change_count;
      end

      // Grant records
      if (register_offered && !offer_open) begin
        n_offers   <= n_offers + 1;
        offer_now  <= now;
        offer_link <= grant_link;
      end
      offer_open <= register_offered && !grant_ready;
      if (grant_take && grant_type == `KD_GT_REGISTER) n_takes <= n_takes + 1;
      if (grant_take && grant_type == `KD_GT_RANGE) begin
        n_range_takes <= n_range_takes + 1;
        range_record  <= grant_data;
      end
      if (grant_take && grant_type == `KD_GT_DEREGISTER) begin
        n_deregs <= n_deregs + 1;
        dereg_record <= grant_data;
        dereg_clock <= clocks;
      end

      // Link entry reads
      if (entry_request && !entry_open) begin
        n_entry_reads <= n_entry_reads + 1;
        entry_clock   <= clocks;
      end
      entry_open <= entry_request && !aux_ready;
      if (ctrl_enable && port_free && !go_past) go_clock <= clocks;
      go_past <= ctrl_enable && port_free;

      // Answers and loads
      if (ack_valid) ack_clock <= clocks;
      if (time_jump) begin
        load_clock <= clocks;
        load_now   <= last_now;
      end
      last_now  <= now;

      // Events
      evt_ready <= evt_valid && !evt_ready;
      if (evt_held && (!evt_valid || evt_data != held_event)) begin
        fail($sformatf("%s: event withdrawn or changed while stalled", case_name));
      end
      evt_held   <= evt_valid && !evt_ready;
      held_event <= evt_data;
      if (evt_valid && evt_ready) begin
        n_events   <= n_events + 1;
        last_event <= evt_data;
      end

      if (range_ok) n_ok <= n_ok + 1;
      if (range_fail) n_fail <= n_fail + 1;
      if (rp_start_valid) begin
        n_starts   <= n_starts + 1;
        start_link <= rp_start_link;
      end
    end
  end

  // DIRECTED CASE HELPERS
  typedef enum {
    K_OFFERS,
    K_RANGES,
    K_WRITES,
    K_EVENTS,
    K_READS,
    K_CHANGES
  } count_e;

  logic [31:0] win_start;
  logic [31:0] win_end;
  int mark_offers;
  int mark_deregs;
  int mark_writes;
  int mark_events;
  int mark_dyn;
  int mark_ok;
  int mark_fail;
  int mark_starts;
  int mark_reads;

  function automatic void case_fail(string why);
    fail({case_name, ": ", why});
  endfunction

  function automatic int count_of(count_e kind);
    case (kind)
      K_OFFERS: return n_offers;
      K_RANGES: return n_range_takes;
      K_WRITES: return n_writes;
      K_EVENTS: return n_events;
      K_READS:  return n_entry_reads;
      default:  return change_done == change_count ? 1 : 0;
    endcase
  endfunction

  task automatic await_count(count_e kind, int target, int limit, string what);
    for (int waited = 0; waited < limit && count_of(kind) < target; waited++) @(posedge clk);
    if (count_of(kind) < target) case_fail($sformatf("%s not seen within %0d clocks", what, limit));
  endtask

  // New case: the unit is reset with every link FREE and the given retries and backoff.
  task automatic begin_case(string name, logic [3:0] retries, logic [4:0] backoff,
                            logic [15:0] draw);
    case_name = name;
    rst_n <= 1'b0;
    ctrl_enable <= 1'b1;
    range_retries <= retries;
    backoff_log2 <= backoff;
    random_value <= draw;
    rx_tolerance <= 16'd40;
    miss_timeout <= 16'd400;
    await_vec <= '0;
    busy_vec <= '0;
    pending_vec <= '0;
    port_free_pct <= 100;
    write_go_wait <= 0;
    port_ready_pct <= 70;
    jump_tq <= '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // A state change as a commit makes it, either at once or in the clock after the named step
  task automatic change_state(logic [`KD_LINK_W-1:0] link, logic [`KD_ST_W-1:0] state,
                              change_e when);
    change_link <= link;
    change_to <= state;
    change_when <= when;
    change_count <= change_count + 1;
    @(posedge clk);
    if (when == AT_ONCE) await_count(K_CHANGES, 1, 4, "state change");
  endtask

  task automatic time_load();
    jump_count <= jump_count + 1;
    @(posedge clk);
  endtask

  // now moves on in one clock without a load, which stands in for a long wait
  task automatic skip_time(logic [31:0] tq);
    skip_tq <= tq;
    skip_count <= skip_count + 1;
    @(posedge clk);
  endtask

  // Timeline stand-in: the ranging request of the given attempt is placed two clocks after
  // its take, 200 TQ ahead, with E - S equal to its grant plus 64 TQ of ONU overheads.
  task automatic place_window(int attempt);
    logic [`KD_PW_W-1:0] word = '0;
    await_count(K_RANGES, attempt, 400, $sformatf("ranging request of attempt %0d", attempt));
    repeat (2) @(posedge clk);
    win_start = now + 200;
    win_end = win_start + 32'(range_record[`KD_GR_GRANT]) + 64;
    word[`KD_PW_TYPE] = `KD_GT_RANGE;
    word[`KD_PW_LINK] = range_record[`KD_GR_LINK];
    word[`KD_PW_ONU] = range_record[`KD_GR_ONU];
    word[`KD_PW_SERIAL] = range_record[`KD_GR_SERIAL];
    word[`KD_PW_START] = win_start;
    word[`KD_PW_END] = win_end;
    word[`KD_PW_GRANT] = range_record[`KD_GR_GRANT];
    word[`KD_PW_TOL] = rx_tolerance;
    pw_data  <= word;
    pw_valid <= 1'b1;
    @(posedge clk);
    pw_valid <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  task automatic send_ack(logic [`KD_LINK_W-1:0] link, logic [`KD_LLID_W-1:0] llid, logic nack,
                          logic [31:0] rx, logic [31:0] meas);
    ack_link <= link;
    ack_llid <= llid;
    ack_nack <= nack;
    ack_rx <= rx;
    ack_stamp <= rx - meas;
    ack_meas <= meas;
    ack_valid <= 1'b1;
    @(posedge clk);
    ack_valid <= 1'b0;
  endtask

  task automatic mark();
    mark_offers = n_offers;
    mark_deregs = n_deregs;
    mark_writes = n_writes;
    mark_events = n_events;
    mark_dyn = n_dyn_writes;
    mark_ok = n_ok;
    mark_fail = n_fail;
    mark_starts = n_starts;
    mark_reads = n_entry_reads;
  endtask

  // Outcome of a valid REGISTER_ACK since the mark
  task automatic expect_ranged(logic [`KD_LINK_W-1:0] link, logic [15:0] rtt);
    await_count(K_EVENTS, mark_events + 1, 200, $sformatf("RANGED event of link %0d", link));
    @(posedge clk);
    if (last_event != {`KD_EVC_RANGED, 4'd0, rtt, link}) begin
      case_fail($sformatf(
                "event %h, expected RANGED of link %0d with RTT %0d", last_event, link, rtt));
    end
    if (n_dyn_writes != mark_dyn + 1 || dyn_index != link || dyn_word[`KD_LD_RTT] != rtt ||
        dyn_word[`KD_LD_DEMAND] != '0 || !dyn_word[`KD_LD_RTTVALID]) begin
      case_fail($sformatf(
                "dynamic word of link %0d: %0d writes, entry %0d, word %h",
                link,
                n_dyn_writes - mark_dyn,
                dyn_index,
                dyn_word[`KD_LD_W-1:0]
                ));
    end
    if (link_state[link] != `KD_ST_ACTIVE) begin
      case_fail($sformatf("link %0d in state %0d after ranging", link, link_state[link]));
    end
    if (n_ok != mark_ok + 1 || n_fail != mark_fail) case_fail("RANGE_OK or RANGE_FAIL miscounted");
    if (n_starts != mark_starts + 1 || start_link != link)
      case_fail("no START re-poll for the link");
  endtask

  // The given attempt's window is placed and answered validly (m 380), so the link is ranged on it
  task automatic range_on_attempt(logic [`KD_LINK_W-1:0] link, int attempt);
    place_window(attempt);
    mark();
    send_ack(link, llid_of(link), 1'b0, win_start + 300, 380);
    expect_ranged(link, 16'd380);
  endtask

  // Outcome of the last failed attempt since the mark, after the given number of REGISTER takes
  task automatic expect_give_up(logic [`KD_LINK_W-1:0] link, int takes, int limit);
    logic [`KD_LLID_W-1:0] llid = llid_of(link);
    logic [ `KD_ONU_W-1:0] onu = onu_of(link);
    await_count(K_EVENTS, mark_events + 1, limit, $sformatf("RANGE_FAIL event of link %0d", link));
    @(posedge clk);
    if (last_event != {`KD_EVC_RANGE_FAIL, 4'd0, 16'd0, link}) begin
      case_fail($sformatf("event %h, expected RANGE_FAIL of link %0d", last_event, link));
    end
    if (n_deregs != mark_deregs + 1) begin
      case_fail($sformatf("%0d DEREGISTER records for link %0d", n_deregs - mark_deregs, link));
    end
    if (dereg_record[`KD_GR_LINK] != link || dereg_record[`KD_GR_LLID] != llid ||
        dereg_record[`KD_GR_ONU] != onu) begin
      case_fail($sformatf("DEREGISTER record %h for link %0d", dereg_record, link));
    end
    if (link_state[link] != `KD_ST_FREE || free_link != link || free_clock <= dereg_clock) begin
      case_fail($sformatf("link %0d not FREE after its DEREGISTER", link));
    end
    if (n_fail != mark_fail + 1 || n_ok != mark_ok) case_fail("RANGE_FAIL or RANGE_OK miscounted");
    if (n_takes != takes)
      case_fail($sformatf("%0d REGISTER records, expected %0d", n_takes, takes));
  endtask

  // Nothing of a ranging attempt for the given number of clocks after the mark
  task automatic expect_quiet(int clocks_quiet, string why);
    repeat (clocks_quiet) @(posedge clk);
    if (n_offers != mark_offers) case_fail({"REGISTER record ", why});
    if (n_writes != mark_writes) case_fail({"state write ", why});
    if (n_events != mark_events) case_fail({"event ", why});
    if (n_dyn_writes != mark_dyn) case_fail({"dynamic word written ", why});
    if (n_ok != mark_ok || n_fail != mark_fail) case_fail({"RANGE_OK or RANGE_FAIL ", why});
  endtask

  // The next attempt's REGISTER record is offered within the limit, and not before the given time
  task automatic expect_retry(int attempt, logic [31:0] not_before, int limit, string why);
    await_count(K_OFFERS, attempt, limit, $sformatf("REGISTER record of attempt %0d", attempt));
    @(posedge clk);
    if ($signed(offer_now - not_before) < 0) begin
      case_fail($sformatf(
                "attempt %0d offered at %0d, before %0d (%s)", attempt, offer_now, not_before, why
                ));
    end
  endtask

  // A retry that is free to go reads the link entry in one of the two clocks after the first clock
  // in which CTRL.ENABLE and a free port come together.
  task automatic expect_prompt_read(string why);
    await_count(K_READS, mark_reads + 1, 64, {"link entry read of the retry ", why});
    @(posedge clk);
    if (n_entry_reads != mark_reads + 1 || entry_clock - go_clock == 0 ||
        entry_clock - go_clock > 2) begin
      case_fail($sformatf(
                "link entry read at clock %0d, CTRL.ENABLE and port free from clock %0d (%s)",
                entry_clock,
                go_clock,
                why
                ));
    end
  endtask

  // A retry whose backoff a load ended reads the link entry within four clocks of the load's
  // time_jump, with CTRL.ENABLE 1 and the port free.
  task automatic expect_read_after_load(string why);
    await_count(K_READS, mark_reads + 1, 64, {"link entry read of the retry ", why});
    @(posedge clk);
    if (n_entry_reads != mark_reads + 1 || entry_clock - load_clock == 0 ||
        entry_clock - load_clock > 4) begin
      case_fail(
          $sformatf(
          "link entry read at clock %0d, time_jump at clock %0d (%s)", entry_clock, load_clock, why
          ));
    end
  endtask

  // The usual backoff holds the retry, so no link entry is read
  task automatic expect_no_retry(int clocks_quiet, string why);
    expect_quiet(clocks_quiet, why);
    if (n_entry_reads != mark_reads) case_fail({"link entry read ", why});
  endtask

  // A REGISTER_ACK whose ack_valid comes three clocks on, and a time load whose time_jump comes
  // offset clocks after ack_valid. In the core ack_valid follows the record's s_rpt transfer by
  // three clocks and time_jump follows mpcp_load by one, so the load's own clock is offset + 2
  // clocks after the transfer.
  task automatic answer_and_load(logic [`KD_LINK_W-1:0] link, logic nack, logic [31:0] rx,
                                 logic [31:0] meas, int offset);
    int gap;
    fork
      begin
        repeat (3) @(posedge clk);
        send_ack(link, llid_of(link), nack, rx, meas);
      end
      begin
        repeat (offset + 2) @(posedge clk);
        time_load();
      end
    join
    repeat (2) @(posedge clk);
    gap = load_clock - ack_clock;
    if (gap != offset) case_fail($sformatf("time_jump %0d clocks after ack_valid", gap));
  endtask

  // DIRECTED CASES
  // RTT_MIN is 100 and RTT_MAX 900 in these cases, as the epoch stays 0.
  task automatic case_ranged(string name, logic [31:0] rx_offset, logic [31:0] rtt, bit from_end);
    begin_case(name, 4'd3, 5'd0, 16'h0);
    change_state(8'(LINK), `KD_ST_RANGING, AT_ONCE);
    place_window(1);
    mark();
    send_ack(8'(LINK), llid_of(8'(LINK)), 1'b0, (from_end ? win_end : win_start) + rx_offset, rtt);
    expect_ranged(8'(LINK), 16'(rtt));
    if (n_takes != 1) case_fail($sformatf("%0d REGISTER records, expected 1", n_takes));
  endtask

  // Every invalid REGISTER_ACK fails its attempt long before the time-out, and the last attempt
  // takes a valid one.
  task automatic case_ack_rejected();
    logic [`KD_LINK_W-1:0] link = 8'(LINK);
    begin_case("ack_rejected", 4'd15, 5'd0, 16'h0);
    change_state(link, `KD_ST_RANGING, AT_ONCE);
    for (int attempt = 1; attempt <= 8; attempt++) begin
      place_window(attempt);
      mark();
      case (attempt)
        1: send_ack(link, llid_of(link), 1'b0, win_start - 1, 99);
        2: send_ack(link, llid_of(link), 1'b0, win_end + 41, 500);
        3: send_ack(link, llid_of(link), 1'b0, win_start + 10, 99);
        4: send_ack(link, llid_of(link), 1'b0, win_end + 10, 901);
        5: send_ack(link, llid_of(link), 1'b0, win_start + 10, 32'hffff_fe16);
        6: send_ack(link, llid_of(link) + 1'b1, 1'b0, win_start + 410, 500);
        7: send_ack(link, llid_of(link), 1'b1, win_start + 410, 500);
        default: begin
          // an invalid REGISTER_ACK fails the attempt even when a valid one follows
          send_ack(link, llid_of(link), 1'b1, win_start + 410, 500);
          send_ack(link, llid_of(link), 1'b0, win_start + 410, 500);
        end
      endcase
      expect_retry(attempt + 1, now, 100, "invalid REGISTER_ACK");
      if (n_events != mark_events || n_ok != mark_ok)
        case_fail("invalid REGISTER_ACK completed ranging");
    end
    place_window(9);
    mark();
    send_ack(link, llid_of(link), 1'b0, win_end, 612);
    expect_ranged(link, 16'd612);
  endtask

  // A REGISTER_ACK before the placement and one for another link change nothing.
  task automatic case_ack_ignored();
    logic [`KD_LINK_W-1:0] link = 8'(LINK);
    begin_case("ack_ignored", 4'd0, 5'd0, 16'h0);
    change_state(link, `KD_ST_RANGING, AT_ONCE);
    await_count(K_RANGES, 1, 400, "ranging request");
    send_ack(link, llid_of(link), 1'b1, now + 250, 300);
    place_window(1);
    mark();
    send_ack(link + 1'b1, llid_of(link), 1'b1, win_start + 20, 301);
    repeat (20) @(posedge clk);
    send_ack(link, llid_of(link), 1'b0, win_start + 560, 640);
    expect_ranged(link, 16'd640);
  endtask

  // The first attempt times out once now passes E + MISS_TIMEOUT, and the second waits the
  // backoff (0x02e5 & 63 = 37 TQ). The second attempt freezes RX_TOLERANCE 40 and MISS_TIMEOUT
  // 300, so a REGISTER_ACK 30 TQ after E that arrives 4 TQ before E + 300 completes it although
  // both values are lowered after its REGISTER record was taken.
  task automatic case_timeout_and_frozen();
    logic [`KD_LINK_W-1:0] link = 8'(LINK);
    logic [31:0] expiry;
    begin_case("timeout_and_frozen", 4'd1, 5'd6, 16'h02e5);
    miss_timeout <= 16'd300;
    change_state(link, `KD_ST_RANGING, AT_ONCE);
    place_window(1);
    expiry = win_end + 300;
    expect_retry(2, expiry + 1 + 37, 32'(expiry - now) + 37 + 64, "time-out and backoff");
    await_count(K_RANGES, 2, 400, "ranging request of attempt 2");
    rx_tolerance <= 16'd10;
    miss_timeout <= 16'd50;
    place_window(2);
    while ($signed(now - (win_end + 296)) < 0) @(posedge clk);
    mark();
    send_ack(link, llid_of(link), 1'b0, win_end + 30, 777);
    expect_ranged(link, 16'd777);
  endtask

  // RX_TOLERANCE 10 frozen at the REGISTER record rejects a REGISTER_ACK 30 TQ after E, although
  // 40 is active when it arrives, and with no retry the link is given up.
  task automatic case_frozen_low_tolerance();
    logic [`KD_LINK_W-1:0] link = 8'(LINK);
    begin_case("frozen_low_tolerance", 4'd0, 5'd0, 16'h0);
    rx_tolerance <= 16'd10;
    change_state(link, `KD_ST_RANGING, AT_ONCE);
    await_count(K_RANGES, 1, 400, "ranging request");
    rx_tolerance <= 16'd40;
    place_window(1);
    mark();
    send_ack(link, llid_of(link), 1'b0, win_end + 30, 500);
    expect_give_up(link, 1, 100);
  endtask

  // A time load fails an attempt and ends a backoff of 65,535 TQ, and the link is given up after
  // 1 + RANGE_RETRIES attempts.
  task automatic case_load_in_backoff();
    logic [`KD_LINK_W-1:0] link = 8'(LINK);
    begin_case("load_in_backoff", 4'd1, 5'd16, 16'hffff);
    change_state(link, `KD_ST_RANGING, AT_ONCE);
    await_count(K_RANGES, 1, 400, "ranging request");
    time_load();
    repeat (30) @(posedge clk);
    if (n_offers != 1) case_fail("retry before the backoff ended");
    time_load();
    expect_retry(2, 32'(now), 64, "time load in the backoff");
    await_count(K_RANGES, 2, 400, "ranging request of attempt 2");
    mark();
    time_load();
    expect_give_up(link, 2, 100);
  endtask

  // The first attempt fails on a NACK and draws a backoff of 65,535 TQ. CTRL.ENABLE is cleared,
  // and a time load 45,298 TQ back ends the backoff while the bit is 0. The retry starts as soon as
  // the bit is set again, and its answer ranges the link.
  task automatic case_load_in_disabled_backoff();
    logic [`KD_LINK_W-1:0] link = 8'(LINK);
    begin_case("load_in_disabled_backoff", 4'd3, 5'd16, 16'hffff);
    jump_tq <= -32'd45299;
    change_state(link, `KD_ST_RANGING, AT_ONCE);
    place_window(1);
    send_ack(link, llid_of(link), 1'b1, win_start + 160, 250);
    repeat (10) @(posedge clk);
    ctrl_enable <= 1'b0;
    repeat (34) @(posedge clk);
    mark();
    time_load();
    expect_quiet(200, "while CTRL.ENABLE is 0");
    ctrl_enable <= 1'b1;
    expect_prompt_read("after a load while CTRL.ENABLE was 0");
    range_on_attempt(link, 2);
    if (n_takes != 2) case_fail($sformatf("%0d REGISTER records, expected 2", n_takes));
  endtask

  // As above with CTRL.ENABLE 1, but the port is busy from four clocks before the load to 40
  // clocks after it, and the load moves now 3 * 2^30 TQ on.
  task automatic case_load_in_busy_backoff();
    logic [`KD_LINK_W-1:0] link = 8'(LINK);
    begin_case("load_in_busy_backoff", 4'd3, 5'd16, 16'hffff);
    jump_tq <= 32'hc000_0000;
    change_state(link, `KD_ST_RANGING, AT_ONCE);
    place_window(1);
    send_ack(link, llid_of(link), 1'b1, win_start + 160, 250);
    repeat (10) @(posedge clk);
    port_free_pct <= 0;
    repeat (4) @(posedge clk);
    mark();
    time_load();
    expect_quiet(40, "while the port is busy");
    port_free_pct <= 100;
    expect_prompt_read("after a load while the port was busy");
    range_on_attempt(link, 2);
    if (n_takes != 2) case_fail($sformatf("%0d REGISTER records, expected 2", n_takes));
  endtask

  // A backoff of 255 TQ ends while CTRL.ENABLE is 0, and the bit stays 0 while now moves on by
  // 9 * 2^28 TQ, more than 2^31 TQ past the end. The retry starts as soon as the bit is set.
  task automatic case_long_disabled_backoff();
    logic [`KD_LINK_W-1:0] link = 8'(LINK);
    begin_case("long_disabled_backoff", 4'd3, 5'd16, 16'h00ff);
    change_state(link, `KD_ST_RANGING, AT_ONCE);
    place_window(1);
    send_ack(link, llid_of(link), 1'b1, win_start + 160, 250);
    repeat (3) @(posedge clk);
    ctrl_enable <= 1'b0;
    mark();
    repeat (300) @(posedge clk);
    for (int step = 0; step < 9; step++) begin
      skip_time(32'h1000_0000);
      repeat (4) @(posedge clk);
    end
    expect_quiet(20, "while CTRL.ENABLE is 0");
    ctrl_enable <= 1'b1;
    expect_prompt_read("after a backoff that ended more than 2^31 TQ before");
    range_on_attempt(link, 2);
    if (n_takes != 2) case_fail($sformatf("%0d REGISTER records, expected 2", n_takes));
  endtask

  // A NACK, and a load that moves now 45,298 TQ back with its time_jump offset clocks after
  // ack_valid. A load up to the third clock after the record's s_rpt transfer (offset 1) comes
  // first: it fails the attempt, the NACK is ignored and the backoff of 65,535 TQ holds the retry
  // until a second load ends it. A later load comes after the failure and ends the backoff that
  // follows. The second attempt's NACK then draws a backoff of its own that holds, and with
  // RANGE_RETRIES 2 a failure counted twice would give the link up before the third attempt.
  task automatic case_load_at_nack(int offset);
    logic [`KD_LINK_W-1:0] link = 8'(LINK);
    begin_case($sformatf("load_at_nack_%0d", offset), 4'd2, 5'd16, 16'hffff);
    jump_tq <= -32'd45299;
    change_state(link, `KD_ST_RANGING, AT_ONCE);
    place_window(1);
    mark();
    answer_and_load(link, 1'b1, win_start + 160, 250, offset);
    if (offset <= 1) begin
      expect_no_retry(300, "in the backoff of a load before the answer");
      time_load();
    end
    expect_read_after_load("after a load that ends the backoff");

    place_window(2);
    mark();
    send_ack(link, llid_of(link), 1'b1, win_start + 160, 250);
    expect_no_retry(300, "in the backoff of the second attempt");
    time_load();
    expect_read_after_load("after a load in the second backoff");

    range_on_attempt(link, 3);
    if (n_takes != 3) case_fail($sformatf("%0d REGISTER records, expected 3", n_takes));
  endtask

  // The first attempt times out, and a load that moves now 5,000 TQ back comes in the clock in
  // which now is E + MISS_TIMEOUT + 1 + offset. From offset 0 the attempt has already failed, so
  // the load ends the backoff that follows. At offset -1 the load fails the attempt itself and
  // the usual backoff holds the retry until a second load.
  task automatic case_load_at_timeout(int offset);
    logic [`KD_LINK_W-1:0] link = 8'(LINK);
    logic [31:0] expiry;
    begin_case($sformatf("load_at_timeout_%0d", offset), 4'd1, 5'd16, 16'hffff);
    jump_tq <= -32'd5001;
    change_state(link, `KD_ST_RANGING, AT_ONCE);
    place_window(1);
    expiry = win_end + 400;
    mark();
    while (now != expiry + 32'(offset)) @(posedge clk);
    time_load();
    repeat (2) @(posedge clk);
    if (load_now != expiry + 1 + 32'(offset)) begin
      case_fail($sformatf("load at now %0d, expected %0d", load_now, expiry + 1 + 32'(offset)));
    end
    if (offset < 0) begin
      expect_no_retry(300, "in the backoff of a load before the time-out");
      time_load();
    end
    expect_read_after_load("after a load that ends the backoff");
    range_on_attempt(link, 2);
    if (n_takes != 2) case_fail($sformatf("%0d REGISTER records, expected 2", n_takes));
  endtask

  // As load_at_nack with a valid REGISTER_ACK (m 250) while CTRL.ENABLE is 0. A load that comes
  // after the answer leaves the attempt waiting for the bit, and the link is ranged with RTT 250
  // once it is set. A load that comes first fails the attempt and the answer is ignored.
  task automatic case_load_at_valid_ack(int offset);
    logic [`KD_LINK_W-1:0] link = 8'(LINK);
    begin_case($sformatf("load_at_valid_ack_%0d", offset), 4'd1, 5'd16, 16'hffff);
    jump_tq <= -32'd45299;
    change_state(link, `KD_ST_RANGING, AT_ONCE);
    place_window(1);
    mark();
    ctrl_enable <= 1'b0;
    answer_and_load(link, 1'b0, win_start + 160, 250, offset);
    repeat (20) @(posedge clk);
    ctrl_enable <= 1'b1;
    if (offset >= 2) begin
      expect_ranged(link, 16'd250);
    end else begin
      expect_no_retry(300, "in the backoff of a load before the answer");
      time_load();
      expect_read_after_load("after a load that ends the backoff");
      range_on_attempt(link, 2);
    end
    if (n_takes != (offset >= 2 ? 1 : 2)) case_fail($sformatf("%0d REGISTER records", n_takes));
  endtask

  // A valid REGISTER_ACK waits for CTRL.ENABLE while now passes E + MISS_TIMEOUT, and a load then
  // comes. The attempt has not failed, so the link is ranged once the bit is set.
  task automatic case_load_after_held_answer();
    logic [`KD_LINK_W-1:0] link = 8'(LINK);
    logic [31:0] expiry;
    begin_case("load_after_held_answer", 4'd1, 5'd16, 16'hffff);
    jump_tq <= -32'd45299;
    change_state(link, `KD_ST_RANGING, AT_ONCE);
    place_window(1);
    expiry = win_end + 400;
    mark();
    ctrl_enable <= 1'b0;
    send_ack(link, llid_of(link), 1'b0, win_start + 160, 250);
    while ($signed(now - expiry) <= 10) @(posedge clk);
    time_load();
    repeat (20) @(posedge clk);
    ctrl_enable <= 1'b1;
    expect_ranged(link, 16'd250);
    if (n_takes != 1) case_fail($sformatf("%0d REGISTER records, expected 1", n_takes));
  endtask

  task automatic case_retries_max();
    logic [`KD_LINK_W-1:0] link = 8'(LINK);
    begin_case("retries_max", 4'd15, 5'd0, 16'h0);
    change_state(link, `KD_ST_RANGING, AT_ONCE);
    for (int attempt = 1; attempt <= 16; attempt++) begin
      await_count(K_RANGES, attempt, 400, $sformatf("ranging request of attempt %0d", attempt));
      if (attempt == 16) mark();
      time_load();
    end
    expect_give_up(link, 16, 100);
  endtask

  // No DEREGISTER starts while CTRL.ENABLE is 0, and it leaves once the bit is set again.
  task automatic case_disabled_give_up();
    logic [`KD_LINK_W-1:0] link = 8'(LINK);
    begin_case("disabled_give_up", 4'd0, 5'd0, 16'h0);
    change_state(link, `KD_ST_RANGING, AT_ONCE);
    await_count(K_RANGES, 1, 400, "ranging request");
    mark();
    ctrl_enable <= 1'b0;
    time_load();
    repeat (60) @(posedge clk);
    if (n_deregs != 0 || n_events != mark_events) case_fail("give-up while CTRL.ENABLE is 0");
    ctrl_enable <= 1'b1;
    expect_give_up(link, 1, 100);
  endtask

  // A valid REGISTER_ACK judged while CTRL.ENABLE is 0 completes ranging once the bit is set,
  // and an invalid one that follows it while the unit waits does not undo it.
  task automatic case_ranged_after_disable();
    logic [`KD_LINK_W-1:0] link = 8'(LINK);
    begin_case("ranged_after_disable", 4'd0, 5'd0, 16'h0);
    change_state(link, `KD_ST_RANGING, AT_ONCE);
    place_window(1);
    mark();
    ctrl_enable <= 1'b0;
    send_ack(link, llid_of(link), 1'b0, win_start + 160, 250);
    repeat (10) @(posedge clk);
    send_ack(link, llid_of(link), 1'b1, win_start + 170, 260);
    repeat (20) @(posedge clk);
    ctrl_enable <= 1'b1;
    expect_ranged(link, 16'd250);
  endtask

  // The link leaves RANGING (a commit disables it) at one step of an attempt. The ranging unit
  // then makes no further record, state write, event or count for it, and a REGISTER_ACK for it
  // is ignored.
  task automatic case_leave_ranging(string step);
    logic [`KD_LINK_W-1:0] link = 8'(LINK);
    begin_case({"leave_in_", step}, step == "dereg_wait" || step == "deregister" ? 4'd0 : 4'd1,
               5'd16, 16'hffff);
    if (step == "start") port_free_pct <= 0;
    change_state(link, `KD_ST_RANGING, AT_ONCE);
    case (step)
      "start": begin
        repeat (10) @(posedge clk);
        mark();
        change_state(link, `KD_ST_DRAINING, AT_ONCE);
        port_free_pct <= 100;
      end
      "onu_read": begin
        mark();
        change_state(link, `KD_ST_DRAINING, AT_ONU_READ);
        await_count(K_CHANGES, 1, 100, "ONU read");
      end
      "wait": begin
        place_window(1);
        mark();
        change_state(link, `KD_ST_DRAINING, AT_ONCE);
        send_ack(link, llid_of(link), 1'b0, win_start + 160, 250);
      end
      "dyn_write": begin
        place_window(1);
        change_state(link, `KD_ST_DRAINING, AT_DYN_WRITE);
        send_ack(link, llid_of(link), 1'b0, win_start + 160, 250);
        await_count(K_CHANGES, 1, 100, "dynamic word write");
        mark();
      end
      "backoff": begin
        await_count(K_RANGES, 1, 400, "ranging request");
        time_load();
        repeat (10) @(posedge clk);
        mark();
        change_state(link, `KD_ST_DRAINING, AT_ONCE);
        time_load();
      end
      "dereg_wait": begin
        await_count(K_RANGES, 1, 400, "ranging request");
        ctrl_enable <= 1'b0;
        time_load();
        repeat (10) @(posedge clk);
        mark();
        change_state(link, `KD_ST_DRAINING, AT_ONCE);
        ctrl_enable <= 1'b1;
      end
      default: begin
        change_state(link, `KD_ST_DRAINING, AT_DEREGISTER);
        await_count(K_RANGES, 1, 400, "ranging request");
        time_load();
        await_count(K_CHANGES, 1, 100, "DEREGISTER record");
        mark();
      end
    endcase
    expect_quiet(150, "for a link that left RANGING");
    if (link_state[link] != `KD_ST_DRAINING) case_fail("link left DRAINING");
  endtask

  // The dynamic RAM is busy for 12 clocks when link 5's RTT write comes, and the port takes the
  // next request as soon as the write has gone, so the write's answer comes after link 6, which
  // waits in RANGING, could have been started. Link 6 must still be ranged with its own LLID and
  // ONU, which the grant and context port checks compare.
  task automatic case_late_write_answer();
    logic [`KD_LINK_W-1:0] link = 8'(LINK);
    begin_case("late_write_answer", 4'd0, 5'd0, 16'h0);
    write_go_wait <= 12;
    port_ready_pct <= 100;
    change_state(link, `KD_ST_RANGING, AT_ONCE);
    change_state(link + 1'b1, `KD_ST_RANGING, AT_ONCE);
    place_window(1);
    mark();
    send_ack(link, llid_of(link), 1'b0, win_start + 430, 517);
    expect_ranged(link, 16'd517);
    place_window(2);
    if (offer_link != link + 1'b1) case_fail("REGISTER record of link 6 missing");
    mark();
    send_ack(link + 1'b1, llid_of(link + 1'b1), 1'b0, win_start + 320, 400);
    expect_ranged(link + 1'b1, 16'd400);
  endtask

  // A time load moves now 100 TQ on and fails the first attempt. The ONU's answer to the first
  // window then arrives while the retry's window is placed, once before that window's start and
  // once inside it, both with m in range. Neither answers the retry's window, so both are
  // ignored, and the retry's own answer ranges the link.
  task automatic case_stale_ack();
    logic [`KD_LINK_W-1:0] link = 8'(LINK);
    logic [31:0] first_stamp;
    begin_case("stale_ack", 4'd3, 5'd0, 16'h0);
    jump_tq <= 100;
    change_state(link, `KD_ST_RANGING, AT_ONCE);
    place_window(1);
    first_stamp = win_start - 100;
    time_load();
    place_window(2);
    mark();
    send_ack(link, llid_of(link), 1'b0, win_start - 1, win_start - 1 - first_stamp);
    send_ack(link, llid_of(link), 1'b0, win_start + 50, win_start + 50 - first_stamp);
    expect_quiet(60, "for an answer to an earlier window");
    send_ack(link, llid_of(link), 1'b0, win_start + 200, 300);
    expect_ranged(link, 16'd300);
    if (n_takes != 2) case_fail($sformatf("%0d REGISTER records, expected 2", n_takes));
  endtask

  // A time load puts the window's transmit interval [S - RTT_MIN, E - RTT_MIN] across the wrap
  // of the time base. REGISTER_ACKs that would be valid but carry a timestamp 1 TQ outside
  // either end are ignored, and one stamped at E - RTT_MIN ranges the link.
  task automatic case_ack_stamp_edges();
    logic [`KD_LINK_W-1:0] link = 8'(LINK);
    begin_case("ack_stamp_edges", 4'd0, 5'd0, 16'h0);
    jump_tq <= -32'd500 - now;
    time_load();
    change_state(link, `KD_ST_RANGING, AT_ONCE);
    place_window(1);
    if (win_end - 100 >= win_start - 100) case_fail("transmit interval does not hold the wrap");
    mark();
    send_ack(link, llid_of(link), 1'b0, win_start + 9, 110);
    send_ack(link, llid_of(link), 1'b0, win_end + 40, 139);
    expect_quiet(60, "for a timestamp outside the transmit interval");
    send_ack(link, llid_of(link), 1'b0, win_end + 40, 140);
    expect_ranged(link, 16'd140);
  endtask

  // QUARANTINED links 3, 4 and 6 hold a request, a token and a re-poll, link 9 holds none and
  // link 12 is RANGING. Link 9 is served first, then each other link once
  // it is free to go, lowest index first.
  task automatic case_rerange();
    begin_case("rerange", 4'd0, 5'd0, 16'h0);
    ctrl_enable <= 1'b0;
    busy_vec[3] <= 1'b1;
    await_vec[4] <= 1'b1;
    pending_vec[6] <= 1'b1;
    change_state(8'd3, `KD_ST_QUARANTINED, AT_ONCE);
    change_state(8'd4, `KD_ST_QUARANTINED, AT_ONCE);
    change_state(8'd6, `KD_ST_QUARANTINED, AT_ONCE);
    change_state(8'd9, `KD_ST_QUARANTINED, AT_ONCE);
    change_state(8'd12, `KD_ST_RANGING, AT_ONCE);
    mark();
    ctrl_enable <= 1'b1;
    await_count(K_WRITES, mark_writes + 1, 50, "reranging state write");
    if (write_link != 9 || write_to != `KD_ST_RANGING) case_fail("link 9 not reranged first");
    place_window(1);
    if (offer_link != 9) case_fail("REGISTER record of link 9 missing");
    mark();
    busy_vec[3] <= 1'b0;
    send_ack(8'd9, llid_of(8'd9), 1'b0, win_start + 330, 421);
    expect_ranged(8'd9, 16'd421);
    await_count(K_WRITES, mark_writes + 2, 50, "reranging state write of link 3");
    if (write_link != 3 || write_to != `KD_ST_RANGING) case_fail("link 3 not reranged next");
    await_count(K_RANGES, 2, 400, "ranging request of link 3");
    if (offer_link != 3) case_fail("REGISTER record of link 3 missing");
    mark();
    time_load();
    expect_give_up(8'd3, 2, 100);

    await_count(K_OFFERS, 3, 100, "REGISTER record of link 12");
    if (offer_link != 12) case_fail($sformatf("link %0d served before link 12", offer_link));
    pending_vec[6] <= 1'b0;
    await_vec[4]   <= 1'b0;
    await_count(K_RANGES, 3, 400, "ranging request of link 12");
    mark();
    time_load();
    expect_give_up(8'd12, 3, 100);
    await_count(K_WRITES, mark_writes + 2, 100, "reranging state write of link 4");
    if (write_link != 4 || write_to != `KD_ST_RANGING)
      case_fail("link 4 not reranged after link 12");
  endtask

  // An enable pulse of one clock lets the unit take a QUARANTINED link, which must not be
  // moved to RANGING once CTRL.ENABLE is 0 again.
  task automatic case_rerange_enable_pulse();
    begin_case("rerange_enable_pulse", 4'd0, 5'd0, 16'h0);
    ctrl_enable <= 1'b0;
    change_state(8'd9, `KD_ST_QUARANTINED, AT_ONCE);
    repeat (4) @(posedge clk);
    mark();
    ctrl_enable <= 1'b1;
    @(posedge clk);
    ctrl_enable <= 1'b0;
    expect_quiet(40, "while CTRL.ENABLE is 0");
    ctrl_enable <= 1'b1;
    await_count(K_WRITES, mark_writes + 1, 50, "reranging state write");
    if (write_link != 9 || write_to != `KD_ST_RANGING) case_fail("link 9 not reranged");
  endtask

  int seed;

  initial begin
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1;
    while (n_ranges < ATTEMPTS && errors < 10) @(posedge clk);
    $display("clocks %0d, REGISTER records %0d, ranging requests %0d, commits %0d", clocks,
             n_registers, n_ranges, n_commits);
    $display("ONU words read again after the take %0d, before the offer %0d", n_rereads,
             n_early_rereads);
    $display("commits in a take clock %0d, clocks a commit was held %0d", n_take_commits,
             n_deferred);
    if (n_rereads == 0) fail("no commit landed while a REGISTER record waited");
    if (n_early_rereads == 0) fail("no commit overtook an ONU read before the offer");
    if (n_take_commits == 0) fail("no commit in the clock of a take");
    if (n_deferred == 0) fail("no commit was held");

    directed = 1;
    commit_permille = 0;
    stall_pct = 0;
    ready_pct = 60;
    jump_after_range = 0;
    case_ranged("ranged", 430, 517, 0);
    case_ranged("ack_at_start_rtt_min", 0, 100, 0);
    case_ranged("ack_at_end_rtt_max", 40, 900, 1);
    case_ack_rejected();
    case_ack_ignored();
    case_timeout_and_frozen();
    case_frozen_low_tolerance();
    case_load_in_backoff();
    case_load_in_disabled_backoff();
    case_load_in_busy_backoff();
    case_long_disabled_backoff();
    for (int offset = -2; offset <= 6; offset++) case_load_at_nack(offset);
    for (int offset = -1; offset <= 2; offset++) case_load_at_timeout(offset);
    for (int offset = -2; offset <= 6; offset++) case_load_at_valid_ack(offset);
    case_load_after_held_answer();
    case_retries_max();
    case_disabled_give_up();
    case_ranged_after_disable();
    case_leave_ranging("start");
    case_leave_ranging("onu_read");
    case_leave_ranging("wait");
    case_leave_ranging("dyn_write");
    case_leave_ranging("backoff");
    case_leave_ranging("dereg_wait");
    case_leave_ranging("deregister");
    case_rerange();
    case_rerange_enable_pulse();
    case_late_write_answer();
    case_stale_ack();
    case_ack_stamp_edges();
    $display("directed cases done at clock %0d", clocks);
    finish_unit("kd_disc_range_unit");
  end

endmodule
