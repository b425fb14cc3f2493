`include "kd_defs.vh"

module kd_disc_range_chk (
    input wire clk,
    input wire rst_n,

    input wire time_jump,
    input wire ctrl_enable,
    input wire port_free,
    input wire link_ranging,
    input wire failed,
    input wire backoff
);

  // TRACKERS
  // The flag is cleared in reset and set only after it, so the load it holds never lies before
  // the last reset. The failed state's clock comes after the attempt has failed, so a load in it
  // counts as one in the backoff.
  reg load_in_backoff_reg;

  always @(posedge clk) begin
    if (!rst_n || !(failed || backoff)) begin
      load_in_backoff_reg <= 1'b0;
    end else if (time_jump) begin
      load_in_backoff_reg <= 1'b1;
    end
  end

  wire retry_free = link_ranging && ctrl_enable && port_free;

  // BACKOFF
  // A load during a backoff, or in the failed clock before it, ends it, also when CTRL.ENABLE or
  // the port holds the retry back
  a_load_ends_backoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      backoff && (time_jump || load_in_backoff_reg) && retry_free |=> !backoff);

  // COVER
  c_load_in_failed_clock :
  cover property (@(posedge clk) disable iff (!rst_n) failed && time_jump);
  c_load_in_held_backoff :
  cover property (@(posedge clk) disable iff (!rst_n)
      backoff && time_jump && !(ctrl_enable && port_free));
  c_retry_after_held_load :
  cover property (@(posedge clk) disable iff (!rst_n)
      backoff && load_in_backoff_reg && !time_jump && retry_free);

endmodule

bind kd_disc_range kd_disc_range_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .time_jump   (time_jump),
    .ctrl_enable (ctrl_enable),
    .port_free   (port_free),
    .link_ranging(link_ranging),
    .failed      (rng_state_reg == RS_FAILED),
    .backoff     (rng_state_reg == RS_BACKOFF)
);
