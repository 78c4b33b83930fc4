// Dual-port RAM wrapper, one read and one write port

module gep_ram_1r1w #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter bit          MACRO = 1'b1
) (
    input  logic                     clk,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata
);

  localparam int unsigned AW = $clog2(DEPTH);

  // Macros replace the array in synthesis builds
`ifdef GEP_MACROS
  localparam bit UseMacro = MACRO || (DEPTH * WIDTH > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    localparam int unsigned TILE_D = (DEPTH >= 128) ? 128 : 64;
    localparam int unsigned TILE_W = 64;
    localparam int unsigned TILE_AW = $clog2(TILE_D);
    localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [       ROWS-1:0][COLS*TILE_W-1:0] tile_rdata;
    logic [COLS*TILE_W-1:0]                  wdata_wide;
    logic [      ROW_W-1:0]                  row_q;

    assign wdata_wide = {{(COLS * TILE_W - WIDTH) {1'b0}}, wdata};

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic rsel;
      logic wsel;

      if (ROWS > 1) begin : g_sel
        assign rsel = (raddr[AW-1:TILE_AW] == row[AW-TILE_AW-1:0]);
        assign wsel = (waddr[AW-1:TILE_AW] == row[AW-TILE_AW-1:0]);
      end else begin : g_one
        assign rsel = 1'b1;
        assign wsel = 1'b1;
      end

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (TILE_D == 128) begin : g_128
          fakeregfile_128x64 u_ram (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (re && rsel),
              .raddr_in (TILE_AW'(raddr)),
              .rdata_out(tile_rdata[row][col*TILE_W+:TILE_W]),
              .wen_in   (we && wsel),
              .waddr_in (TILE_AW'(waddr)),
              .wdata_in (wdata_wide[col*TILE_W+:TILE_W]),
              .wmask_in ({TILE_W{1'b1}})
          );
        end else begin : g_64
          fakeregfile_64x64 u_ram (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (re && rsel),
              .raddr_in (TILE_AW'(raddr)),
              .rdata_out(tile_rdata[row][col*TILE_W+:TILE_W]),
              .wen_in   (we && wsel),
              .waddr_in (TILE_AW'(waddr)),
              .wdata_in (wdata_wide[col*TILE_W+:TILE_W]),
              .wmask_in ({TILE_W{1'b1}})
          );
        end
      end
    end

    // Remember the row read for the output mux
    if (ROWS > 1) begin : g_row_q
      always_ff @(posedge clk) begin
        if (re) row_q <= ROW_W'(raddr >> TILE_AW);
      end
    end else begin : g_row_zero
      assign row_q = '0;
    end

    assign rdata = WIDTH'(tile_rdata[row_q]);
  end else begin : g_behavioral
    logic [WIDTH-1:0] mem[DEPTH];

    // Read returns the old word when both ports meet on one address
    always_ff @(posedge clk) begin
      if (re) rdata <= mem[raddr];
      if (we) mem[waddr] <= wdata;
    end
  end

endmodule
