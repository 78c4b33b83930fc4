// Announcement proof harness

module formal_dss_ann
  import gep_pkg::*;
(
    input logic clk,

    // Free inputs
    input logic                core_ready,
    input logic         [31:0] now_tq,
    input gep_phase_t          now_phase,
    input logic                now_loaded,
    input gep_tx_beat_t        mpcp_beat,
    input logic                mpcp_valid,
    input gep_tx_beat_t        host_beat,
    input logic                host_valid,
    input gep_tx_beat_t        data_beat,
    input logic                data_valid,
    input logic                mac_ready,
    input logic                req_raw,
    input gep_llid_t           req_llid,
    input logic                req_ready,
    input logic                done_valid,
    input gep_len_t            done_bytes
);

  localparam int unsigned SELECT_AGE = 3;
  localparam int unsigned START_AGE = 4;
  localparam int unsigned FIRST_BEAT_WAIT = 16;
  localparam int unsigned AGE_MAX = 31;

  // Reset in the first cycle only
  logic rst_n;
  logic first;

  initial first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_n = !first;

  // Units under proof

  logic             mpcp_ready;
  logic             host_ready;
  logic             data_ready;
  gep_tx_beat_t     mac_beat;
  logic             mac_valid;
  gep_gate_late_t   gate_late;
  logic             late_evt;
  gep_llid_t        late_llid;
  logic             data_ok;
  logic             data_alone;
  logic             data_busy;
  logic             control_start;
  logic             req_open;
  logic             req_valid;
  gep_dsq_rd_done_t rd_done;
  gep_llid_msg_t    crypt_ann;
  gep_llid_msg_t    crypt_cancel;

  gep_dss_tx u_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .core_ready   (core_ready),
      .now_tq       (now_tq),
      .now_phase    (now_phase),
      .now_loaded   (now_loaded),
      .mpcp_beat    (mpcp_beat),
      .mpcp_valid   (mpcp_valid),
      .mpcp_ready   (mpcp_ready),
      .host_beat    (host_beat),
      .host_valid   (host_valid),
      .host_ready   (host_ready),
      .data_beat    (data_beat),
      .data_valid   (data_valid),
      .data_ready   (data_ready),
      .mac_beat     (mac_beat),
      .mac_valid    (mac_valid),
      .mac_ready    (mac_ready),
      .gate_late    (gate_late),
      .late_evt     (late_evt),
      .late_llid    (late_llid),
      .data_ok      (data_ok),
      .data_alone   (data_alone),
      .data_busy    (data_busy),
      .control_start(control_start)
  );

  gep_dss_ann u_ann (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_llid     (req_llid),
      .req_open     (req_open),
      .rd_done      (rd_done),
      .rd_valid     (data_valid),
      .data_alone   (data_alone),
      .data_busy    (data_busy),
      .control_start(control_start),
      .data_ok      (data_ok),
      .crypt_ann    (crypt_ann),
      .crypt_cancel (crypt_cancel)
  );

  // The visits raise a request through the gate, as gep_dss_visit does
  logic taken;
  logic empty_read;

  assign req_valid     = req_raw && req_open;
  assign taken         = req_valid && req_ready;
  assign rd_done.valid = done_valid;
  assign rd_done.llid  = '0;
  assign rd_done.bytes = done_bytes;
  assign rd_done.empty = 1'b0;
  assign empty_read    = done_valid && (done_bytes == '0);

  // Sources hold a beat until it is taken, and start frames with sof
  logic         mpcp_stall;
  logic         host_stall;
  logic         data_stall;
  logic         req_stall;
  gep_tx_beat_t mpcp_held;
  gep_tx_beat_t host_held;
  gep_tx_beat_t data_held;
  gep_llid_t    req_held;
  logic         mpcp_in_frame;
  logic         host_in_frame;
  logic         data_in_frame;
  logic         core_last;

  always_ff @(posedge clk) begin
    mpcp_stall <= rst_n && mpcp_valid && !mpcp_ready;
    host_stall <= rst_n && host_valid && !host_ready;
    data_stall <= rst_n && data_valid && !data_ready;
    req_stall  <= rst_n && req_raw && !taken;
    mpcp_held  <= mpcp_beat;
    host_held  <= host_beat;
    data_held  <= data_beat;
    req_held   <= req_llid;
    core_last  <= core_ready;
    if (!rst_n) begin
      mpcp_in_frame <= 1'b0;
      host_in_frame <= 1'b0;
      data_in_frame <= 1'b0;
    end else begin
      if (mpcp_valid && mpcp_ready) mpcp_in_frame <= !mpcp_beat.beat.eof;
      if (host_valid && host_ready) host_in_frame <= !host_beat.beat.eof;
      if (data_valid && data_ready) data_in_frame <= !data_beat.beat.eof;
    end
  end

  initial begin
    mpcp_stall = 1'b0;
    host_stall = 1'b0;
    data_stall = 1'b0;
    req_stall  = 1'b0;
  end

  // Local time counts a TQ every five clocks, or holds any value in the clock that flags a load
  logic [31:0] now_last;
  gep_phase_t  phase_last;

  always_ff @(posedge clk) begin
    now_last   <= now_tq;
    phase_last <= now_phase;
  end

  always_comb begin
    assume (now_phase < 3'(CLOCKS_PER_TQ));
    if (rst_n && !now_loaded) begin
      if (phase_last == 3'(CLOCKS_PER_TQ - 1)) assume (now_tq == now_last + 1'b1 && now_phase == '0);
      else assume (now_tq == now_last && now_phase == phase_last + 1'b1);
    end
  end

  always_comb begin
    if (mpcp_stall) assume (mpcp_valid && mpcp_beat == mpcp_held);
    if (host_stall) assume (host_valid && host_beat == host_held);
    if (data_stall) assume (data_valid && data_beat == data_held);
    if (req_stall) assume (req_raw && req_llid == req_held);
    if (mpcp_valid) assume (mpcp_beat.beat.sof == !mpcp_in_frame);
    if (host_valid) assume (host_beat.beat.sof == !host_in_frame);
    if (data_valid) assume (data_beat.beat.sof == !data_in_frame);
    if (rst_n && core_last) assume (core_ready);
    if (!core_ready) assume (!req_ready);
  end

  // The buffer: one read open at a time, answered by one rd_done, and the first beats of the
  // frames read in request order, each with its LLID. A read answered with 0 bytes has no beats.
  logic       read_open;
  logic [1:0] frames;
  gep_llid_t  frame_llid [2];
  logic       head_shown;
  logic       first_up;
  logic       first_taken;
  logic [1:0] frames_next;
  gep_llid_t  llid_next  [2];

  assign first_up    = data_valid && !data_in_frame;
  assign first_taken = first_up && data_ready;

  // Drop the tail on an empty read and the head when its first beat is taken, then add a request
  always_comb begin
    frames_next  = frames;
    llid_next[0] = frame_llid[0];
    llid_next[1] = frame_llid[1];
    if (empty_read) frames_next = frames_next - 2'd1;
    if (first_taken) begin
      llid_next[0] = llid_next[1];
      frames_next  = frames_next - 2'd1;
    end
    if (taken) begin
      llid_next[frames_next[0]] = req_llid;
      frames_next = frames_next + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    frame_llid[0] <= llid_next[0];
    frame_llid[1] <= llid_next[1];
    if (!rst_n) begin
      read_open  <= 1'b0;
      frames     <= '0;
      head_shown <= 1'b0;
    end else begin
      frames <= frames_next;
      if (taken) read_open <= 1'b1;
      else if (done_valid) read_open <= 1'b0;
      if (first_taken || (empty_read && frames == 2'd1)) head_shown <= 1'b0;
      else if (first_up) head_shown <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && read_open && !done_valid) assume (!req_ready);
    if (done_valid) assume (read_open);
    if (empty_read) assume (frames != '0 && !(frames == 2'd1 && (head_shown || first_up)));
    if (first_up) assume (frames != '0 && data_beat.llid == frame_llid[0]);
  end

  // Follow the announcements at the ports, with the selection register of the transmit block
  localparam logic [2:0] SEL_IDLE = 3'd0;
  localparam logic [2:0] SEL_MPCP = 3'd1;
  localparam logic [2:0] SEL_HOST = 3'd2;
  localparam logic [2:0] SEL_DATA = 3'd3;
  localparam logic [2:0] SEL_DISCARD = 3'd4;

  logic [2:0] sel;
  logic       selecting;

  assign sel = 3'(u_tx.sel);
  assign selecting = (sel == SEL_IDLE) && core_ready && !mpcp_valid && !host_valid && data_valid
      && data_ok;

  logic      seen_live;
  gep_llid_t seen_llid;
  logic [4:0] seen_age;
  logic      seen_pending;
  gep_llid_t seen_pending_llid;
  logic      seen_offered;
  logic [4:0] start_age;
  logic      start_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_live    <= 1'b0;
      seen_llid    <= '0;
      seen_age     <= '0;
      seen_pending <= 1'b0;
      seen_offered <= 1'b0;
      start_due    <= 1'b0;
      start_age    <= '0;
    end else begin
      if (crypt_ann.valid) begin
        seen_live <= 1'b1;
        seen_llid <= crypt_ann.llid;
        seen_age  <= 5'd1;
      end else begin
        if (crypt_cancel.valid || selecting) seen_live <= 1'b0;
        if (seen_age != 5'(AGE_MAX)) seen_age <= seen_age + 5'd1;
      end
      if (taken) begin
        seen_pending      <= 1'b1;
        seen_pending_llid <= req_llid;
        seen_offered      <= 1'b0;
      end else begin
        if (selecting || empty_read) seen_pending <= 1'b0;
        if (first_up && !data_busy) seen_offered <= 1'b1;
      end

      // Age the announcement of the frame selected, up to its sof handshake
      if (selecting) begin
        start_due <= 1'b1;
        start_age <= (seen_age == 5'(AGE_MAX)) ? seen_age : seen_age + 5'd1;
      end else begin
        if (mac_valid && mac_ready && sel == SEL_DATA && mac_beat.beat.sof) start_due <= 1'b0;
        if (start_age != 5'(AGE_MAX)) start_age <= start_age + 5'd1;
      end
    end
  end

  logic timeout;
  logic timeout_last;
  logic valid_stall;
  logic start_last;
  logic passed_last;

  assign timeout = seen_live && !crypt_ann.valid && !crypt_cancel.valid
      && (seen_age == 5'(FIRST_BEAT_WAIT)) && !seen_offered && !(first_up && !data_busy) && !empty_read;

  always_ff @(posedge clk) begin
    timeout_last <= rst_n && timeout;
    valid_stall  <= rst_n && req_valid && !req_ready;
    start_last   <= rst_n && control_start;
    passed_last  <= rst_n && control_start && (crypt_ann.valid || (seen_live && !crypt_cancel.valid));
  end

  initial begin
    timeout_last = 1'b0;
    valid_stall  = 1'b0;
    start_last   = 1'b0;
    passed_last  = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // One request waits for its selection, and an open gate stays open until a request is taken
      if (taken) assert (!seen_pending || empty_read);
      if (valid_stall) assert (req_valid);

      // At most one live announcement, and every cancel meets it once, with its LLID
      if (crypt_ann.valid) assert (!seen_live || crypt_cancel.valid);
      if (crypt_cancel.valid) assert (seen_live && crypt_cancel.llid == seen_llid);

      // Every cancel has its cause, and every cause gives its cancel
      if (crypt_cancel.valid) assert ((empty_read && seen_live) || start_last || timeout_last);
      if (empty_read && seen_live) assert (crypt_cancel.valid);
      if (passed_last) assert (crypt_cancel.valid);
      if (timeout_last) assert (crypt_cancel.valid);

      // A data frame is selected only under a live announcement of its LLID at the lead, and its
      // sof is handed over at least a clock later
      if (selecting) assert (seen_live && seen_age >= 5'(SELECT_AGE) && data_beat.llid == seen_llid);
      if (mac_valid && mac_ready && sel == SEL_DATA && mac_beat.beat.sof)
        assert (start_due && start_age >= 5'(START_AGE));

      // An announcement is the request's, or is made again under rule 4 with the frame's LLID
      if (crypt_ann.valid && taken) assert (crypt_ann.llid == req_llid);
      if (crypt_ann.valid && !taken)
        assert (seen_pending && (!seen_live || crypt_cancel.valid) && sel == SEL_IDLE && core_ready
                && !mpcp_valid && !host_valid && data_valid && !empty_read
                && crypt_ann.llid == seen_pending_llid);
    end
  end

  // Tie the blocks' state to what the ports have shown, so that induction starts from reachable
  // states only
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (u_ann.pending == seen_pending);
      assert (u_ann.live == (seen_live && !u_ann.cancel_late));
      if (seen_pending) assert (u_ann.pending_llid == seen_pending_llid);
      if (seen_pending) assert (u_ann.offered == seen_offered);
      if (seen_live) assert (seen_pending && seen_llid == seen_pending_llid);
      if (seen_live) assert (32'(u_ann.age) == ((seen_age > 5'd17) ? 32'd17 : 32'(seen_age)));
      if (u_ann.cancel_late) assert (u_ann.cancel_llid == seen_llid);
      assert (frames == 2'(seen_pending) + 2'(sel == SEL_DATA && !data_in_frame));
      if (seen_pending) assert (frames != '0 && frame_llid[frames[1]] == seen_pending_llid);
      if (frames == 2'd2) assert (sel == SEL_DATA && !data_in_frame && seen_pending);
      if (seen_pending && frames == 2'd1) assert (head_shown == seen_offered);
      if (seen_pending && frames == 2'd2) assert (!seen_offered);
      if (start_due) assert (sel == SEL_DATA && !data_in_frame && start_age >= 5'(START_AGE));
      if (sel == SEL_DATA && !data_in_frame) assert (start_due && frames != '0 && head_shown);
      if (head_shown) assert (frames != '0);
      assert (sel <= SEL_DISCARD);
      assert (!mpcp_in_frame || sel == SEL_MPCP || sel == SEL_DISCARD);
      assert (!host_in_frame || sel == SEL_HOST);
      assert (!data_in_frame || sel == SEL_DATA);
    end
  end

  // Reach a cancel of each kind and an announcement made again
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (crypt_cancel.valid && start_last);
      cover (crypt_cancel.valid && timeout_last);
      cover (crypt_cancel.valid && empty_read);
      cover (crypt_ann.valid && !taken);
      cover (mac_valid && mac_ready && sel == SEL_DATA && mac_beat.beat.sof && start_age == 5'(START_AGE));
    end
  end

endmodule
