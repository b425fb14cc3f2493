// Unit testbench of kd_disc_range against the values a ranging attempt must freeze at its REGISTER record.
`include "kd_defs.vh"

/* verilator lint_off UNUSEDSIGNAL */

module kd_disc_range_tb;

  localparam int NLINK = `KD_NLINK;
  localparam int LINK = 5;
  localparam logic [`KD_ONU_W-1:0] ONU = 7'd37;
  localparam logic [`KD_LLID_W-1:0] LLID = 15'h105;
  localparam int ATTEMPTS = 4000;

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

  kd_disc_range #(
      .NLINK(NLINK)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .now           (now),
      .time_jump     (time_jump),
      .commit_swap   (commit_swap),
      .ctrl_enable   (1'b1),
      .random        (16'h0000),
      .rtt_min       (rtt_min_of(epoch)),
      .rtt_max       (rtt_max_of(epoch)),
      .rx_tolerance  (16'd40),
      .miss_timeout  (16'd400),
      .range_retries (4'd3),
      .backoff_log2  (5'd0),
      .st_vec        (st_vec),
      .await_vec     ({NLINK{1'b0}}),
      .busy_vec      ({NLINK{1'b0}}),
      .pending_vec   ({NLINK{1'b0}}),
      .ack_valid     (1'b0),
      .ack_link      ('0),
      .ack_llid      ('0),
      .ack_nack      (1'b0),
      .ack_rx        ('0),
      .ack_meas      ('0),
      .port_free     (port_free),
      .uses_port     (uses_port),
      .swap_defer    (swap_defer),
      .grant_valid   (grant_valid),
      .grant_ready   (grant_ready),
      .grant_data    (grant_data),
      .pw_valid      (1'b0),
      .pw_data       ('0),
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
      .evt_ready     (1'b1),
      .evt_data      (evt_data),
      .range_ok      (range_ok),
      .range_fail    (range_fail)
  );

  initial clk = 0;
  always #5 clk = ~clk;

  `include "kd_unit_util.svh"

  // The link under test stays RANGING, so the unit ranges it again after every give-up.
  always_comb begin
    st_vec = '0;
    st_vec[LINK*`KD_ST_W+:`KD_ST_W] = `KD_ST_RANGING;
  end

  // STIMULUS KNOBS
  int ready_pct = 30;  // grant ready in a clock while no long stall runs
  int stall_pct = 20;  // chance that an offered REGISTER meets a long stall
  int commit_permille = 30;  // chance per clock that software asks for a commit
  int swap_pct = 60;  // chance per clock that a pending commit reaches its boundary

  // CONTEXT PORT MODEL
  // One request at a time. The bank of an ONU read is picked one to four clocks after
  // the grant, in the epoch of that clock, and the word returns two clocks later.
  bit read_open;
  bit read_picked;
  int read_wait;
  int answer_wait;
  logic [`KD_TGT_W-1:0] read_tgt;
  logic [`KD_LINK_W-1:0] read_index;
  logic [`KD_AUX_DW-1:0] read_word;

  always @(posedge clk) begin
    aux_rvalid <= 1'b0;
    if (!rst_n) begin
      read_open <= 0;
      aux_ready <= 1'b0;
    end else begin
      if (aux_valid && aux_ready) begin
        aux_ready <= 1'b0;
        if (!aux_write) begin
          read_open <= 1;
          read_picked <= 0;
          read_wait <= $urandom_range(4, 1);
          read_tgt <= aux_tgt;
          read_index <= aux_index;
        end
      end else if (!read_open) begin
        aux_ready <= $urandom_range(99, 0) < 70;
      end

      if (read_open && !read_picked) begin
        if (read_wait > 1) begin
          read_wait <= read_wait - 1;
        end else begin
          read_picked <= 1;
          answer_wait <= 2;
          read_word   <= '0;
          if (read_tgt == `KD_TGT_ONU) begin
            read_word[`KD_OP_W-1:0] <= onu_word_of(epoch);
            if (read_index != {1'b0, ONU}) fail($sformatf("ONU read of entry %0d", read_index));
          end else begin
            read_word[`KD_LC_LLID] <= LLID;
            read_word[`KD_LC_ONU]  <= ONU;
          end
        end
      end

      if (read_open && read_picked) begin
        if (answer_wait > 1) begin
          answer_wait <= answer_wait - 1;
        end else begin
          read_open  <= 0;
          aux_rvalid <= 1'b1;
          aux_rdata  <= read_word;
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
    end else begin
      clocks <= clocks + 1;
      now <= now + 1;
      port_free <= $urandom_range(99, 0) < 80;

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
        if (grant_data[`KD_GR_LINK] != 8'(LINK) || grant_data[`KD_GR_LLID] != LLID ||
            grant_data[`KD_GR_ONU] != ONU) begin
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
        jump_in <= $urandom_range(6, 2);
      end

      // A time load fails the attempt once its ranging request is out
      time_jump <= 1'b0;
      if (jump_in > 0) begin
        jump_in <= jump_in - 1;
        if (jump_in == 1) time_jump <= 1'b1;
      end

      if (evt_valid && evt_data[31:28] != `KD_EVC_RANGE_FAIL) fail("event other than RANGE_FAIL");
      if (st_wr_valid && (st_wr_link != 8'(LINK) || st_wr_to != `KD_ST_FREE)) begin
        fail("state write other than the give-up of the link");
      end
    end
  end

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
    finish_unit("kd_disc_range_unit");
  end

endmodule
