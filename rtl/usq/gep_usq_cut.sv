// ONU cut-through egress

module gep_usq_cut
  import gep_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_ONU,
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

    output logic [31:0] m_axis_tdata,
    output logic [ 3:0] m_axis_tkeep,
    output logic        m_axis_tlast,
    output logic [15:0] m_axis_tuser,
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready
);

  if (CFG.variant != GEP_ONU) begin : g_build_check
    $error("gep_usq_cut serves the ONU build only");
  end

  localparam int unsigned SKID_DEPTH = 8;
  localparam int unsigned SKID_AW = 3;
  localparam int unsigned CW = SKID_AW + 1;
  localparam logic [CW-1:0] ADMIT_RESET = CW'(4);

  localparam logic [9:0] REG_ADMIT = 10'd0;
  localparam logic [9:0] REG_LEVEL = 10'd1;
  localparam logic [9:0] REG_FRAMES = 10'd2;
  localparam logic [9:0] REG_STATUS = 10'd3;

  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  keep;
    logic        last;
    logic        err;
    gep_llid_t   llid;
  } entry_t;

  function automatic logic [2:0] keep_bytes(logic [3:0] keep);
    return 3'(keep[0]) + 3'(keep[1]) + 3'(keep[2]) + 3'(keep[3]);
  endfunction

  logic unused_inputs;

  assign unused_inputs = ^{cfg_req.table_id, rx_beat.arrival, rx_beat.phase, rx_beat.rate};

  // Configuration registers

  logic [CW-1:0] admit_free;
  logic [CW-1:0] skid_count;
  logic null_pending;
  logic in_frame;
  logic in_drop;
  logic cfg_hit;

  assign cfg_hit = cfg_req.valid && (cfg_req.unit == GEP_U_USQ) && !cfg_rsp.ack;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rsp    <= '0;
      admit_free <= ADMIT_RESET;
    end else begin
      cfg_rsp <= '0;
      if (cfg_hit) begin
        cfg_rsp.ack <= 1'b1;
        if (cfg_req.is_table) begin
          cfg_rsp.err <= 1'b1;
        end else begin
          case (cfg_req.index[9:0])
            REG_ADMIT: begin
              if (cfg_req.write) admit_free <= cfg_req.wdata[CW-1:0];
              cfg_rsp.rdata[CW-1:0] <= admit_free;
            end
            REG_LEVEL: cfg_rsp.rdata[CW-1:0] <= skid_count;
            REG_FRAMES: cfg_rsp.rdata <= '0;
            REG_STATUS: cfg_rsp.rdata[2:0] <= {in_drop, in_frame, null_pending};
            default: cfg_rsp.err <= 1'b1;
          endcase
          if (|cfg_req.index[15:10]) cfg_rsp.err <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done <= 1'b0;
    else init_done <= 1'b1;
  end

  // Ingress admission

  logic                  seen_ready;
  logic                  beat_take;
  logic                  beat_sof;
  logic                  beat_eof;
  logic      [   CW-1:0] skid_free;
  logic                  admit;
  logic                  cut_open;
  logic      [LEN_W-1:0] frame_bytes;
  logic      [LEN_W-1:0] next_bytes;
  gep_llid_t             frame_llid;
  logic                  push;
  entry_t                push_entry;
  logic                  pop;

  assign beat_take  = rx_valid && core_ready && (seen_ready || rx_beat.beat.sof);
  assign beat_sof   = beat_take && rx_beat.beat.sof;
  assign beat_eof   = beat_take && rx_beat.beat.eof;
  assign skid_free  = CW'(SKID_DEPTH) - skid_count;
  assign admit      = (skid_free >= admit_free) && (skid_free != '0);
  assign next_bytes = (beat_sof ? '0 : frame_bytes) + LEN_W'(keep_bytes(rx_beat.beat.keep));

  // A sof inside an open frame closes it with a null beat and is dropped
  assign cut_open   = beat_sof && in_frame;

  always_comb begin
    push       = 1'b0;
    push_entry = '0;
    if (cut_open) begin
      push            = 1'b1;
      push_entry.last = 1'b1;
      push_entry.err  = 1'b1;
      push_entry.llid = frame_llid;
    end else if ((beat_sof && admit) || (beat_take && !beat_sof && in_frame)) begin
      push            = 1'b1;
      push_entry.data = rx_beat.beat.data;
      push_entry.keep = rx_beat.beat.keep;
      push_entry.llid = beat_sof ? rx_beat.llid : frame_llid;
      // Truncate in the last free entry when the host is holding off
      if (beat_eof) begin
        push_entry.last = 1'b1;
        push_entry.err  = rx_beat.beat.err;
      end else if (skid_free == CW'(1)) begin
        push_entry.last = 1'b1;
        push_entry.err  = 1'b1;
      end
    end
  end

  // Frame state

  logic                  drop_event;
  logic      [LEN_W-1:0] drop_bytes;
  gep_llid_t             drop_llid;
  logic                  dropping_now;

  assign dropping_now = in_drop || cut_open || (beat_sof && !admit) ||
                        (push && push_entry.last && push_entry.err && !rx_beat.beat.err);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_ready  <= 1'b0;
      in_frame    <= 1'b0;
      in_drop     <= 1'b0;
      frame_bytes <= '0;
      frame_llid  <= '0;
      drop_event  <= 1'b0;
      drop_bytes  <= '0;
      drop_llid   <= '0;
    end else begin
      drop_event <= 1'b0;
      if (beat_sof) seen_ready <= 1'b1;

      if (beat_take) frame_bytes <= next_bytes;
      if (beat_sof) frame_llid <= rx_beat.llid;

      if (beat_sof) begin
        in_frame <= admit && !cut_open;
        in_drop  <= !admit || cut_open;
      end
      if (push && push_entry.last) in_frame <= 1'b0;
      if (push && push_entry.last && push_entry.err && !beat_eof && !cut_open) in_drop <= 1'b1;

      // Count good frames that were dropped or truncated
      if (beat_eof && dropping_now && !rx_beat.beat.err) begin
        drop_event <= 1'b1;
        drop_bytes <= next_bytes;
        drop_llid  <= beat_sof ? rx_beat.llid : frame_llid;
      end
      if (beat_eof) begin
        in_frame <= 1'b0;
        in_drop  <= 1'b0;
      end
    end
  end

  // Skid buffer

  entry_t [SKID_DEPTH-1:0] skid_mem;
  logic [SKID_AW:0] skid_wp;
  logic [SKID_AW:0] skid_rp;
  entry_t skid_head;

  assign skid_count = skid_wp - skid_rp;
  assign skid_head  = skid_mem[skid_rp[SKID_AW-1:0]];

  always_ff @(posedge clk) begin
    if (push) skid_mem[skid_wp[SKID_AW-1:0]] <= push_entry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_wp <= '0;
      skid_rp <= '0;
    end else begin
      if (push) skid_wp <= skid_wp + 1'b1;
      if (pop) skid_rp <= skid_rp + 1'b1;
    end
  end

  // Egress, null beat first after reset

  logic show_null;

  assign show_null = null_pending && core_ready;
  assign m_axis_tvalid = show_null || (core_ready && !null_pending && (skid_count != '0));
  assign m_axis_tdata = show_null ? '0 : skid_head.data;
  assign m_axis_tkeep = show_null ? '0 : skid_head.keep;
  assign m_axis_tlast = show_null ? 1'b1 : skid_head.last;
  assign m_axis_tuser  = show_null ? {1'b1, LLID_BCAST} :
                                     {skid_head.err && skid_head.last, skid_head.llid};
  assign pop = m_axis_tvalid && m_axis_tready && !show_null;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) null_pending <= 1'b1;
    else if (show_null && m_axis_tready) null_pending <= 1'b0;
  end

  // Delivered bytes

  logic [LEN_W-1:0] out_bytes;
  logic [LEN_W-1:0] out_bytes_next;
  logic             delivered;

  assign out_bytes_next = out_bytes + LEN_W'(keep_bytes(skid_head.keep));
  assign delivered = pop && skid_head.last && !skid_head.err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_bytes <= '0;
    else if (pop) out_bytes <= skid_head.last ? '0 : out_bytes_next;
  end

  // Counter events, drop before delivery when both are waiting

  logic                  deliver_pend;
  gep_llid_t             deliver_llid;
  logic      [LEN_W-1:0] deliver_bytes;
  logic                  drop_pend;
  gep_llid_t             drop_pend_llid;
  logic      [LEN_W-1:0] drop_pend_bytes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_evt         <= '0;
      deliver_pend    <= 1'b0;
      deliver_llid    <= '0;
      deliver_bytes   <= '0;
      drop_pend       <= 1'b0;
      drop_pend_llid  <= '0;
      drop_pend_bytes <= '0;
    end else begin
      cnt_evt <= '0;
      if (drop_pend) begin
        cnt_evt <= '{
            valid: 1'b1,
            id: CNT_ONU_EGRESS_DROP,
            llid: drop_pend_llid,
            amount: drop_pend_bytes
        };
      end else if (deliver_pend) begin
        cnt_evt <= '{
            valid: 1'b1,
            id: CNT_USQ_DELIVERED,
            llid: deliver_llid,
            amount: deliver_bytes
        };
      end

      if (drop_event) begin
        drop_pend       <= 1'b1;
        drop_pend_llid  <= drop_llid;
        drop_pend_bytes <= drop_bytes;
      end else if (drop_pend) begin
        drop_pend <= 1'b0;
      end

      if (delivered) begin
        deliver_pend  <= 1'b1;
        deliver_llid  <= skid_head.llid;
        deliver_bytes <= out_bytes_next;
      end else if (deliver_pend && !drop_pend) begin
        deliver_pend <= 1'b0;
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

  a_skid_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) push |-> skid_count != CW'(SKID_DEPTH));

  a_skid_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) pop |-> skid_count != '0);

  logic [52:0] axis_word;

  assign axis_word = {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser};

  a_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      axis_word
  ));

  a_no_valid_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !core_ready |-> !m_axis_tvalid);

  a_drop_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) drop_event |-> !drop_pend);
`endif

endmodule
