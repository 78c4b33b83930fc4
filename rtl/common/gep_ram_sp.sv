// Single-port RAM wrapper

module gep_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter bit          MACRO = 1'b1
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned AW = $clog2(DEPTH);

  // Macros replace the array in synthesis builds
`ifdef GEP_MACROS
  localparam bit UseMacro = MACRO || (DEPTH * WIDTH > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    // Pick the tile shape
    localparam int unsigned TILE_D = (DEPTH >= 2048) ? 2048 : 256;
    localparam int unsigned TILE_W = (DEPTH >= 2048) ? 39 : 32;
    localparam int unsigned TILE_AW = $clog2(TILE_D);
    localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [       ROWS-1:0][COLS*TILE_W-1:0] tile_rdata;
    logic [COLS*TILE_W-1:0]                  wdata_wide;
    logic [      ROW_W-1:0]                  row_q;

    assign wdata_wide = {{(COLS * TILE_W - WIDTH) {1'b0}}, wdata};

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_sel;
      logic [TILE_AW-1:0] tile_addr;

      if (ROWS > 1) begin : g_sel
        assign row_sel = (addr[AW-1:TILE_AW] == row[AW-TILE_AW-1:0]);
      end else begin : g_one
        assign row_sel = 1'b1;
      end
      assign tile_addr = TILE_AW'(addr);

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (DEPTH >= 2048) begin : g_big
          fakeram7_2048x39 u_ram (
              .clk    (clk),
              .ce_in  (en && row_sel),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_wide[col*TILE_W+:TILE_W]),
              .rd_out (tile_rdata[row][col*TILE_W+:TILE_W])
          );
        end else begin : g_small
          fakeram7_256x32 u_ram (
              .clk    (clk),
              .ce_in  (en && row_sel),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_wide[col*TILE_W+:TILE_W]),
              .rd_out (tile_rdata[row][col*TILE_W+:TILE_W])
          );
        end
      end
    end

    // Remember the row read for the output mux
    if (ROWS > 1) begin : g_row_q
      always_ff @(posedge clk) begin
        if (en && !we) row_q <= ROW_W'(addr >> TILE_AW);
      end
    end else begin : g_row_zero
      assign row_q = '0;
    end

    assign rdata = WIDTH'(tile_rdata[row_q]);
  end else begin : g_behavioral
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) mem[addr] <= wdata;
        else rdata <= mem[addr];
      end
    end
  end

endmodule
