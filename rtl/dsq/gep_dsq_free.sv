// Downstream buffer free list

module gep_dsq_free
  import gep_dsq_pkg::*;
#(
    parameter int unsigned CELL_COUNT = CELLS
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Prefetched free cells
    output logic  alloc_valid,
    output cell_t alloc_cell,
    input  logic  alloc_take,

    // Link a new cell behind the writer's tail
    input logic  link_valid,
    input cell_t link_cell,
    input cell_t link_next,

    // Crossing read for the reader
    input  logic  xr_req,
    input  cell_t xr_cell,
    output logic  xr_valid,
    output cell_t xr_next,

    // Cells coming back: one cell from the reader, a chain from the queue pipeline
    input logic   ret_cell_valid,
    input cell_t  ret_cell,
    input logic   ret_chain_valid,
    input cell_t  ret_chain_head,
    input cell_t  ret_chain_tail,
    input cells_t ret_chain_cells,

    output cells_t free_cells
);

  localparam int unsigned PF_DEPTH = 4;
  localparam int unsigned PF_AW = 2;
  localparam int unsigned RET_DEPTH = 8;
  localparam int unsigned RET_AW = 3;

  typedef struct packed {
    cell_t  head;
    cell_t  tail;
    cells_t cells;
  } chain_t;

  localparam int unsigned RAM_AW = $clog2(CELL_COUNT);

  // Next-cell RAM

  logic  ram_re;
  cell_t ram_raddr;
  cell_t ram_rdata;
  logic  ram_we;
  cell_t ram_waddr;
  cell_t ram_wdata;

  gep_ram_1r1w #(
      .DEPTH(CELL_COUNT),
      .WIDTH(CELL_W)
  ) u_next (
      .clk  (clk),
      .re   (ram_re),
      .raddr(ram_raddr[RAM_AW-1:0]),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr[RAM_AW-1:0]),
      .wdata(ram_wdata)
  );

  logic               init_busy;
  cell_t              init_index;

  cell_t              list_head;
  cell_t              list_tail;
  cells_t             list_count;

  // Prefetch free cells

  cell_t              pf_mem     [PF_DEPTH];
  logic   [PF_AW-1:0] pf_wptr;
  logic   [PF_AW-1:0] pf_rptr;
  logic   [  PF_AW:0] pf_count;
  logic               pf_push;

  assign alloc_valid = (pf_count != '0);
  assign alloc_cell  = pf_mem[pf_rptr];

  // Queue returned cells, two a cycle

  chain_t              ret_mem       [RET_DEPTH];
  logic   [RET_AW-1:0] ret_wptr;
  logic   [RET_AW-1:0] ret_rptr;
  logic   [  RET_AW:0] ret_count;
  logic                ret_pop;
  chain_t              ret_head;
  cells_t              pending_cells;

  assign ret_head = ret_mem[ret_rptr];

  // Share the read port, crossing first
  logic  pop_busy;
  logic  pop_issue;
  logic  pop_s1;
  logic  pop_s2;
  logic  xr_s1;
  cell_t rdata_q;

  assign pop_issue = !init_busy && !xr_req && !pop_busy && (list_count >= cells_t'(2))
      && (pf_count < (PF_AW + 1)'(PF_DEPTH));
  assign ram_re = xr_req || pop_issue;
  assign ram_raddr = xr_req ? xr_cell : list_head;
  assign pf_push = pop_issue;
  assign xr_next = rdata_q;

  // Share the write port: walk, links, returns
  assign ret_pop = !init_busy && !link_valid && (ret_count != '0);

  always_comb begin
    ram_we    = 1'b0;
    ram_waddr = '0;
    ram_wdata = '0;
    if (init_busy) begin
      ram_we    = 1'b1;
      ram_waddr = init_index;
      ram_wdata = init_index + 1'b1;
    end else if (link_valid) begin
      ram_we    = 1'b1;
      ram_waddr = link_cell;
      ram_wdata = link_next;
    end else if (ret_pop && (list_count != '0)) begin
      ram_we    = 1'b1;
      ram_waddr = list_tail;
      ram_wdata = ret_head.head;
    end
  end

  always_ff @(posedge clk) begin
    rdata_q <= ram_rdata;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy  <= 1'b1;
      init_index <= '0;
      init_done  <= 1'b0;
      list_head  <= '0;
      list_tail  <= '0;
      list_count <= '0;
      pop_busy   <= 1'b0;
      pop_s1     <= 1'b0;
      pop_s2     <= 1'b0;
      xr_s1      <= 1'b0;
      xr_valid   <= 1'b0;
    end else begin
      // Walk the RAM into one chain of every cell
      if (init_busy) begin
        init_index <= init_index + 1'b1;
        if (init_index == cell_t'(CELL_COUNT - 1)) begin
          init_busy  <= 1'b0;
          init_done  <= 1'b1;
          list_head  <= '0;
          list_tail  <= cell_t'(CELL_COUNT - 1);
          list_count <= cells_t'(CELL_COUNT);
        end
      end else begin
        list_count <= list_count - cells_t'(pop_issue) + (ret_pop ? ret_head.cells : '0);
        if (ret_pop) begin
          list_tail <= ret_head.tail;
          if (list_count == '0) list_head <= ret_head.head;
        end
      end

      // Follow the head once its next pointer is back
      xr_s1    <= xr_req;
      xr_valid <= xr_s1;
      pop_s1   <= pop_issue;
      pop_s2   <= pop_s1;
      if (pop_issue) pop_busy <= 1'b1;
      if (pop_s2) begin
        pop_busy  <= 1'b0;
        list_head <= rdata_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pf_push) pf_mem[pf_wptr] <= list_head;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_wptr  <= '0;
      pf_rptr  <= '0;
      pf_count <= '0;
    end else begin
      if (pf_push) pf_wptr <= pf_wptr + 1'b1;
      if (alloc_take) pf_rptr <= pf_rptr + 1'b1;
      pf_count <= pf_count + (PF_AW + 1)'(pf_push) - (PF_AW + 1)'(alloc_take);
    end
  end

  // Return cells
  logic [1:0] ret_pushes;

  assign ret_pushes = 2'(ret_cell_valid) + 2'(ret_chain_valid);

  always_ff @(posedge clk) begin
    if (ret_cell_valid)
      ret_mem[ret_wptr] <= '{head: ret_cell, tail: ret_cell, cells: cells_t'(1)};
    if (ret_chain_valid) begin
      ret_mem[ret_wptr+RET_AW'(ret_cell_valid)] <= '{
          head: ret_chain_head,
          tail: ret_chain_tail,
          cells: ret_chain_cells
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_wptr      <= '0;
      ret_rptr      <= '0;
      ret_count     <= '0;
      pending_cells <= '0;
    end else begin
      ret_wptr <= ret_wptr + RET_AW'(ret_pushes);
      if (ret_pop) ret_rptr <= ret_rptr + 1'b1;
      ret_count <= ret_count + (RET_AW + 1)'(ret_pushes) - (RET_AW + 1)'(ret_pop);
      pending_cells <= pending_cells + (ret_cell_valid ? cells_t'(1) : '0)
          + (ret_chain_valid ? ret_chain_cells : '0) - (ret_pop ? ret_head.cells : '0);
    end
  end

  assign free_cells = list_count + cells_t'(pf_count);

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  // Count cells handed out
  cells_t used_cells;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) used_cells <= '0;
    else begin
      used_cells <= used_cells + cells_t'(alloc_take) - (ret_cell_valid ? cells_t'(1) : '0)
          - (ret_chain_valid ? ret_chain_cells : '0);
    end
  end

  // Check that every cell is free, on its way back or in a queue
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      init_done |-> 32'(list_count) + 32'(pf_count) + 32'(pending_cells) + 32'(used_cells) == CELL_COUNT);

  // Check FIFO bounds
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) 32'(ret_count) + 32'(ret_pushes) <= RET_DEPTH + 32'(ret_pop));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(alloc_take && pf_count == '0));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(pf_push && pf_count == (PF_AW + 1)'(PF_DEPTH)));

  // Check that a pop never meets a short list
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) pop_busy |-> list_count != '0);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) xr_req |-> !init_busy);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) ret_pop && (list_count == '0) |-> !pop_busy);
`endif

endmodule
