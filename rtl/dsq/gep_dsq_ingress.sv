// Downstream buffer ingress

module gep_dsq_ingress
  import gep_pkg::*;
  import gep_dsq_pkg::*;
#(
    parameter int unsigned WORDS_PER_CELL = CELL_WORDS,
    parameter int unsigned ADDR_W = BANK_AW
) (
    input logic clk,
    input logic rst_n,
    input logic core_ready,
    input logic phase,

    // Host stream
    input  logic [31:0] s_axis_tdata,
    input  logic [ 3:0] s_axis_tkeep,
    input  logic        s_axis_tlast,
    input  logic [14:0] s_axis_tuser,
    input  logic        s_axis_tvalid,
    output logic        s_axis_tready,

    // Admission
    output logic      admit_req,
    output gep_llid_t admit_llid,
    input  logic      admit_grant,
    input  logic      admit_rsp_valid,
    input  logic      admit_rsp_ok,
    input  cell_t     admit_rsp_cell,
    input  off_t      admit_rsp_off,

    // Frame end
    output logic      wend_valid,
    output gep_llid_t wend_llid,
    output cell_t     wend_cell,
    output off_t      wend_off,
    output fbytes_t   wend_bytes,
    output cells_t    wend_cells,

    // Cell allocation and linking
    input  logic  alloc_valid,
    input  cell_t alloc_cell,
    output logic  alloc_take,
    output logic  link_valid,
    output cell_t link_cell,
    output cell_t link_next,

    // Last link of the frame being written
    output logic  hold_valid,
    output cell_t hold_from,
    output cell_t hold_to,

    // Bank write port
    output logic               bank_we,
    output logic  [ADDR_W-1:0] bank_addr,
    output word_t              bank_wdata,

    // Next word to reach the RAM
    output logic  pub_active,
    output cell_t pub_cell,
    output off_t  pub_off,

    output logic      busy,
    output gep_llid_t busy_llid,

    // Counting
    output logic             drop_evt,
    output gep_llid_t        drop_llid,
    output logic      [15:0] drop_bytes,
    output logic             discard_evt
);

  localparam int unsigned WORD_AW = $clog2(WORDS_PER_CELL);
  localparam int unsigned BEAT_DEPTH = 8;
  localparam int unsigned BEAT_AW = 3;
  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned WQ_AW = 2;

  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  keep;
    logic        last;
    logic        sof;
    gep_llid_t   llid;
  } in_beat_t;

  typedef struct packed {
    cell_t cell_ptr;
    off_t  off;
    word_t word;
    logic  last;
  } wq_entry_t;

  typedef enum logic [2:0] {
    W_IDLE,
    W_WAIT,
    W_DATA,
    W_DROP,
    W_SKIP
  } wstate_e;

  // Hold beats during admission

  in_beat_t               beat_mem   [BEAT_DEPTH];
  logic     [BEAT_AW-1:0] beat_wptr;
  logic     [BEAT_AW-1:0] beat_rptr;
  logic     [  BEAT_AW:0] beat_count;
  logic                   beat_push;
  logic                   beat_pop;
  logic                   in_frame;
  logic                   discarding;
  in_beat_t               head;
  logic                   head_valid;

  assign s_axis_tready = core_ready && (discarding || (beat_count < (BEAT_AW + 1)'(BEAT_DEPTH)));
  assign beat_push = s_axis_tvalid && s_axis_tready && !discarding;
  assign head = beat_mem[beat_rptr];
  assign head_valid = (beat_count != '0);

  // Drop everything up to the first TLAST after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discarding  <= 1'b1;
      discard_evt <= 1'b0;
      in_frame    <= 1'b0;
    end else begin
      discard_evt <= 1'b0;
      if (s_axis_tvalid && s_axis_tready) begin
        if (discarding) begin
          if (s_axis_tlast) begin
            discarding  <= 1'b0;
            discard_evt <= 1'b1;
          end
        end else begin
          in_frame <= !s_axis_tlast;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_push) begin
      beat_mem[beat_wptr] <= '{
          data: s_axis_tdata,
          keep: s_axis_tkeep,
          last: s_axis_tlast,
          sof: !in_frame,
          llid: s_axis_tuser
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_wptr  <= '0;
      beat_rptr  <= '0;
      beat_count <= '0;
    end else begin
      if (beat_push) beat_wptr <= beat_wptr + 1'b1;
      if (beat_pop) beat_rptr <= beat_rptr + 1'b1;
      beat_count <= beat_count + (BEAT_AW + 1)'(beat_push) - (BEAT_AW + 1)'(beat_pop);
    end
  end

  // Writer state

  wstate_e               state;
  gep_llid_t             wr_llid;
  cell_t                 tail_cell;
  off_t                  tail_off;
  logic      [     15:0] frame_bytes;
  cells_t                cells_added;
  logic                  half;
  logic      [     31:0] low_data;

  // Queue words towards the banks

  wq_entry_t             wq_mem      [WQ_DEPTH];
  logic      [WQ_AW-1:0] wq_wptr;
  logic      [WQ_AW-1:0] wq_rptr;
  logic      [  WQ_AW:0] wq_count;
  logic                  wq_push;
  wq_entry_t             wq_in;
  logic                  wq_pop;
  wq_entry_t             wq_head;

  assign wq_head = wq_mem[wq_rptr];

  // Assemble one word from the head beat
  logic         completes;
  logic         need_cell;
  logic         word_ok;
  logic  [15:0] bytes_next;
  logic  [ 3:0] word_bytes;
  logic         truncate;
  cell_t        word_cell;
  off_t         word_off;

  assign completes = half || head.last;
  assign need_cell = (tail_off == off_t'(WORDS_PER_CELL));
  assign word_ok = !completes || ((!need_cell || alloc_valid) && (wq_count < (WQ_AW + 1)'(WQ_DEPTH - 1)));
  assign bytes_next = frame_bytes + 16'(keep_bytes(head.keep));
  assign word_bytes = half ? 4'(4 + keep_bytes(head.keep)) : 4'(keep_bytes(head.keep));
  assign truncate = completes && !head.last && (bytes_next >= 16'(MAX_FRAME_BYTES));
  assign word_cell = need_cell ? alloc_cell : tail_cell;
  assign word_off = need_cell ? '0 : tail_off;

  always_comb begin
    beat_pop   = 1'b0;
    wq_push    = 1'b0;
    alloc_take = 1'b0;
    wq_in.cell_ptr = word_cell;
    wq_in.off  = word_off;
    wq_in.last = head.last || truncate;
    wq_in.word = {TAG_MID, half ? {head.data, low_data} : {32'h0, head.data}};
    if (head.last) wq_in.word[64+:TAG_W] = {1'b1, 3'(word_bytes - 4'd1)};
    else if (truncate) wq_in.word[64+:TAG_W] = TAG_TRUNC;
    case (state)
      W_DATA: begin
        if (head_valid && word_ok) begin
          beat_pop = 1'b1;
          if (completes) begin
            wq_push    = 1'b1;
            alloc_take = need_cell;
          end
        end
      end
      W_DROP, W_SKIP: beat_pop = head_valid;
      default: ;
    endcase
  end

  // Request admission once the previous frame is in the RAM
  assign admit_req  = (state == W_IDLE) && head_valid && !pub_active;
  assign admit_llid = head.llid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= W_IDLE;
      wr_llid     <= '0;
      tail_cell   <= '0;
      tail_off    <= '0;
      frame_bytes <= '0;
      cells_added <= '0;
      half        <= 1'b0;
      wend_valid  <= 1'b0;
      wend_llid   <= '0;
      wend_cell   <= '0;
      wend_off    <= '0;
      wend_bytes  <= '0;
      wend_cells  <= '0;
      drop_evt    <= 1'b0;
      drop_llid   <= '0;
      drop_bytes  <= '0;
      link_valid  <= 1'b0;
      link_cell   <= '0;
      link_next   <= '0;
      hold_valid  <= 1'b0;
      hold_from   <= '0;
      hold_to     <= '0;
    end else begin
      wend_valid <= 1'b0;
      drop_evt   <= 1'b0;
      link_valid <= 1'b0;
      case (state)
        W_IDLE: begin
          if (admit_req && admit_grant) begin
            state   <= W_WAIT;
            wr_llid <= head.llid;
          end
        end

        W_WAIT: begin
          frame_bytes <= '0;
          cells_added <= '0;
          half        <= 1'b0;
          if (admit_rsp_valid) begin
            hold_valid <= 1'b0;
            tail_cell  <= admit_rsp_cell;
            tail_off   <= admit_rsp_off;
            state      <= admit_rsp_ok ? W_DATA : W_DROP;
          end
        end

        W_DATA: begin
          if (beat_pop) begin
            frame_bytes <= bytes_next;
            half        <= !completes;
            if (completes) begin
              tail_cell <= word_cell;
              tail_off  <= word_off + 1'b1;
              if (need_cell) begin
                cells_added <= cells_added + 1'b1;
                link_valid  <= 1'b1;
                link_cell   <= tail_cell;
                link_next   <= alloc_cell;
                hold_valid  <= 1'b1;
                hold_from   <= tail_cell;
                hold_to     <= alloc_cell;
              end
            end
            if (head.last || truncate) begin
              wend_valid <= 1'b1;
              wend_llid  <= wr_llid;
              wend_cell  <= word_cell;
              wend_off   <= word_off + 1'b1;
              wend_bytes <= fbytes_t'(bytes_next);
              wend_cells <= cells_added + cells_t'(need_cell);
              state      <= head.last ? W_IDLE : W_SKIP;
            end
          end
        end

        W_DROP: begin
          if (beat_pop) begin
            frame_bytes <= (bytes_next < frame_bytes) ? 16'hffff : bytes_next;
            if (head.last) begin
              drop_evt   <= 1'b1;
              drop_llid  <= wr_llid;
              drop_bytes <= (bytes_next < frame_bytes) ? 16'hffff : bytes_next;
              state      <= W_IDLE;
            end
          end
        end

        W_SKIP: begin
          if (beat_pop && head.last) state <= W_IDLE;
        end

        default: state <= W_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == W_DATA && beat_pop && !completes) low_data <= head.data;
  end

  // Write a word when its bank is the writer's

  assign wq_pop     = (wq_count != '0) && (wq_head.off[0] == phase);
  assign bank_we    = wq_pop;
  assign bank_addr  = {wq_head.cell_ptr, wq_head.off[WORD_AW-1:1]};
  assign bank_wdata = wq_head.word;

  always_ff @(posedge clk) begin
    if (wq_push) wq_mem[wq_wptr] <= wq_in;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_wptr    <= '0;
      wq_rptr    <= '0;
      wq_count   <= '0;
      pub_active <= 1'b0;
      pub_cell   <= '0;
      pub_off    <= '0;
    end else begin
      if (wq_push) wq_wptr <= wq_wptr + 1'b1;
      if (wq_pop) wq_rptr <= wq_rptr + 1'b1;
      wq_count <= wq_count + (WQ_AW + 1)'(wq_push) - (WQ_AW + 1)'(wq_pop);

      // Publish how far the frame has reached the RAM
      if (state == W_WAIT && admit_rsp_valid && admit_rsp_ok) begin
        pub_active <= 1'b1;
        pub_cell   <= admit_rsp_cell;
        pub_off    <= admit_rsp_off;
      end else if (wq_pop) begin
        pub_active <= !wq_head.last;
        pub_cell   <= wq_head.cell_ptr;
        pub_off    <= wq_head.off + 1'b1;
      end
    end
  end

  assign busy = (state == W_WAIT) || (state == W_DATA) || pub_active || wend_valid;
  assign busy_llid = wr_llid;

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  // Check FIFO bounds
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(beat_push && beat_count == (BEAT_AW + 1)'(BEAT_DEPTH)));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(beat_pop && beat_count == '0));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(wq_push && wq_count == (WQ_AW + 1)'(WQ_DEPTH)));

  // Check that stalled AXI beats hold
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s_axis_tvalid && !s_axis_tready && core_ready |=> s_axis_tvalid);

  // Check admission order
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) admit_rsp_valid |-> wq_count == '0);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) (state == W_IDLE) && head_valid |-> head.sof);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) alloc_take |-> alloc_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) (state == W_DATA) && beat_pop && head.sof |-> frame_bytes == '0);
`endif

endmodule
