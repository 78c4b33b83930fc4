// ONU grant packing and transmit

module gep_orpt_tx
  import gep_pkg::*;
#(
    parameter type tx_beat_t = gep_tx_beat_t,
    parameter int unsigned QUEUES = ONU_QUEUES,
    parameter int unsigned BYTES_W = 11,
    parameter int unsigned TQ_W = 12,
    parameter int unsigned CHARGE_W = 13
) (
    input logic clk,
    input logic rst_n,
    input logic core_ready,

    input gep_now_t        now,
    input gep_grant_exec_t grant_exec,
    input gep_llid_t       onu_llid,

    // Programmed charges and margins
    input logic [CHARGE_W-1:0] mpcp_charge,
    input logic [CHARGE_W-1:0] host_charge,
    input logic [         7:0] tail_tq,
    input logic [         4:0] mpcp_wait,

    // Queue heads
    input  logic [        QUEUES-1:0]              queue_nonempty,
    input  logic [        QUEUES-1:0]              head_valid,
    input  logic [        QUEUES-1:0][BYTES_W-1:0] head_bytes,
    input  logic [        QUEUES-1:0][   TQ_W-1:0] head_tq,
    output logic                                   dequeue_valid,
    output logic [$clog2(QUEUES)-1:0]              dequeue_queue,

    // Data RAM reads, one per read slot
    input  logic                      read_slot,
    output logic                      read_issue,
    output logic [$clog2(QUEUES)-1:0] read_queue,
    input  logic                      read_valid,
    input  logic [              67:0] read_word,

    // Frame sources and gep_mac
    input  tx_beat_t mpcp_beat,
    input  logic     mpcp_valid,
    output logic     mpcp_ready,
    input  tx_beat_t host_beat,
    input  logic     host_valid,
    output logic     host_ready,
    output tx_beat_t mac_beat,
    output logic     mac_valid,
    input  logic     mac_ready,

    output logic grant_open
);

  localparam int unsigned QW = $clog2(QUEUES);
  localparam int unsigned PQ_DEPTH = 4;
  localparam int unsigned PQ_AW = 2;
  localparam int unsigned WORDS_W = BYTES_W - 2;

  typedef enum logic [1:0] {
    TX_SELECT = 2'd0,
    TX_MPCP   = 2'd1,
    TX_HOST   = 2'd2,
    TX_DATA   = 2'd3
  } tx_state_e;

  function automatic logic [3:0] keep_mask(logic [2:0] bytes);
    case (bytes)
      3'd1: return 4'b0001;
      3'd2: return 4'b0011;
      3'd3: return 4'b0111;
      default: return 4'b1111;
    endcase
  endfunction

  logic unused_grant_fields;

  assign unused_grant_fields = grant_exec.force_report;

  // Grant window

  gep_phase_t       end_phase;
  logic             discovery;
  logic       [4:0] wait_count;
  logic             mpcp_sent;
  gep_time_t        margin_end_tq;
  tx_state_e        state;

  // Room left in the grant
  // The local time and the grant strobe arrive late from other units, so every 32-bit sum
  // with them is cut at bit 16. The grant end picks its upper half by the lower carry, and
  // the room registers both halves and the lower borrow and settles the borrow behind them.
  // The first room after a release comes from the grant, as the end is loaded with it.

  localparam int unsigned HALF_W = TIME_W / 2;

  logic signed [ LEN_W+1:0] grant_span;
  gep_time_t                span_wide;
  logic        [  HALF_W:0] end_low;
  logic        [HALF_W-1:0] end_high;
  logic        [HALF_W-1:0] end_high_carry;
  gep_time_t                end_next;
  logic                     room_round;
  logic signed [ LEN_W+1:0] room_grant;
  logic        [  HALF_W:0] room_low;
  logic        [HALF_W-1:0] room_high;
  logic                     room_from_grant;

  // End of the grant less the tail margin
  assign grant_span     = $signed((LEN_W + 2)'(grant_exec.length) - (LEN_W + 2)'(tail_tq));
  assign span_wide      = TIME_W'(grant_span);
  assign end_low        = {1'b0, now.tq[HALF_W-1:0]} + {1'b0, span_wide[HALF_W-1:0]};
  assign end_high       = now.tq[TIME_W-1:HALF_W] + span_wide[TIME_W-1:HALF_W];
  assign end_high_carry = end_high + 1'b1;
  assign end_next       = {end_low[HALF_W] ? end_high_carry : end_high, end_low[HALF_W-1:0]};

  // Whole TQ left before the end less the tail margin, with the local time rounded up
  assign room_round     = now.phase > end_phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_grant      <= '0;
      room_low        <= '0;
      room_high       <= '0;
      room_from_grant <= 1'b0;
    end else begin
      if (grant_exec.valid) room_grant <= grant_span;
      room_low <= {1'b0, margin_end_tq[HALF_W-1:0]} - {1'b0, now.tq[HALF_W-1:0]} -
                  (HALF_W + 1)'(room_round);
      room_high <= margin_end_tq[TIME_W-1:HALF_W] - now.tq[TIME_W-1:HALF_W];
      room_from_grant <= grant_exec.valid && core_ready;
    end
  end

  // Clip the room to the charge range behind the flops
  // Every charge is below 2^CHARGE_W, so a room of 2^CHARGE_W or more fits them all, and the
  // fit compares need only CHARGE_W + 1 bits. The upper half less the borrow is judged by
  // equality tests alone, so no carry runs behind the flops.

  localparam int unsigned ROOM_W = CHARGE_W + 1;
  localparam int unsigned CREDIT_W = ROOM_W + 2;
  localparam logic [HALF_W-1:0] HIGH_MIN = {1'b1, (HALF_W - 1)'(0)};

  function automatic logic [ROOM_W:0] clip_wide(logic signed [TIME_W-1:0] room);
    if (room[TIME_W-1]) return '0;
    if (|room[TIME_W-2:ROOM_W]) return (ROOM_W + 1)'(1 << ROOM_W);
    return (ROOM_W + 1)'(room[ROOM_W-1:0]);
  endfunction

  function automatic logic [ROOM_W-1:0] clip(logic signed [TIME_W-1:0] room);
    if (room[TIME_W-1]) return '0;
    if (|room[TIME_W-2:CHARGE_W]) return ROOM_W'(1 << CHARGE_W);
    return ROOM_W'(room[CHARGE_W-1:0]);
  endfunction

  logic              run_borrow;
  logic              run_negative;
  logic              run_high_nonzero;
  logic              run_big;
  logic              run_huge;
  logic [ROOM_W-1:0] room_grant_clip;
  logic [ROOM_W-1:0] room_run_clip;
  logic [ROOM_W-1:0] room_clip;
  logic [  ROOM_W:0] room_grant_wide;
  logic [  ROOM_W:0] room_run_wide;
  logic [  ROOM_W:0] room_wide_clip;
  logic              room_negative;
  logic              room_empty;

  // Sign and upper bits of the upper half less the borrow
  assign run_borrow = room_low[HALF_W];
  assign run_negative = run_borrow ?
      ((room_high == '0) || (room_high[HALF_W-1] && (room_high != HIGH_MIN))) :
      room_high[HALF_W-1];
  assign run_high_nonzero = room_high[HALF_W-2:0] != (HALF_W - 1)'(run_borrow);
  assign run_big = run_high_nonzero || (room_low[HALF_W-1:CHARGE_W] != '0);
  assign run_huge = run_high_nonzero || (room_low[HALF_W-1:ROOM_W] != '0);

  assign room_grant_wide = clip_wide(TIME_W'(room_grant));
  assign room_grant_clip = clip(TIME_W'(room_grant));
  assign room_run_clip   = run_negative ? '0 : run_big ? ROOM_W'(1 << CHARGE_W) :
                                                       ROOM_W'(room_low[CHARGE_W-1:0]);
  assign room_clip = room_from_grant ? room_grant_clip : room_run_clip;
  assign room_negative = room_from_grant ? room_grant[LEN_W+1] : run_negative;
  assign room_empty = room_negative || (room_clip == '0);

  // Same room clipped one bit higher, for the credit
  assign room_run_wide   = run_negative ? '0 : run_huge ? (ROOM_W + 1)'(1 << ROOM_W) :
                                                        (ROOM_W + 1)'(room_low[ROOM_W-1:0]);
  assign room_wide_clip = room_from_grant ? room_grant_wide : room_run_wide;

  // Room after the previous frame's charge
  // gep_mac still sends the previous frame and its stretched gap after its last beat, so the
  // next frame can start no earlier than one clock before the previous sof plus its charge.
  // The credit holds the room left at that time. It is compared beside the room, not merged
  // with it, so the pick gains no stage. A room clipped at 2^ROOM_W less any charge still
  // fits every charge, so the credit is exact wherever it decides.

  logic                       sof_taken;
  logic        [CHARGE_W-1:0] frame_charge;
  logic signed [CREDIT_W-1:0] credit;

  assign sof_taken = mac_valid && mac_ready && mac_beat.beat.sof;

  function automatic logic fits(logic [CHARGE_W-1:0] length, logic negative,
                                logic [ROOM_W-1:0] room, logic signed [CREDIT_W-1:0] limit);
    return !negative && (ROOM_W'(length) <= room) && ($signed({2'b0, ROOM_W'(length)}) <= limit);
  endfunction

  logic          wait_done;
  logic          mpcp_fits;
  logic          host_fits;
  logic          pick_mpcp;
  logic          pick_host;
  logic          pick_data;
  logic [QW-1:0] pick_queue;

  assign wait_done = mpcp_sent || (wait_count == '0);
  assign mpcp_fits = fits(mpcp_charge, room_negative, room_clip, credit);
  assign host_fits = fits(host_charge, room_negative, room_clip, credit);
  assign pick_mpcp = grant_open && mpcp_valid && mpcp_beat.beat.sof && mpcp_fits;
  assign pick_host = grant_open && !discovery && wait_done && host_valid && host_beat.beat.sof &&
                     host_fits;

  // Pick by strict priority
  // A queue whose head is still being fetched holds back the lower ones.
  always_comb begin
    logic blocked;
    pick_data  = 1'b0;
    pick_queue = '0;
    blocked    = 1'b0;
    for (int q = 0; q < QUEUES; q++) begin
      if (!blocked && !pick_data && queue_nonempty[q]) begin
        if (!head_valid[q]) blocked = 1'b1;
        else if (fits(CHARGE_W'(head_tq[q]), room_negative, room_clip, credit)) begin
          pick_data  = 1'b1;
          pick_queue = QW'(q);
        end
      end
    end
    pick_data = pick_data && grant_open && !discovery && wait_done;
  end

  // Frame sequencing

  logic                   start_data;
  logic     [WORDS_W-1:0] words_to_read;
  logic     [     QW-1:0] data_queue;
  logic                   data_sof;
  logic                   beat_take;
  logic                   beat_last;
  tx_beat_t               data_beat;
  logic                   data_valid;

  assign start_data    = (state == TX_SELECT) && !pick_mpcp && !pick_host && pick_data;
  assign dequeue_valid = start_data;
  assign dequeue_queue = pick_queue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= TX_SELECT;
      grant_open    <= 1'b0;
      margin_end_tq <= '0;
      end_phase     <= '0;
      discovery     <= 1'b0;
      wait_count    <= '0;
      mpcp_sent     <= 1'b0;
      data_queue    <= '0;
      frame_charge  <= '0;
      credit        <= '0;
    end else begin
      if (grant_exec.valid && core_ready) begin
        grant_open <= 1'b1;
        margin_end_tq <= end_next;
        end_phase <= now.phase;
        discovery <= grant_exec.kind == WIN_DISCOVERY;
        wait_count <= mpcp_wait;
        mpcp_sent <= 1'b0;
        credit <= CREDIT_W'(1 << ROOM_W);
      end else begin
        if (sof_taken) credit <= $signed({1'b0, room_wide_clip}) - $signed({3'b0, frame_charge});
        if (wait_count != '0) wait_count <= wait_count - 1'b1;
        // Close the grant once nothing can fit any more
        if (grant_open && room_empty) grant_open <= 1'b0;
      end

      case (state)
        TX_SELECT: begin
          if (pick_mpcp) begin
            state        <= TX_MPCP;
            frame_charge <= mpcp_charge;
          end else if (pick_host) begin
            state        <= TX_HOST;
            frame_charge <= host_charge;
          end else if (pick_data) begin
            state        <= TX_DATA;
            data_queue   <= pick_queue;
            frame_charge <= CHARGE_W'(head_tq[pick_queue]);
          end
        end
        TX_MPCP: begin
          if (mpcp_valid && mac_ready && mpcp_beat.beat.eof) begin
            state     <= TX_SELECT;
            mpcp_sent <= 1'b1;
          end
        end
        TX_HOST: begin
          if (host_valid && mac_ready && host_beat.beat.eof) state <= TX_SELECT;
        end
        TX_DATA: begin
          if (beat_take && beat_last) state <= TX_SELECT;
        end
        default: state <= TX_SELECT;
      endcase
    end
  end

  // Data word reads

  logic [PQ_AW:0] pq_count;
  logic [    2:0] read_credit;
  logic           read_pending;

  assign read_credit = 3'(pq_count) + 3'(read_pending) + 3'(read_valid);
  assign read_issue  = (state == TX_DATA) && read_slot && (words_to_read != '0) &&
                       (read_credit < 3'(PQ_DEPTH));
  assign read_queue = data_queue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_to_read <= '0;
      read_pending  <= 1'b0;
    end else begin
      read_pending <= read_issue;
      if (start_data) words_to_read <= WORDS_W'((head_bytes[pick_queue] + BYTES_W'(7)) >> 3);
      else if (read_issue) words_to_read <= words_to_read - 1'b1;
    end
  end

  // Prefetch queue of words

  logic [PQ_DEPTH-1:0][67:0] pq_mem;
  logic [     PQ_AW:0]       pq_wp;
  logic [     PQ_AW:0]       pq_rp;
  logic [        67:0]       pq_head;
  logic                      pq_pop;
  logic                      second_half;
  logic                      all_read;
  logic [         3:0]       word_bytes;

  assign pq_count   = pq_wp - pq_rp;
  assign pq_head    = pq_mem[pq_rp[PQ_AW-1:0]];
  assign all_read   = (words_to_read == '0) && !read_pending && !read_valid;
  assign word_bytes = 4'(pq_head[66:64]) + 4'd1;

  always_ff @(posedge clk) begin
    if (read_valid) pq_mem[pq_wp[PQ_AW-1:0]] <= read_word;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pq_wp <= '0;
      pq_rp <= '0;
    end else begin
      if (read_valid) pq_wp <= pq_wp + 1'b1;
      if (pq_pop) pq_rp <= pq_rp + 1'b1;
    end
  end

  // Unpack words into beats
  // The first beat waits for two words, so the frame cannot underrun.

  always_comb begin
    data_beat           = '0;
    data_beat.beat.data = second_half ? pq_head[63:32] : pq_head[31:0];
    data_beat.beat.keep = 4'hf;
    data_beat.beat.sof  = data_sof;
    data_beat.llid      = onu_llid;
    beat_last           = 1'b0;
    if (!second_half) begin
      if (pq_head[67] && (word_bytes <= 4'd4)) begin
        data_beat.beat.keep = keep_mask(word_bytes[2:0]);
        beat_last           = 1'b1;
      end
    end else if (pq_head[67]) begin
      data_beat.beat.keep = keep_mask(3'(word_bytes - 4'd4));
      beat_last           = 1'b1;
    end
    data_beat.beat.eof = beat_last;
  end

  assign data_valid = (state == TX_DATA) && (pq_count != '0) &&
                      (!data_sof || (pq_count >= (PQ_AW + 1)'(2)) || all_read);
  assign beat_take = data_valid && mac_ready;
  assign pq_pop = beat_take && (second_half || beat_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_half <= 1'b0;
      data_sof    <= 1'b1;
    end else begin
      if (start_data) begin
        second_half <= 1'b0;
        data_sof    <= 1'b1;
      end else if (beat_take) begin
        second_half <= !second_half && !beat_last;
        data_sof    <= beat_last;
      end
    end
  end

  // Output mux towards gep_mac

  always_comb begin
    mac_beat   = data_beat;
    mac_valid  = 1'b0;
    mpcp_ready = 1'b0;
    host_ready = 1'b0;
    case (state)
      TX_MPCP: begin
        mac_beat   = mpcp_beat;
        mac_valid  = mpcp_valid;
        mpcp_ready = mac_ready;
      end
      TX_HOST: begin
        mac_beat              = host_beat;
        mac_beat.llid         = onu_llid;
        mac_beat.mpcpdu       = 1'b0;
        mac_beat.has_deadline = 1'b0;
        mac_beat.data         = 1'b0;
        mac_valid             = host_valid;
        host_ready            = mac_ready;
      end
      TX_DATA: begin
        mac_beat  = data_beat;
        mac_valid = data_valid;
      end
      default: ;
    endcase
  end

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  a_pq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) pq_count <= (PQ_AW + 1)'(PQ_DEPTH));

  a_pq_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) pq_pop |-> pq_count != '0);

  a_data_no_underrun :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (state == TX_DATA) && !data_sof && !beat_last && beat_take |=> data_valid);

  a_mac_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    mac_valid && !mac_ready && (state == TX_DATA) |=> mac_valid && $stable(
      mac_beat
  ));

  a_select_in_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (state == TX_SELECT) && (pick_mpcp || pick_host || pick_data) |-> grant_open);

  // The split sums and the clipped room decide exactly as full-width sums would
  gep_time_t                room_expected;
  logic                     room_checked;
  gep_time_t                room_run_full;
  logic signed [TIME_W-1:0] room_full;
  logic signed [  TIME_W:0] room_wide;
  logic signed [  TIME_W:0] charge_wide;
  logic        [ROOM_W-1:0] room_full_clip;
  logic signed [  TIME_W:0] credit_full;

  localparam logic signed [CREDIT_W-1:0] CREDIT_BIG = CREDIT_W'(1 << CHARGE_W);

  always @(posedge clk) begin
    room_expected <= margin_end_tq - now.tq - TIME_W'(room_round);
    room_checked  <= rst_n;
  end

  assign room_run_full  = {room_high - HALF_W'(run_borrow), room_low[HALF_W-1:0]};
  assign room_full      = room_from_grant ? TIME_W'(room_grant) : $signed(room_run_full);
  assign room_wide      = {room_full[TIME_W-1], room_full};
  assign charge_wide    = {1'b0, TIME_W'(mpcp_charge)};
  assign room_full_clip = clip(room_full);

  // Credit at full width
  always @(posedge clk) begin
    if (!rst_n) credit_full <= '0;
    else if (grant_exec.valid && core_ready) credit_full <= (TIME_W + 1)'(1 << ROOM_W);
    else if (sof_taken)
      credit_full <= (room_wide < 0 ? '0 : room_wide) - (TIME_W + 1)'(frame_charge);
  end

  a_end_split :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) end_next == now.tq + span_wide);

  a_room_split :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    room_checked |-> (room_run_full == room_expected));

  a_room_clip_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (room_clip == room_full_clip) && (room_negative == (room_full < 0)) &&
      (room_empty == (room_full <= 0)) &&
      (mpcp_fits == ((charge_wide <= room_wide) && (charge_wide <= credit_full))));

  a_credit_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (credit_full < (TIME_W + 1)'(1 << CHARGE_W)) ? ((TIME_W + 1)'(credit) == credit_full) :
                                                    (credit >= CREDIT_BIG));

  a_read_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) read_issue |-> read_slot);
`endif

endmodule
