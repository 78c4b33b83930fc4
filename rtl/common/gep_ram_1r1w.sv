// Dual-port RAM wrapper, one read and one write port

module gep_ram_1r1w #(
    parameter int unsigned DEPTH   = 256,
    parameter int unsigned WIDTH   = 32,
    parameter bit          MACRO   = 1'b1,
    parameter int unsigned LATENCY = 1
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

  // Register files of the kit
  localparam int unsigned KINDS = 3;

  // Cost a tiling by the floorplan footprint of each macro with the 6 um
  // placement halo of the layout, in units of 0.01 um^2, because the halo and
  // not the Liberty area is what a small macro costs. Each row or folded entry
  // beyond the first adds a 2:1 multiplexer (about 0.2 um^2) to every data bit.
  localparam int unsigned HALO = 600;
  localparam int unsigned MUX_COST = 20;

  // Look up the shape of a kit macro
  function automatic int unsigned kit_depth(int unsigned kind);
    case (kind)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned kit_width(int unsigned kind);
    case (kind)
      0, 1: return 64;
      default: return 46;
    endcase
  endfunction

  // Take the footprint from the LEF size in 10 nm units
  function automatic int unsigned kit_footprint(int unsigned kind);
    int unsigned size_x;
    int unsigned size_y;
    case (kind)
      0: begin
        size_x = 836;
        size_y = 3360;
      end
      1: begin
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

  // Allow full rows of one macro, each word holding FOLD entries side by side,
  // and a last row of another macro for the rest
  localparam int unsigned FOLDS = 7;

  function automatic bit tiling_valid(int unsigned full_kind, int unsigned last_kind,
                                      int unsigned fold);
    int unsigned span = kit_depth(full_kind) * fold;
    int unsigned rest = DEPTH % span;
    if (fold > 1 && (fold * WIDTH > kit_width(full_kind) || DEPTH < span)) return 1'b0;
    if (rest == 0 || DEPTH < span) return full_kind == last_kind;
    return kit_depth(last_kind) >= rest;
  endfunction

  // Cost the macros and the read multiplexer
  function automatic int unsigned tiling_cost(int unsigned full_kind, int unsigned last_kind,
                                              int unsigned fold);
    int unsigned span = kit_depth(full_kind) * fold;
    int unsigned full_rows = DEPTH / span;
    int unsigned rows = (DEPTH + span - 1) / span;
    int unsigned full_cols = (WIDTH + kit_width(full_kind) - 1) / kit_width(full_kind);
    int unsigned last_cols = (WIDTH + kit_width(last_kind) - 1) / kit_width(last_kind);
    int unsigned cost;
    cost = full_rows * full_cols * kit_footprint(full_kind) + (rows + fold - 2) * WIDTH * MUX_COST;
    if (rows > full_rows) cost += last_cols * kit_footprint(last_kind);
    return cost;
  endfunction

  // Find the cheapest tiling, coded as (full kind * KINDS + last kind) * FOLDS
  // plus log2 of the fold
  function automatic int unsigned pick_tiling();
    int unsigned best_cost = '1;
    int unsigned best = 0;
    for (int unsigned full_kind = 0; full_kind < KINDS; full_kind++) begin
      for (int unsigned last_kind = 0; last_kind < KINDS; last_kind++) begin
        for (int unsigned fold_w = 0; fold_w < FOLDS; fold_w++) begin
          if (tiling_valid(
                  full_kind, last_kind, 2 ** fold_w
              ) && tiling_cost(
                  full_kind, last_kind, 2 ** fold_w
              ) < best_cost) begin
            best_cost = tiling_cost(full_kind, last_kind, 2 ** fold_w);
            best = (full_kind * KINDS + last_kind) * FOLDS + fold_w;
          end
        end
      end
    end
    return best;
  endfunction

  logic [WIDTH-1:0] read_word;

  if (UseMacro) begin : g_macro
    localparam int unsigned TILING = pick_tiling();
    localparam int unsigned FULL_KIND = TILING / FOLDS / KINDS;
    localparam int unsigned LAST_KIND = TILING / FOLDS % KINDS;
    localparam int unsigned FOLD_W = TILING % FOLDS;
    localparam int unsigned FOLD = 2 ** FOLD_W;
    localparam int unsigned TILE_AW = $clog2(kit_depth(FULL_KIND));
    localparam int unsigned ROW_SHIFT = TILE_AW + FOLD_W;
    localparam int unsigned SPAN = 2 ** ROW_SHIFT;
    localparam int unsigned FULL_ROWS = DEPTH / SPAN;
    localparam int unsigned ROWS = (DEPTH + SPAN - 1) / SPAN;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned SLOT_W = (FOLD > 1) ? FOLD_W : 1;

    logic [2**ROW_W-1:0][WIDTH-1:0] row_rdata;
    logic [   ROW_W-1:0]            row_q;
    logic [  SLOT_W-1:0]            write_slot;
    logic [  SLOT_W-1:0]            slot_q;

    for (genvar row = 0; row < 2 ** ROW_W; row++) begin : g_row
      if (row < ROWS) begin : g_tiles
        localparam bit FOLDED = (row < FULL_ROWS) && (FOLD > 1);
        localparam int unsigned KIND = (row < FULL_ROWS) ? FULL_KIND : LAST_KIND;
        localparam int unsigned KIND_W = kit_width(KIND);
        localparam int unsigned KIND_AW = $clog2(kit_depth(KIND));
        localparam int unsigned COLS = (WIDTH + KIND_W - 1) / KIND_W;
        localparam int unsigned LOW_W = (AW < ROW_SHIFT) ? ((AW < KIND_AW) ? AW : KIND_AW) :
            ((ROW_SHIFT < KIND_AW) ? ROW_SHIFT : KIND_AW);

        logic                   read_sel;
        logic                   write_sel;
        logic [    KIND_AW-1:0] tile_raddr;
        logic [    KIND_AW-1:0] tile_waddr;
        logic [COLS*KIND_W-1:0] tile_wdata;
        logic [COLS*KIND_W-1:0] tile_wmask;
        logic [COLS*KIND_W-1:0] tile_rdata;

        if (ROWS > 1) begin : g_sel
          assign read_sel  = (raddr[AW-1:ROW_SHIFT] == ROW_W'(row));
          assign write_sel = (waddr[AW-1:ROW_SHIFT] == ROW_W'(row));
        end else begin : g_one
          assign read_sel  = 1'b1;
          assign write_sel = 1'b1;
        end

        // Write one entry of a folded word through the mask
        if (FOLDED) begin : g_folded
          for (genvar slot = 0; slot < FOLD; slot++) begin : g_slot
            assign tile_wdata[slot*WIDTH+:WIDTH] = wdata;
            assign tile_wmask[slot*WIDTH+:WIDTH] = {WIDTH{write_slot == SLOT_W'(slot)}};
          end

          if (KIND_W > FOLD * WIDTH) begin : g_spare
            assign tile_wdata[KIND_W-1:FOLD*WIDTH] = '0;
            assign tile_wmask[KIND_W-1:FOLD*WIDTH] = '0;
          end

          assign tile_raddr     = raddr[TILE_AW-1:0];
          assign tile_waddr     = waddr[TILE_AW-1:0];
          assign row_rdata[row] = tile_rdata[slot_q*WIDTH+:WIDTH];

          if (KIND_W > FOLD * WIDTH) begin : g_pad
            logic unused_pad;
            assign unused_pad = ^tile_rdata[KIND_W-1:FOLD*WIDTH];
          end
        end else begin : g_plain
          assign tile_raddr     = KIND_AW'(raddr[LOW_W-1:0]);
          assign tile_waddr     = KIND_AW'(waddr[LOW_W-1:0]);
          assign tile_wdata     = (COLS * KIND_W)'(wdata);
          assign tile_wmask     = '1;
          assign row_rdata[row] = WIDTH'(tile_rdata);

          if (COLS * KIND_W > WIDTH) begin : g_pad
            logic unused_pad;
            assign unused_pad = ^tile_rdata[COLS*KIND_W-1:WIDTH];
          end
        end

        for (genvar col = 0; col < COLS; col++) begin : g_col
          if (KIND == 0) begin : g_128x64
            fakeregfile_128x64 u_ram (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (re && read_sel),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata[col*KIND_W+:KIND_W]),
                .wen_in   (we && write_sel),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata[col*KIND_W+:KIND_W]),
                .wmask_in (tile_wmask[col*KIND_W+:KIND_W])
            );
          end else if (KIND == 1) begin : g_64x64
            fakeregfile_64x64 u_ram (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (re && read_sel),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata[col*KIND_W+:KIND_W]),
                .wen_in   (we && write_sel),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata[col*KIND_W+:KIND_W]),
                .wmask_in (tile_wmask[col*KIND_W+:KIND_W])
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_ram (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (re && read_sel),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata[col*KIND_W+:KIND_W]),
                .wen_in   (we && write_sel),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata[col*KIND_W+:KIND_W]),
                .wmask_in (tile_wmask[col*KIND_W+:KIND_W])
            );
          end
        end
      end else begin : g_empty
        assign row_rdata[row] = '0;
      end
    end

    // Remember the row and the entry of a folded word read for the output multiplexer
    if (ROWS > 1) begin : g_row_q
      always_ff @(posedge clk) begin
        if (re) row_q <= raddr[AW-1:ROW_SHIFT];
      end
    end else begin : g_row_zero
      assign row_q = '0;
    end

    if (FOLD > 1) begin : g_slot_q
      assign write_slot = waddr[ROW_SHIFT-1:TILE_AW];

      always_ff @(posedge clk) begin
        if (re) slot_q <= raddr[ROW_SHIFT-1:TILE_AW];
      end
    end else begin : g_slot_zero
      assign write_slot = '0;
      assign slot_q     = '0;

      logic unused_slot;
      assign unused_slot = ^{write_slot, slot_q};
    end

    assign read_word = row_rdata[row_q];
  end else begin : g_behavioral
    logic [WIDTH-1:0] mem[DEPTH];

    // Read returns the old word when both ports meet on one address
    always_ff @(posedge clk) begin
      if (re) read_word <= mem[raddr];
      if (we) mem[waddr] <= wdata;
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
