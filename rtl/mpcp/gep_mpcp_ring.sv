// Free-LLID ring

module gep_mpcp_ring
  import gep_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   init_busy,
    input logic [CFG.llid_aw-1:0] init_idx,
    input logic                   enable,

    // Return and take LLIDs
    input  logic                   push,
    input  logic [CFG.llid_aw-1:0] push_llid,
    input  logic                   pop,
    output logic [CFG.llid_aw-1:0] free_llid,
    output logic                   free_empty,
    output logic [           15:0] free_count,

    // Software read of one ring slot
    input  logic                   sw_read,
    input  logic [CFG.llid_aw-1:0] sw_index,
    output logic                   sw_ack,
    output logic [CFG.llid_aw-1:0] sw_rdata
);

  localparam int unsigned LLIDS = CFG.llids;
  localparam int unsigned AW = CFG.llid_aw;

  typedef logic [AW-1:0] index_t;

  logic          ring_re;
  index_t        ring_raddr;
  index_t        ring_rdata;
  logic          ring_we;
  index_t        ring_waddr;
  index_t        ring_wdata;
  index_t        head;
  index_t        tail;
  logic   [AW:0] count;
  logic          fetching;
  logic          fetch;
  logic   [ 1:0] prefetched;
  logic          unused_full;

  gep_ram_1r1w #(
      .DEPTH(LLIDS),
      .WIDTH(AW)
  ) u_ring (
      .clk  (clk),
      .re   (ring_re),
      .raddr(ring_raddr),
      .rdata(ring_rdata),
      .we   (ring_we),
      .waddr(ring_waddr),
      .wdata(ring_wdata)
  );

  // Keep two LLIDs ready so a REGISTER_REQ takes one in its issue cycle
  assign fetch = enable && (count != '0) && !sw_read && ({1'b0, prefetched} + 3'(fetching) < 3'd2);

  always_comb begin
    ring_re    = fetch || sw_read;
    ring_raddr = sw_read ? sw_index : head;
    ring_we    = init_busy || push;
    ring_waddr = init_busy ? init_idx : tail;
    ring_wdata = init_busy ? init_idx : push_llid;
  end

  // Move head, tail and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head     <= '0;
      tail     <= '0;
      count    <= '0;
      fetching <= 1'b0;
      sw_ack   <= 1'b0;
    end else if (init_busy) begin
      count <= (AW + 1)'(LLIDS);
    end else begin
      fetching <= fetch;
      sw_ack   <= sw_read;
      if (fetch) head <= (head == index_t'(LLIDS - 1)) ? '0 : head + 1'b1;
      if (push) tail <= (tail == index_t'(LLIDS - 1)) ? '0 : tail + 1'b1;
      count <= count + (AW + 1)'(push) - (AW + 1)'(fetch);
    end
  end

  // Register fetched LLIDs before use
  gep_fifo #(
      .WIDTH(AW),
      .DEPTH(2)
  ) u_ready (
      .clk  (clk),
      .rst_n(rst_n),
      .push (fetching),
      .wdata(ring_rdata),
      .pop  (pop),
      .rdata(free_llid),
      .empty(free_empty),
      .full (unused_full),
      .count(prefetched)
  );

  assign sw_rdata   = ring_rdata;
  assign free_count = 16'(count) + 16'(prefetched) + 16'(fetching);

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) push |-> count < (AW + 1)'(LLIDS));
  a_pop_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) pop |-> !free_empty);
  a_no_read_clash :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) sw_ack |-> !fetching);
`endif

endmodule
