// Round-robin pick of the first set request after the last link taken.
`include "kd_defs.vh"

module kd_rr_pick #(
    parameter NLINK = `KD_NLINK
) (
    input  wire [     NLINK-1:0] request,
    input  wire [`KD_LINK_W-1:0] last,
    output wire                  found,
    output wire [`KD_LINK_W-1:0] link
);

  localparam NPAD = 1 << `KD_LINK_W;
  localparam GROUP = 16;
  localparam NGROUP = NPAD / GROUP;

  function [3:0] first16;
    input [GROUP-1:0] bits;
    integer i;
    begin
      first16 = 4'd0;
      for (i = GROUP - 1; i >= 0; i = i - 1) begin
        if (bits[i]) begin
          first16 = i[3:0];
        end
      end
    end
  endfunction

  wire [  NPAD-1:0] request_pad;
  wire [  NPAD-1:0] above_last;
  wire [  NPAD-1:0] upper;
  wire [  NPAD-1:0] search;
  wire [NGROUP-1:0] group_any;
  wire [       3:0] group_first;
  wire [ GROUP-1:0] group_bits;
  wire [       3:0] bit_first;

  generate
    if (NLINK < NPAD) begin : g_pad
      assign request_pad = {{(NPAD - NLINK) {1'b0}}, request};
    end else begin : g_nopad
      assign request_pad = request;
    end
  endgenerate

  // Links above the last one taken come first, and the search wraps when none is set.
  genvar b;
  generate
    assign above_last[0] = 1'b0;
    for (b = 1; b < NPAD; b = b + 1) begin : g_above
      assign above_last[b] = (b > last);
    end
    for (b = 0; b < NGROUP; b = b + 1) begin : g_group
      assign group_any[b] = |search[b*GROUP+:GROUP];
    end
  endgenerate

  assign upper       = request_pad & above_last;
  assign search      = (|upper) ? upper : request_pad;
  assign group_first = first16(group_any);
  assign group_bits  = search[group_first*GROUP+:GROUP];
  assign bit_first   = first16(group_bits);

  assign found       = |group_any;
  assign link        = {group_first, bit_first};

endmodule
