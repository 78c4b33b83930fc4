// Announcements to the encryption unit

module gep_dss_ann
  import gep_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Read requests
    input  logic             req_valid,
    input  logic             req_ready,
    input  gep_llid_t        req_llid,
    output logic             req_open,
    input  gep_dsq_rd_done_t rd_done,
    input  logic             rd_valid,

    // Transmit selection
    input  logic data_alone,
    input  logic data_busy,
    input  logic control_start,
    output logic data_ok,

    output gep_llid_msg_t crypt_ann,
    output gep_llid_msg_t crypt_cancel
);

  // A selected data frame reaches gep_crypt's port 2 clocks later, through the sof handshake and
  // gep_mac's output register. gep_crypt needs its announcement 5 clocks ahead of the Start word.
  localparam int unsigned START_CLOCKS = 2;
  localparam int unsigned ANNOUNCE_LEAD = 5;
  localparam int unsigned SELECT_AGE = ANNOUNCE_LEAD - START_CLOCKS;
  localparam int unsigned FIRST_BEAT_WAIT = 16;
  localparam int unsigned AGE_W = 5;
  localparam logic [AGE_W-1:0] AGE_MAX = AGE_W'(FIRST_BEAT_WAIT + 1);

  logic                   pending;
  gep_llid_t              pending_llid;
  logic                   live;
  logic       [AGE_W-1:0] age;
  logic                   offered;
  logic                   cancel_late;
  gep_llid_t              cancel_llid;

  logic                   taken;
  logic                   again;
  logic                   announce;
  logic                   empty_read;
  logic                   cancel_empty;
  logic                   selected;
  logic                   first_offer;
  logic                   timeout;
  logic                   cancel_next;

  // Hold requests while the frame requested last waits for its selection
  assign taken      = req_valid && req_ready;
  assign empty_read = rd_done.valid && (rd_done.bytes == '0);
  assign req_open   = !pending || empty_read;

  // Let the selection take a data frame once its Start would reach gep_crypt late enough
  assign data_ok = live && (age >= AGE_W'(SELECT_AGE));
  assign selected = data_alone && data_ok;

  // Announce a frame as its read is taken, and again once its first beat waits alone. An empty
  // read has no beats, so it is never announced again.
  assign again = pending && !live && data_alone;
  assign announce = taken || again;

  // Cancel on an empty read at once, and on a control frame start or a late first beat a clock
  // later
  assign first_offer = rd_valid && !data_busy;
  assign cancel_empty = empty_read && live;
  assign timeout = live && (age == AGE_W'(FIRST_BEAT_WAIT)) && !offered && !first_offer && !empty_read;
  assign cancel_next = (control_start && (announce || (live && !cancel_empty))) || timeout;

  // Take the LLID of an empty read from the request, which it answers
  logic unused_done;

  assign unused_done = ^{rd_done.llid, rd_done.empty};

  assign crypt_ann.valid = announce;
  assign crypt_ann.llid = again ? pending_llid : req_llid;
  assign crypt_cancel.valid = cancel_late || cancel_empty;
  assign crypt_cancel.llid = cancel_late ? cancel_llid : pending_llid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending      <= 1'b0;
      pending_llid <= '0;
      live         <= 1'b0;
      age          <= '0;
      offered      <= 1'b0;
      cancel_late  <= 1'b0;
      cancel_llid  <= '0;
    end else begin
      cancel_late <= cancel_next;
      if (cancel_next) cancel_llid <= taken ? req_llid : pending_llid;

      // Track the frame requested last
      if (taken) begin
        pending      <= 1'b1;
        pending_llid <= req_llid;
        offered      <= 1'b0;
      end else begin
        if (selected || empty_read) pending <= 1'b0;
        if (first_offer) offered <= 1'b1;
      end

      // Age its announcement
      if (announce) begin
        live <= !cancel_next;
        age  <= AGE_W'(1);
      end else begin
        if (cancel_next || cancel_empty || selected) live <= 1'b0;
        if (age != AGE_MAX) age <= age + 1'b1;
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

  // Follow the announcements at the ports
  logic        seen_live;
  gep_llid_t   seen_llid;
  int unsigned seen_age;
  logic        seen_requested;
  logic        seen_offered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_live      <= 1'b0;
      seen_llid      <= '0;
      seen_age       <= 0;
      seen_requested <= 1'b0;
      seen_offered   <= 1'b0;
    end else begin
      if (crypt_ann.valid) begin
        seen_live <= 1'b1;
        seen_llid <= crypt_ann.llid;
        seen_age  <= 1;
      end else begin
        if (crypt_cancel.valid || selected) seen_live <= 1'b0;
        if (seen_age < 32) seen_age <= seen_age + 1;
      end
      if (taken) seen_requested <= 1'b1;
      else if (selected || empty_read) seen_requested <= 1'b0;
      if (taken) seen_offered <= 1'b0;
      else if (first_offer) seen_offered <= 1'b1;
    end
  end

  // Check that one request at a time waits for its selection
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) taken |-> !seen_requested || empty_read);

  // Check that at most one announcement is live
  a_one_live :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) crypt_ann.valid |-> !seen_live || crypt_cancel.valid);

  // Check that every cancel meets a live announcement, once, with its LLID
  a_cancel_live :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) crypt_cancel.valid |-> seen_live
      && crypt_cancel.llid == seen_llid);

  // Check that every cancel has its cause
  a_cancel_cause :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) crypt_cancel.valid |-> empty_read || $past(
      control_start
  ) || $past(
      seen_age == FIRST_BEAT_WAIT && !seen_offered && !first_offer
  ));

  // Check that a data frame is selected only at the lead of a live announcement
  a_select_lead :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) selected |-> seen_live && seen_age >= SELECT_AGE);

  // Check that a control frame start cancels the live announcement a clock later
  a_control_cancels :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) control_start && (crypt_ann.valid
      || (seen_live && !crypt_cancel.valid)) |=> crypt_cancel.valid);

  // Check that a first beat late by 16 clocks cancels the announcement
  a_first_beat_timeout :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) seen_live && !crypt_ann.valid
      && !crypt_cancel.valid && seen_age == FIRST_BEAT_WAIT && !seen_offered && !first_offer && !empty_read
      |=> crypt_cancel.valid);

  // Check that an empty read cancels a live announcement in its own clock
  a_empty_cancels :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) empty_read && seen_live && !crypt_ann.valid
      |-> crypt_cancel.valid);

  // Check that an announcement made again follows a cancel and waits for a lone first beat
  a_again_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) crypt_ann.valid && !taken |-> seen_requested
      && (!seen_live || crypt_cancel.valid) && data_alone && !empty_read);
`endif

endmodule
