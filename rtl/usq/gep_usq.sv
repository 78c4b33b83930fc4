// Upstream buffer

module gep_usq
  import gep_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT,
    parameter type cfg_req_t = gep_cfg_req_t,
    parameter type cfg_rsp_t = gep_cfg_rsp_t,
    parameter type rx_beat_t = gep_rx_beat_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic core_ready,
    output logic init_done,

    input  cfg_req_t     cfg_req,
    output cfg_rsp_t     cfg_rsp,
    output gep_cnt_evt_t cnt_evt,

    input rx_beat_t rx_beat,
    input logic     rx_valid,

    // Host egress
    output logic [31:0] m_axis_tdata,
    output logic [ 3:0] m_axis_tkeep,
    output logic        m_axis_tlast,
    output logic [15:0] m_axis_tuser,
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready
);

  // Pick the buffer for the build
  if (CFG.variant == GEP_OLT) begin : g_store
    gep_usq_store #(
        .CFG      (CFG),
        .cfg_req_t(cfg_req_t),
        .cfg_rsp_t(cfg_rsp_t),
        .rx_beat_t(rx_beat_t)
    ) u_store (
        .clk          (clk),
        .rst_n        (rst_n),
        .core_ready   (core_ready),
        .init_done    (init_done),
        .cfg_req      (cfg_req),
        .cfg_rsp      (cfg_rsp),
        .cnt_evt      (cnt_evt),
        .rx_beat      (rx_beat),
        .rx_valid     (rx_valid),
        .m_axis_tdata (m_axis_tdata),
        .m_axis_tkeep (m_axis_tkeep),
        .m_axis_tlast (m_axis_tlast),
        .m_axis_tuser (m_axis_tuser),
        .m_axis_tvalid(m_axis_tvalid),
        .m_axis_tready(m_axis_tready)
    );
  end else begin : g_cut
    gep_usq_cut #(
        .CFG      (CFG),
        .cfg_req_t(cfg_req_t),
        .cfg_rsp_t(cfg_rsp_t),
        .rx_beat_t(rx_beat_t)
    ) u_cut (
        .clk          (clk),
        .rst_n        (rst_n),
        .core_ready   (core_ready),
        .init_done    (init_done),
        .cfg_req      (cfg_req),
        .cfg_rsp      (cfg_rsp),
        .cnt_evt      (cnt_evt),
        .rx_beat      (rx_beat),
        .rx_valid     (rx_valid),
        .m_axis_tdata (m_axis_tdata),
        .m_axis_tkeep (m_axis_tkeep),
        .m_axis_tlast (m_axis_tlast),
        .m_axis_tuser (m_axis_tuser),
        .m_axis_tvalid(m_axis_tvalid),
        .m_axis_tready(m_axis_tready)
    );
  end

endmodule
