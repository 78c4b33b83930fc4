// Downstream buffer counter events

module gep_dsq_count
  import gep_pkg::*;
  import gep_dsq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ingress drops and the reset discard
    input logic             drop_evt,
    input gep_llid_t        drop_llid,
    input logic      [15:0] drop_bytes,
    input logic             discard_evt,

    // Bytes of a flushed queue
    input  logic                     flush_go,
    input  gep_llid_t                flush_llid,
    input  logic      [QBYTES_W-1:0] flush_bytes,
    output logic                     flush_busy,

    output gep_cnt_evt_t cnt_evt
);

  localparam int unsigned CNT_DEPTH = 4;

  gep_cnt_evt_t                cnt_mem      [CNT_DEPTH];
  logic         [         1:0] cnt_wptr;
  logic         [         1:0] cnt_rptr;
  logic         [         2:0] cnt_count;
  logic                        cnt_push;
  gep_cnt_evt_t                cnt_in;
  logic                        chunk_push;
  logic         [QBYTES_W-1:0] chunk_left;
  gep_llid_t                   chunk_llid;
  gep_len_t                    chunk_amount;

  assign chunk_amount = (chunk_left > QBYTES_W'(16'hffff)) ? 16'hffff : gep_len_t'(chunk_left);
  assign chunk_push   = flush_busy && !drop_evt && !discard_evt && (cnt_count < 3'(CNT_DEPTH));

  always_comb begin
    cnt_push = 1'b1;
    cnt_in = '0;
    cnt_in.valid = 1'b1;
    if (drop_evt) begin
      cnt_in.id     = CNT_DSQ_DROP;
      cnt_in.llid   = drop_llid;
      cnt_in.amount = drop_bytes;
    end else if (discard_evt) begin
      cnt_in.id   = CNT_DSQ_RESET_DISCARD;
      cnt_in.llid = LLID_BCAST;
    end else if (chunk_push) begin
      cnt_in.id     = CNT_DSQ_FLUSH;
      cnt_in.llid   = chunk_llid;
      cnt_in.amount = chunk_amount;
    end else begin
      cnt_push = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cnt_push) cnt_mem[cnt_wptr] <= cnt_in;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_wptr   <= '0;
      cnt_rptr   <= '0;
      cnt_count  <= '0;
      cnt_evt    <= '0;
      flush_busy <= 1'b0;
      chunk_left <= '0;
      chunk_llid <= '0;
    end else begin
      cnt_evt <= '0;
      if (cnt_count != '0) begin
        cnt_evt  <= cnt_mem[cnt_rptr];
        cnt_rptr <= cnt_rptr + 1'b1;
      end
      if (cnt_push) cnt_wptr <= cnt_wptr + 1'b1;
      cnt_count <= cnt_count + 3'(cnt_push) - 3'(cnt_count != '0);

      // Split a large flush into events of at most 65,535 bytes
      if (flush_go) begin
        flush_busy <= 1'b1;
        chunk_left <= flush_bytes;
        chunk_llid <= flush_llid;
      end else if (chunk_push) begin
        chunk_left <= chunk_left - QBYTES_W'(chunk_amount);
        if (chunk_left == QBYTES_W'(chunk_amount)) flush_busy <= 1'b0;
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

  // Check the FIFO bound
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(cnt_push && cnt_count == 3'(CNT_DEPTH)));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) flush_go |-> !flush_busy);
`endif

endmodule
