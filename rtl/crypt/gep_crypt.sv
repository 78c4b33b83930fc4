// Downstream encryption

module gep_crypt
  import gep_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT,
    parameter type cfg_req_t = gep_cfg_req_t,
    parameter type cfg_rsp_t = gep_cfg_rsp_t,
    parameter type tx_meta_t = gep_tx_meta_t,
    parameter type rx_meta_t = gep_rs_rx_meta_t
) (
    input  logic     clk,
    input  logic     rst_n,
    input  gep_now_t now,
    output logic     init_done,

    input  cfg_req_t     cfg_req,
    output cfg_rsp_t     cfg_rsp,
    output gep_cnt_evt_t cnt_evt,
    output logic         irq_crypt,

    // OLT transmit
    input  gep_llid_msg_t ann,
    input  gep_xgmii_t    tx_in,
    input  tx_meta_t      tx_in_meta,
    output gep_xgmii_t    tx_out,
    output tx_meta_t      tx_out_meta,
    output logic          any_enabled,
    input  gep_llid_msg_t retire,
    output gep_llid_msg_t retire_ack,

    // ONU receive
    input  gep_xgmii_t rx_in,
    input  rx_meta_t   rx_in_meta,
    output gep_xgmii_t rx_out,
    output rx_meta_t   rx_out_meta,
    output logic       decrypt_en,
    input  logic       registered
);

  // Delay the transmit words
  gep_xgmii_t tx_word[CRYPT_TX_LATENCY];
  tx_meta_t   tx_meta[CRYPT_TX_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < CRYPT_TX_LATENCY; stage++) begin
        tx_word[stage] <= XGMII_IDLE_WORD;
        tx_meta[stage] <= '0;
      end
    end else begin
      tx_word[0] <= tx_in;
      tx_meta[0] <= tx_in_meta;
      for (int stage = 1; stage < CRYPT_TX_LATENCY; stage++) begin
        tx_word[stage] <= tx_word[stage-1];
        tx_meta[stage] <= tx_meta[stage-1];
      end
    end
  end

  always_comb begin
    tx_out            = tx_word[CRYPT_TX_LATENCY-1];
    tx_out_meta       = tx_meta[CRYPT_TX_LATENCY-1];
    tx_out_meta.pre45 = PRE45_CLEAR;
  end

  // Delay the receive words
  gep_xgmii_t rx_word[CRYPT_RX_DELAY];
  rx_meta_t   rx_meta[CRYPT_RX_DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < CRYPT_RX_DELAY; stage++) begin
        rx_word[stage] <= XGMII_IDLE_WORD;
        rx_meta[stage] <= '0;
      end
    end else begin
      rx_word[0] <= rx_in;
      rx_meta[0] <= rx_in_meta;
      for (int stage = 1; stage < CRYPT_RX_DELAY; stage++) begin
        rx_word[stage] <= rx_word[stage-1];
        rx_meta[stage] <= rx_meta[stage-1];
      end
    end
  end

  assign rx_out      = rx_word[CRYPT_RX_DELAY-1];
  assign rx_out_meta = rx_meta[CRYPT_RX_DELAY-1];

  // Refuse every configuration access
  logic cfg_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
      cfg_rsp   <= '0;
      cfg_done  <= 1'b0;
    end else begin
      init_done <= 1'b1;
      cfg_rsp   <= '0;
      if (!cfg_req.valid) cfg_done <= 1'b0;
      if (cfg_req.valid && (cfg_req.unit == GEP_U_CRYPT) && !cfg_done) begin
        cfg_rsp.ack <= 1'b1;
        cfg_rsp.err <= 1'b1;
        cfg_done    <= 1'b1;
      end
    end
  end

  assign cnt_evt     = '0;
  assign irq_crypt   = 1'b0;
  assign any_enabled = 1'b0;
  assign retire_ack  = retire;
  assign decrypt_en  = 1'b0;

  // Mark unused inputs
  logic unused_inputs;

  assign unused_inputs = ^{now, ann, registered, cfg_req, CFG.llids};

endmodule
