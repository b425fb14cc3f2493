`include "kd_defs.vh"

module kd_rpt_chk #(
    parameter NSLOT = 11
) (
    input wire clk,
    input wire rst_n,

    input wire                 s_rpt_tready,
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

    input wire [           NSLOT-1:0] slot_valid,
    input wire [NSLOT*`KD_LINK_W-1:0] slot_link
);

  // RESET
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_rpt_tready);

  a_ready_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !s_rpt_tready);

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

  // ONE REQUEST PER LINK
  function automatic bit repeated(input bit [NSLOT-1:0] valid,
                                  input bit [NSLOT*`KD_LINK_W-1:0] links);
    repeated = 1'b0;
    for (int i = 0; i < NSLOT; i++) begin
      for (int j = i + 1; j < NSLOT; j++) begin
        if (valid[i] && valid[j] &&
            links[i*`KD_LINK_W+:`KD_LINK_W] == links[j*`KD_LINK_W+:`KD_LINK_W]) begin
          repeated = 1'b1;
        end
      end
    end
  endfunction

  a_one_request_per_link :
  assert property (@(posedge clk) disable iff (!rst_n) !repeated(slot_valid, slot_link));

endmodule

bind kd_rpt kd_rpt_chk #(
    .NSLOT(NSLOT)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_rpt_tready(s_rpt_tready),
    .m_drec_valid(m_drec_valid),
    .m_drec_ready(m_drec_ready),
    .m_drec_data (m_drec_data),
    .m_req_valid (m_req_valid),
    .m_req_ready (m_req_ready),
    .m_req_data  (m_req_data),
    .evt_valid   (evt_valid),
    .evt_ready   (evt_ready),
    .evt_data    (evt_data),
    .front_read  (f1_valid_reg),
    .back_read   (back_lc_valid),
    .rd_ld_valid (rd_ld_valid),
    .wr_ld_valid (wr_ld_valid),
    .slot_valid  (slot_valid),
    .slot_link   (slot_link)
);
