// Host registers, interrupts and indirect table access

module gep_host_regs
  import gep_pkg::*;
  import gep_host_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT
) (
    input logic clk,
    input logic rst_n,

    // Register access from the bridge
    input  logic        host_start,
    input  logic        host_write,
    input  logic [ 9:0] host_index,
    input  logic [31:0] host_wdata,
    input  logic [ 3:0] host_strb,
    output logic        host_ack,
    output logic [31:0] host_rdata,
    output logic        host_err,

    // Table access on the configuration bus
    output logic                    table_start,
    output logic [             3:0] table_unit,
    output logic [             3:0] table_id,
    output logic [            15:0] table_index,
    output logic                    table_write,
    output logic [TABLE_DATA_W-1:0] table_wdata,
    input  logic                    table_ack,
    input  logic [TABLE_DATA_W-1:0] table_rdata,
    input  logic                    table_err,

    // Counter table access
    output logic                  cnt_start,
    input  logic                  cnt_ack,
    input  logic                  cnt_err,
    input  logic [CNT_WORD_W-1:0] cnt_rdata,

    // Counter overflow FIFO
    input  logic [                   31:0] ovf_head,
    input  logic [$clog2(CNT_OVF_DEPTH):0] ovf_level,
    output logic                           ovf_pop,
    input  logic                           cnt_wrap,
    input  logic                           cnt_lost,

    // Counter events dropped at full unit FIFOs
    output logic                  evt_lost_read,
    input  logic [CNT_LOST_W-1:0] evt_lost_count,
    input  logic [ CFG_UNITS-1:0] evt_lost_units,
    input  logic                  evt_lost,

    // Interrupts
    input  gep_irq_t unit_irq,
    input  logic     crypt_irq,
    output logic     irq,

    // Receive queue
    input  logic                                  rxq_info_valid,
    input  gep_llid_t                             rxq_info_llid,
    input  logic      [          FRAME_LEN_W-1:0] rxq_info_length,
    input  logic      [$clog2(CFG.hostq_words):0] rxq_level_words,
    input  logic      [   $clog2(HOSTQ_FRAMES):0] rxq_level_frames,
    output logic                                  rxq_read,
    input  logic                                  rxq_read_ack,
    input  logic      [                     31:0] rxq_read_data,
    output logic                                  rxq_discard,
    input  logic                                  rxq_queued,
    input  logic                                  rxq_dropped,

    // Transmit queue
    output logic                                  txq_push,
    output logic      [                     31:0] txq_push_data,
    output logic                                  txq_send,
    output gep_llid_t                             txq_send_llid,
    output logic      [          FRAME_LEN_W-1:0] txq_send_length,
    output logic                                  txq_abort,
    input  logic      [$clog2(CFG.hostq_words):0] txq_free_words,
    input  logic      [$clog2(CFG.hostq_words):0] txq_open_words,
    input  logic                                  txq_frames_full,
    input  logic                                  txq_sent,

    // MDIO master
    output logic                    mdio_go,
    output logic [             1:0] mdio_op,
    output logic [             4:0] mdio_prtad,
    output logic [             4:0] mdio_devad,
    output logic [            15:0] mdio_wdata,
    output logic [MDC_PERIOD_W-1:0] mdio_period,
    input  logic                    mdio_busy,
    input  logic [            15:0] mdio_rdata,
    input  logic                    mdio_done
);

  localparam int unsigned TABLE_WORDS = TABLE_DATA_W / 32;
  localparam int unsigned TXQ_MAX_BYTES = MAX_FRAME_BYTES;

  // Expand byte strobes to a bit mask
  logic [31:0] mask;
  logic [31:0] wbits;

  assign mask  = {{8{host_strb[3]}}, {8{host_strb[2]}}, {8{host_strb[1]}}, {8{host_strb[0]}}};
  assign wbits = host_wdata & mask;

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [31:0] byte_mask);
    return (old_value & ~byte_mask) | (new_value & byte_mask);
  endfunction

  // Decode one access
  logic write_hit;
  logic read_hit;

  assign write_hit = host_start && host_write;
  assign read_hit  = host_start && !host_write;

  logic [  HOST_IRQ_W-1:0]       irq_status;
  logic [  HOST_IRQ_W-1:0]       irq_enable;
  logic [  HOST_IRQ_W-1:0]       irq_set;

  logic                          tbl_busy;
  logic                          tbl_err;
  logic                          tbl_dispatch;
  logic [             3:0]       tbl_unit;
  logic [             3:0]       tbl_table;
  logic                          tbl_write;
  logic [            15:0]       tbl_index;
  logic [ TABLE_WORDS-1:0][31:0] tbl_data;
  logic                          tbl_done;
  logic [            31:0]       tbl_ctrl_value;

  logic [             1:0]       mdio_op_q;
  logic [             4:0]       mdio_prtad_q;
  logic [             4:0]       mdio_devad_q;
  logic [            15:0]       mdio_data_q;
  logic [MDC_PERIOD_W-1:0]       mdio_period_q;
  logic [            31:0]       mdio_ctrl_value;

  assign tbl_ctrl_value  = {tbl_busy, 14'd0, tbl_write, 4'd0, tbl_table, 4'd0, tbl_unit};
  assign mdio_ctrl_value = {mdio_busy, 13'd0, mdio_op_q, 3'd0, mdio_prtad_q, 3'd0, mdio_devad_q};

  // Validate transmit requests
  logic [FRAME_LEN_W-1:0] send_length;
  logic [  FRAME_LEN_W:0] send_words;
  logic                   send_ok;

  assign send_length = wbits[FRAME_LEN_W-1:0];
  assign send_words = ({1'b0, send_length} + 13'd3) >> 2;
  assign send_ok     = !txq_frames_full && (send_length >= FRAME_LEN_W'(TXQ_MIN_BYTES))
                       && (send_length <= FRAME_LEN_W'(TXQ_MAX_BYTES))
                       && (32'(send_words) == 32'(txq_open_words));

  // Select read data and refuse writes
  logic [31:0] read_value;
  logic        known;
  logic        refused;

  always_comb begin
    read_value = '0;
    known      = 1'b1;
    refused    = 1'b0;
    case (host_index)
      REG_IRQ_STATUS: read_value = 32'(irq_status);
      REG_IRQ_ENABLE: read_value = 32'(irq_enable);
      REG_TBL_CTRL: begin
        read_value = tbl_ctrl_value;
        refused    = host_write && tbl_busy;
      end
      REG_TBL_INDEX: begin
        read_value = 32'(tbl_index);
        refused    = host_write && tbl_busy;
      end
      REG_TBL_STATUS: read_value = {30'd0, tbl_err, tbl_busy};
      REG_CNT_OVF: read_value = host_write ? 32'd0 : ovf_head;
      REG_CNT_OVF_LEVEL: read_value = 32'(ovf_level);
      REG_CNT_LOST: read_value = host_write ? 32'd0 : 32'({evt_lost_units, evt_lost_count});
      REG_RXQ_INFO: begin
        if (rxq_info_valid) read_value = {1'b1, rxq_info_llid, 4'd0, rxq_info_length};
      end
      REG_RXQ_DATA, REG_RXQ_CTRL: read_value = '0;
      REG_RXQ_LEVEL: read_value = {11'd0, 5'(rxq_level_frames), 5'd0, 11'(rxq_level_words)};
      REG_TXQ_DATA: refused = host_write && (txq_free_words == '0);
      REG_TXQ_SEND: refused = host_write && !send_ok;
      REG_TXQ_STATUS: read_value = {4'd0, 12'(txq_open_words), 5'd0, 11'(txq_free_words)};
      REG_MDIO_CTRL: read_value = mdio_ctrl_value;
      REG_MDIO_DATA: read_value = 32'(mdio_data_q);
      REG_MDIO_RDATA: read_value = 32'(mdio_rdata);
      REG_MDIO_STATUS: read_value = 32'(mdio_busy);
      REG_MDIO_DIV: read_value = 32'(mdio_period_q);
      default: begin
        if (host_index >= REG_TBL_DATA0 && host_index <= REG_TBL_DATA3) begin
          read_value = tbl_data[host_index[1:0]];
          refused    = host_write && tbl_busy;
        end else begin
          known = 1'b0;
        end
      end
    endcase
  end

  // Answer the bridge
  logic rxq_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_ack   <= 1'b0;
      host_rdata <= '0;
      host_err   <= 1'b0;
      rxq_wait   <= 1'b0;
    end else begin
      host_ack <= 1'b0;
      if (host_start) begin
        if (read_hit && known && host_index == REG_RXQ_DATA) begin
          rxq_wait <= 1'b1;
        end else begin
          host_ack   <= 1'b1;
          host_rdata <= host_write ? 32'd0 : read_value;
          host_err   <= !known || refused;
        end
      end
      if (rxq_wait && rxq_read_ack) begin
        rxq_wait   <= 1'b0;
        host_ack   <= 1'b1;
        host_rdata <= rxq_read_data;
        host_err   <= 1'b0;
      end
    end
  end

  // Side effects of reads and writes
  logic accept;

  assign accept          = write_hit && known && !refused;
  assign ovf_pop         = read_hit && (host_index == REG_CNT_OVF);
  assign evt_lost_read   = read_hit && (host_index == REG_CNT_LOST);
  assign rxq_read        = read_hit && (host_index == REG_RXQ_DATA);
  assign rxq_discard     = accept && (host_index == REG_RXQ_CTRL) && wbits[0];
  assign txq_push        = accept && (host_index == REG_TXQ_DATA);
  assign txq_push_data   = host_wdata;
  assign txq_send        = accept && (host_index == REG_TXQ_SEND);
  assign txq_abort       = write_hit && (host_index == REG_TXQ_SEND) && !send_ok;
  assign txq_send_llid   = wbits[16+:LLID_W];
  assign txq_send_length = send_length;
  assign mdio_go         = accept && (host_index == REG_MDIO_CTRL) && wbits[31] && !mdio_busy;
  assign mdio_op         = 2'(merge(mdio_ctrl_value, host_wdata, mask) >> 16);
  assign mdio_prtad      = 5'(merge(mdio_ctrl_value, host_wdata, mask) >> 8);
  assign mdio_devad      = 5'(merge(mdio_ctrl_value, host_wdata, mask));
  assign mdio_wdata      = mdio_data_q;
  assign mdio_period     = mdio_period_q;

  // Set and clear status bits, a new event winning over a clear
  always_comb begin
    irq_set                   = '0;
    irq_set[IRQ_W-1:0]        = unit_irq;
    irq_set[IRQ_CNT_WRAP]     = irq_set[IRQ_CNT_WRAP] | cnt_wrap;
    irq_set[IRQ_RXQ_READY]    = irq_set[IRQ_RXQ_READY] | rxq_queued;
    irq_set[IRQ_TXQ_DONE]     = irq_set[IRQ_TXQ_DONE] | txq_sent;
    irq_set[IRQ_MDIO_DONE]    = irq_set[IRQ_MDIO_DONE] | mdio_done;
    irq_set[IRQ_CNT_OVF_LOST] = cnt_lost;
    irq_set[IRQ_RXQ_DROP]     = rxq_dropped;
    irq_set[IRQ_TBL_DONE]     = tbl_done;
    irq_set[IRQ_CNT_EVT_LOST] = evt_lost;
    irq_set[IRQ_CRYPT]        = crypt_irq;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq        <= 1'b0;
    end else begin
      if (accept && host_index == REG_IRQ_STATUS) begin
        irq_status <= (irq_status & ~HOST_IRQ_W'(wbits)) | irq_set;
      end else begin
        irq_status <= irq_status | irq_set;
      end
      if (accept && host_index == REG_IRQ_ENABLE) begin
        irq_enable <= HOST_IRQ_W'(merge(32'(irq_enable), host_wdata, mask));
      end
      irq <= |(irq_status & irq_enable);
    end
  end

  // Hold the MDIO settings
  logic [31:0] div_merged;

  assign div_merged = merge(32'(mdio_period_q), host_wdata, mask);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mdio_op_q     <= '0;
      mdio_prtad_q  <= '0;
      mdio_devad_q  <= '0;
      mdio_data_q   <= '0;
      mdio_period_q <= MDC_MIN_PERIOD;
    end else if (accept) begin
      case (host_index)
        REG_MDIO_CTRL: begin
          mdio_op_q    <= mdio_op;
          mdio_prtad_q <= mdio_prtad;
          mdio_devad_q <= mdio_devad;
        end
        REG_MDIO_DATA: mdio_data_q <= 16'(merge(32'(mdio_data_q), host_wdata, mask));
        // Store at least the minimum so MDC never runs faster than 400 ns
        REG_MDIO_DIV: begin
          if (div_merged[31:MDC_PERIOD_W] != '0) mdio_period_q <= '1;
          else if (MDC_PERIOD_W'(div_merged) < MDC_MIN_PERIOD) mdio_period_q <= MDC_MIN_PERIOD;
          else mdio_period_q <= MDC_PERIOD_W'(div_merged);
        end
        default: ;
      endcase
    end
  end

  // Run indirect table accesses
  logic [31:0] ctrl_merged;

  logic unused_bits;

  assign ctrl_merged = merge(tbl_ctrl_value, host_wdata, mask);
  assign unused_bits = ^{wbits[15], ctrl_merged[31:17], ctrl_merged[15:12], ctrl_merged[7:4]};
  assign table_unit  = tbl_unit;
  assign table_id    = tbl_table;
  assign table_index = tbl_index;
  assign table_write = tbl_write;
  assign table_wdata = tbl_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_busy     <= 1'b0;
      tbl_err      <= 1'b0;
      tbl_dispatch <= 1'b0;
      tbl_unit     <= '0;
      tbl_table    <= '0;
      tbl_write    <= 1'b0;
      tbl_index    <= '0;
      tbl_data     <= '0;
      tbl_done     <= 1'b0;
      table_start  <= 1'b0;
      cnt_start    <= 1'b0;
    end else begin
      tbl_done     <= 1'b0;
      table_start  <= 1'b0;
      cnt_start    <= 1'b0;
      tbl_dispatch <= 1'b0;

      // Hold fields while busy
      if (accept) begin
        case (host_index)
          REG_TBL_CTRL: begin
            tbl_unit  <= ctrl_merged[3:0];
            tbl_table <= ctrl_merged[11:8];
            tbl_write <= ctrl_merged[16];
            if (wbits[31]) begin
              tbl_busy     <= 1'b1;
              tbl_err      <= 1'b0;
              tbl_dispatch <= 1'b1;
            end
          end
          REG_TBL_INDEX: tbl_index <= 16'(merge(32'(tbl_index), host_wdata, mask));
          default: begin
            if (host_index >= REG_TBL_DATA0 && host_index <= REG_TBL_DATA3) begin
              tbl_data[host_index[1:0]] <= merge(tbl_data[host_index[1:0]], host_wdata, mask);
            end
          end
        endcase
      end

      // Route to the counters, a unit, or fail at once
      if (tbl_dispatch) begin
        if (tbl_unit == 4'(GEP_U_HOST)) begin
          if (tbl_table == 4'd0) begin
            cnt_start <= 1'b1;
          end else begin
            tbl_busy <= 1'b0;
            tbl_err  <= 1'b1;
            tbl_done <= 1'b1;
          end
        end else if (!unit_present(CFG.variant, tbl_unit)) begin
          tbl_busy <= 1'b0;
          tbl_err  <= 1'b1;
          tbl_done <= 1'b1;
        end else begin
          table_start <= 1'b1;
        end
      end

      // Complete and load read data
      if (table_ack || cnt_ack) begin
        tbl_busy <= 1'b0;
        tbl_err  <= table_ack ? table_err : cnt_err;
        tbl_done <= 1'b1;
        if (!tbl_write && !(table_ack ? table_err : cnt_err)) begin
          tbl_data <= table_ack ? table_rdata : TABLE_DATA_W'(cnt_rdata);
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) host_start |-> !rxq_wait);
  a_table_ack_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) table_ack || cnt_ack |-> tbl_busy);
  a_not_both_acks :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(table_ack && cnt_ack));
  a_rxq_ack_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rxq_read_ack |-> rxq_wait);
`endif

endmodule
