// Receive source select

module gep_rs_rx_select
  import gep_pkg::*;
#(
    parameter bit GMII = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic core_ready,

    // GMII receive
    input logic       gmii_rx_clk,
    input logic       gmii_rx_rst_n,
    input logic [7:0] gmii_rxd,
    input logic       gmii_rx_dv,
    input logic       gmii_rx_er,

    input gep_xgmii_t  xgmii_rx,
    input gep_rx_sel_t rx_sel,

    // Select stage
    output gep_xgmii_t       sel_word,
    output logic             sel_valid,
    output gep_rate_e        sel_rate,
    output logic             path_change,
    output logic             cut,
    output logic       [2:0] false_carrier,
    output gep_rate_e        path,
    output logic             gmii_in_reset
);

  localparam gep_xgmii_t CUT_WORD = '{data: {{3{XGMII_IDLE}}, XGMII_ERROR}, ctrl: 4'hf};

  typedef struct packed {
    gep_xgmii_t word;
    logic [2:0] false_carrier;
  } gmii_word_t;

  // Register the XGMII pins

  gep_xgmii_t xgmii_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) xgmii_q <= XGMII_IDLE_WORD;
    else xgmii_q <= xgmii_rx;
  end

  if (GMII) begin : g_gmii
    // Hold the GMII side in reset until the core has been ready for two edges
    logic       gmii_hold_n;
    logic       gmii_side_rst_n;
    logic       gmii_up;
    logic       gmii_up_q;
    logic       reset_arrival;
    logic       pack_valid;
    gmii_word_t pack_word;
    logic       fifo_full;
    logic       fifo_drop;
    logic       fifo_valid;
    gmii_word_t fifo_word;

    assign gmii_hold_n = gmii_rx_rst_n & rst_n;

    gep_sync u_ready_at_gmii (
        .clk  (gmii_rx_clk),
        .rst_n(gmii_hold_n),
        .d    (core_ready),
        .q    (gmii_side_rst_n)
    );

    gep_rst_sync u_gmii_rst_at_core (
        .clk      (clk),
        .rst_in_n (gmii_side_rst_n),
        .rst_out_n(gmii_up)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) gmii_up_q <= 1'b0;
      else gmii_up_q <= gmii_up;
    end

    assign reset_arrival = gmii_up_q && !gmii_up;
    assign gmii_in_reset = !gmii_up;

    // Pack bytes into words and cross into clk

    gep_rs_gmii u_packer (
        .gmii_rx_clk       (gmii_rx_clk),
        .gmii_rx_rst_n     (gmii_side_rst_n),
        .gmii_rxd          (gmii_rxd),
        .gmii_rx_dv        (gmii_rx_dv),
        .gmii_rx_er        (gmii_rx_er),
        .word_valid        (pack_valid),
        .word              (pack_word.word),
        .word_false_carrier(pack_word.false_carrier)
    );

    gep_async_fifo #(
        .data_t(gmii_word_t),
        .DEPTH (4)
    ) u_fifo (
        .wr_clk  (gmii_rx_clk),
        .wr_rst_n(gmii_side_rst_n),
        .wr_en   (pack_valid),
        .wr_data (pack_word),
        .wr_full (fifo_full),
        .wr_drop (fifo_drop),
        .rd_clk  (clk),
        .rd_rst_n(rst_n),
        .rd_valid(fifo_valid),
        .rd_data (fifo_word),
        .rd_pop  (fifo_valid)
    );

    // Select one path

    logic       in_frame;
    logic       in_frame_next;
    logic       cut_pending;
    logic       fill;
    logic       taken;
    logic       inject;
    logic       replace;
    gep_xgmii_t taken_word;
    logic       changes;

    // Carry idle on the 1 Gb/s path while its GMII side is in reset, so that a
    // frame cut by that reset ends in gep_mac without waiting for more words.
    assign fill       = (path == RATE_1G) && !gmii_up;
    assign taken      = (path == RATE_10G) || fifo_valid || fill;
    assign taken_word = (path == RATE_10G) ? xgmii_q : (fill ? XGMII_IDLE_WORD : fifo_word.word);

    // End a frame in progress once, whether a reset, a change of path or both cut it
    assign inject     = reset_arrival && (path == RATE_1G) && in_frame;
    assign replace    = cut_pending && taken && !inject;
    assign sel_valid  = taken || inject;
    assign sel_word   = (inject || replace) ? CUT_WORD : taken_word;
    assign sel_rate   = path;
    assign cut        = inject || replace;
    assign changes    = rx_sel.valid && (rx_sel.rate != path);

    always_comb begin
      in_frame_next = in_frame;
      if (sel_valid) begin
        if (sel_word.ctrl[0] && (sel_word.data[7:0] == XGMII_START)) begin
          in_frame_next = sel_word.ctrl[3:1] == 3'b000;
        end else if (sel_word.ctrl != 4'h0) begin
          in_frame_next = 1'b0;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        path        <= RATE_10G;
        in_frame    <= 1'b0;
        cut_pending <= 1'b0;
        path_change <= 1'b0;
      end else begin
        in_frame    <= in_frame_next;
        path_change <= changes;
        if (inject || replace) cut_pending <= 1'b0;
        if (changes) begin
          path        <= rx_sel.rate;
          cut_pending <= in_frame_next;
        end
      end
    end

    // Count false carrier on either path
    assign false_carrier = fifo_valid ? fifo_word.false_carrier : '0;

    logic unused_gmii;

    assign unused_gmii = fifo_full;

`ifndef SYNTHESIS
    bit checks_on;

    gep_checks_on u_checks_on (
        .clk  (clk),
        .rst_n(rst_n),
        .on   (checks_on)
    );

    bit gmii_checks_on;

    gep_checks_on u_gmii_checks_on (
        .clk  (gmii_rx_clk),
        .rst_n(gmii_side_rst_n),
        .on   (gmii_checks_on)
    );

    // The core side never stalls, so the FIFO never refuses a word
    a_no_fifo_drop :
    assert property (@(posedge gmii_rx_clk) disable iff (!gmii_side_rst_n || !gmii_checks_on)
      !fifo_drop);

    // One word in ten clocks at most from the GMII side
    a_fifo_spacing :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      fifo_valid |=> !fifo_valid [* 8]);

    a_cut_once :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cut |=> !cut);

    a_cut_ends_frame :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cut |=> !in_frame);

    // Follow changes of path inside the frame at the select stage
    logic switched;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        switched <= 1'b0;
      end else begin
        if (sel_valid && sel_word.ctrl[0] && (sel_word.data[7:0] == XGMII_START)) switched <= 1'b0;
        if (changes) switched <= 1'b1;
      end
    end

    // Only the selected path enters the shared datapath
    a_path_named :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      rx_sel.valid |=> path == $past(
        rx_sel.rate
    ));

    a_path_held :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !rx_sel.valid |=> $stable(
        path
    ));

    a_10g_only :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      path == RATE_10G |-> sel_valid && (sel_word == xgmii_q || sel_word == CUT_WORD));

    a_1g_only :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      (path == RATE_1G && sel_valid) |->
        (fifo_valid && sel_word == fifo_word.word) || (fill && sel_word == XGMII_IDLE_WORD) ||
        sel_word == CUT_WORD);

    a_1g_taken :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      (path == RATE_1G && (fifo_valid || fill)) |-> sel_valid);

    // The FIFO is empty while the GMII side is in reset at the core side
    a_fill_empty :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on) fill |-> !fifo_valid);

    // No frame is spliced across a change of path
    a_no_splice :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      (sel_valid && in_frame && switched) |-> cut && sel_word == CUT_WORD);

    // A GMII reset ends a 1 Gb/s frame in its own clock
    a_reset_cut :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      (reset_arrival && path == RATE_1G && in_frame) |-> sel_valid && cut && sel_word == CUT_WORD);

    // Every cut ends a frame in progress, so each is counted once
    a_cut_in_frame :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      cut |-> sel_valid && in_frame && sel_word == CUT_WORD);
`endif
  end else begin : g_no_gmii
    assign sel_word      = xgmii_q;
    assign sel_valid     = 1'b1;
    assign sel_rate      = RATE_10G;
    assign path_change   = 1'b0;
    assign cut           = 1'b0;
    assign false_carrier = '0;
    assign path          = RATE_10G;
    assign gmii_in_reset = 1'b1;

    logic unused_gmii;

    assign unused_gmii = ^{gmii_rx_clk, gmii_rx_rst_n, gmii_rxd, gmii_rx_dv, gmii_rx_er, rx_sel,
                           core_ready};
  end

endmodule
