// Single-port RAM wrapper

module gep_ram_sp #(
    parameter int unsigned DEPTH   = 256,
    parameter int unsigned WIDTH   = 32,
    parameter bit          MACRO   = 1'b1,
    parameter int unsigned LATENCY = 1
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

  // Macros of the kit, one-port first, then the 1R1W register files
  localparam int unsigned KINDS = 12;

  // Cost a tiling by the floorplan footprint of each macro with the 6 um
  // placement halo of the layout, in units of 0.01 um^2, because the halo and
  // not the Liberty area is what a small macro costs. Each row beyond the
  // first adds a 2:1 multiplexer (about 0.2 um^2) to every data bit.
  localparam int unsigned HALO = 600;
  localparam int unsigned MUX_COST = 20;

  // Look up the shape of a kit macro
  function automatic int unsigned kit_depth(int unsigned kind);
    case (kind)
      0: return 2048;
      1, 4, 5: return 256;
      3, 9: return 128;
      11: return 32;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned kit_width(int unsigned kind);
    case (kind)
      0: return 39;
      1, 2: return 256;
      4: return 32;
      5: return 34;
      6: return 28;
      7: return 25;
      8: return 21;
      11: return 46;
      default: return 64;
    endcase
  endfunction

  // Take the footprint from the LEF size in 10 nm units
  function automatic int unsigned kit_footprint(int unsigned kind);
    int unsigned size_x;
    int unsigned size_y;
    case (kind)
      0: begin
        size_x = 2033;
        size_y = 16660;
      end
      1: begin
        size_x = 3325;
        size_y = 8400;
      end
      2: begin
        size_x = 3325;
        size_y = 4680;
      end
      3: begin
        size_x = 1672;
        size_y = 2160;
      end
      4: begin
        size_x = 836;
        size_y = 4200;
      end
      5: begin
        size_x = 893;
        size_y = 4200;
      end
      6: begin
        size_x = 1463;
        size_y = 600;
      end
      7: begin
        size_x = 1311;
        size_y = 600;
      end
      8: begin
        size_x = 551;
        size_y = 1120;
      end
      9: begin
        size_x = 836;
        size_y = 3360;
      end
      10: begin
        size_x = 836;
        size_y = 2800;
      end
      default: begin
        size_x = 608;
        size_y = 1680;
      end
    endcase
    return (size_x + 2 * HALO) * (size_y + 2 * HALO) / 100;
  endfunction

  // Allow full rows of one macro and a last row of another for the rest
  function automatic bit tiling_valid(int unsigned full_kind, int unsigned last_kind);
    int unsigned rest = DEPTH % kit_depth(full_kind);
    if (rest == 0 || DEPTH < kit_depth(full_kind)) return full_kind == last_kind;
    return kit_depth(last_kind) >= rest;
  endfunction

  // Cost the macros and the read multiplexer
  function automatic int unsigned tiling_cost(int unsigned full_kind, int unsigned last_kind);
    int unsigned full_rows = DEPTH / kit_depth(full_kind);
    int unsigned rows = (DEPTH + kit_depth(full_kind) - 1) / kit_depth(full_kind);
    int unsigned full_cols = (WIDTH + kit_width(full_kind) - 1) / kit_width(full_kind);
    int unsigned last_cols = (WIDTH + kit_width(last_kind) - 1) / kit_width(last_kind);
    int unsigned cost;
    cost = full_rows * full_cols * kit_footprint(full_kind) + (rows - 1) * WIDTH * MUX_COST;
    if (rows > full_rows) cost += last_cols * kit_footprint(last_kind);
    return cost;
  endfunction

  // Find the cheapest tiling, coded as full kind times KINDS plus last kind
  function automatic int unsigned pick_tiling();
    int unsigned best_cost = '1;
    int unsigned best = 0;
    for (int unsigned full_kind = 0; full_kind < KINDS; full_kind++) begin
      for (int unsigned last_kind = 0; last_kind < KINDS; last_kind++) begin
        if (tiling_valid(
                full_kind, last_kind
            ) && tiling_cost(
                full_kind, last_kind
            ) < best_cost) begin
          best_cost = tiling_cost(full_kind, last_kind);
          best = full_kind * KINDS + last_kind;
        end
      end
    end
    return best;
  endfunction

  logic [WIDTH-1:0] read_word;

  if (UseMacro) begin : g_macro
    localparam int unsigned TILING = pick_tiling();
    localparam int unsigned FULL_KIND = TILING / KINDS;
    localparam int unsigned LAST_KIND = TILING % KINDS;
    localparam int unsigned TILE_D = kit_depth(FULL_KIND);
    localparam int unsigned TILE_AW = $clog2(TILE_D);
    localparam int unsigned FULL_ROWS = DEPTH / TILE_D;
    localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [2**ROW_W-1:0][WIDTH-1:0] row_rdata;
    logic [   ROW_W-1:0]            row_q;

    for (genvar row = 0; row < 2 ** ROW_W; row++) begin : g_row
      if (row < ROWS) begin : g_tiles
        localparam int unsigned KIND = (row < FULL_ROWS) ? FULL_KIND : LAST_KIND;
        localparam int unsigned KIND_W = kit_width(KIND);
        localparam int unsigned KIND_AW = $clog2(kit_depth(KIND));
        localparam int unsigned COLS = (WIDTH + KIND_W - 1) / KIND_W;
        localparam int unsigned LOW_W = (AW < TILE_AW) ? ((AW < KIND_AW) ? AW : KIND_AW) :
            ((TILE_AW < KIND_AW) ? TILE_AW : KIND_AW);

        logic                   row_sel;
        logic                   tile_ce;
        logic [    KIND_AW-1:0] tile_addr;
        logic [COLS*KIND_W-1:0] tile_wdata;
        logic [COLS*KIND_W-1:0] tile_rdata;

        if (ROWS > 1) begin : g_sel
          assign row_sel = (addr[AW-1:TILE_AW] == ROW_W'(row));
        end else begin : g_one
          assign row_sel = 1'b1;
        end

        assign tile_ce    = en && row_sel;
        assign tile_addr  = KIND_AW'(addr[LOW_W-1:0]);
        assign tile_wdata = (COLS * KIND_W)'(wdata);
        assign row_rdata[row] = WIDTH'(tile_rdata);

        if (COLS * KIND_W > WIDTH) begin : g_pad
          logic unused_pad;
          assign unused_pad = ^tile_rdata[COLS*KIND_W-1:WIDTH];
        end

        for (genvar col = 0; col < COLS; col++) begin : g_col
          if (KIND == 0) begin : g_2048x39
            fakeram7_2048x39 u_ram (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[col*KIND_W+:KIND_W]),
                .rd_out (tile_rdata[col*KIND_W+:KIND_W])
            );
          end else if (KIND == 1) begin : g_256x256
            fakeram7_256x256 u_ram (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[col*KIND_W+:KIND_W]),
                .rd_out (tile_rdata[col*KIND_W+:KIND_W])
            );
          end else if (KIND == 2) begin : g_64x256
            fakeram7_64x256 u_ram (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[col*KIND_W+:KIND_W]),
                .rd_out (tile_rdata[col*KIND_W+:KIND_W])
            );
          end else if (KIND == 3) begin : g_128x64
            fakeram7_128x64 u_ram (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[col*KIND_W+:KIND_W]),
                .rd_out (tile_rdata[col*KIND_W+:KIND_W])
            );
          end else if (KIND == 4) begin : g_256x32
            fakeram7_256x32 u_ram (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[col*KIND_W+:KIND_W]),
                .rd_out (tile_rdata[col*KIND_W+:KIND_W])
            );
          end else if (KIND == 5) begin : g_256x34
            fakeram7_256x34 u_ram (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[col*KIND_W+:KIND_W]),
                .rd_out (tile_rdata[col*KIND_W+:KIND_W])
            );
          end else if (KIND == 6) begin : g_64x28
            fakeram7_64x28 u_ram (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[col*KIND_W+:KIND_W]),
                .rd_out (tile_rdata[col*KIND_W+:KIND_W])
            );
          end else if (KIND == 7) begin : g_64x25
            fakeram7_64x25 u_ram (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[col*KIND_W+:KIND_W]),
                .rd_out (tile_rdata[col*KIND_W+:KIND_W])
            );
          end else if (KIND == 8) begin : g_64x21
            fakeram7_64x21 u_ram (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[col*KIND_W+:KIND_W]),
                .rd_out (tile_rdata[col*KIND_W+:KIND_W])
            );
          end else if (KIND == 9) begin : g_rf128x64
            fakeregfile_128x64 u_ram (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (tile_ce && !we),
                .raddr_in (tile_addr),
                .rdata_out(tile_rdata[col*KIND_W+:KIND_W]),
                .wen_in   (tile_ce && we),
                .waddr_in (tile_addr),
                .wdata_in (tile_wdata[col*KIND_W+:KIND_W]),
                .wmask_in ({KIND_W{1'b1}})
            );
          end else if (KIND == 10) begin : g_rf64x64
            fakeregfile_64x64 u_ram (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (tile_ce && !we),
                .raddr_in (tile_addr),
                .rdata_out(tile_rdata[col*KIND_W+:KIND_W]),
                .wen_in   (tile_ce && we),
                .waddr_in (tile_addr),
                .wdata_in (tile_wdata[col*KIND_W+:KIND_W]),
                .wmask_in ({KIND_W{1'b1}})
            );
          end else begin : g_rf32x46
            fakeregfile_32x46 u_ram (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (tile_ce && !we),
                .raddr_in (tile_addr),
                .rdata_out(tile_rdata[col*KIND_W+:KIND_W]),
                .wen_in   (tile_ce && we),
                .waddr_in (tile_addr),
                .wdata_in (tile_wdata[col*KIND_W+:KIND_W]),
                .wmask_in ({KIND_W{1'b1}})
            );
          end
        end
      end else begin : g_empty
        assign row_rdata[row] = '0;
      end
    end

    // Remember the row read for the output multiplexer
    if (ROWS > 1) begin : g_row_q
      always_ff @(posedge clk) begin
        if (en && !we) row_q <= addr[AW-1:TILE_AW];
      end
    end else begin : g_row_zero
      assign row_q = '0;
    end

    assign read_word = row_rdata[row_q];
  end else begin : g_behavioral
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) mem[addr] <= wdata;
        else read_word <= mem[addr];
      end
    end
  end

  // Register the read data once more where the user asks for two cycles
  if (LATENCY > 1) begin : g_output_reg
    always_ff @(posedge clk) begin
      rdata <= read_word;
    end
  end else begin : g_output_wire
    assign rdata = read_word;
  end

endmodule
