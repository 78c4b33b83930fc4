// Downstream buffer definitions

package gep_dsq_pkg;

  import gep_pkg::*;

  // Cells and words
  localparam int unsigned CELLS = 1024;
  localparam int unsigned CELL_W = 10;
  localparam int unsigned CELL_WORDS = 32;
  localparam int unsigned OFF_W = 6;
  localparam int unsigned BANK_AW = CELL_W + 4;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned WORD_W = 64 + TAG_W;

  // Queue counts
  localparam int unsigned FRAMES_W = 16;
  localparam int unsigned CELLS_W = 11;
  localparam int unsigned QBYTES_W = 18;
  localparam int unsigned FBYTES_W = 11;
  localparam int unsigned THR_W = 11;
  localparam int unsigned QIDX_W = 10;

  // A maximum frame spans 8 cells, and the free list always keeps one back
  localparam int unsigned ADMIT_CELLS = 9;

  typedef logic [CELL_W-1:0] cell_t;
  typedef logic [OFF_W-1:0] off_t;
  typedef logic [FBYTES_W-1:0] fbytes_t;
  typedef logic [CELLS_W-1:0] cells_t;
  typedef logic [QIDX_W-1:0] qidx_t;
  typedef logic [WORD_W-1:0] word_t;

  // Word tags: 0000 inside a frame, 1nnn last word with nnn+1 bytes,
  // 0001 last word of a truncated frame (8 bytes, error)
  localparam logic [TAG_W-1:0] TAG_MID = 4'b0000;
  localparam logic [TAG_W-1:0] TAG_TRUNC = 4'b0001;

  // Queue table entry, open in bit 0
  typedef struct packed {
    logic [QBYTES_W-1:0] bytes;
    cells_t              cells;
    logic [FRAMES_W-1:0] frames;
    off_t                tail_off;
    cell_t               tail_cell;
    off_t                head_off;
    cell_t               head_cell;
    logic                has_cell;
    logic                xoff;
    logic                writing;
    logic                open;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  typedef struct packed {
    logic [THR_W-1:0] xon;
    logic [THR_W-1:0] xoff;
    logic [THR_W-1:0] drop;
  } thr_t;

  localparam thr_t THR_RESET = '{xon: 11'd0, xoff: 11'd2047, drop: 11'd1024};

  // Operations of the queue pipeline
  typedef enum logic [3:0] {
    OP_NONE   = 4'd0,
    OP_ADMIT  = 4'd1,
    OP_WEND   = 4'd2,
    OP_RSTART = 4'd3,
    OP_REND   = 4'd4,
    OP_OPEN   = 4'd5,
    OP_CLOSE  = 4'd6,
    OP_FLUSH  = 4'd7,
    OP_CFG    = 4'd8
  } op_e;

  typedef struct packed {
    op_e       kind;
    qidx_t     qidx;
    logic      bad;
    gep_llid_t llid;
    cell_t     cell_ptr;
    off_t      off;
    fbytes_t   fbytes;
    cells_t    ncells;
  } op_t;

  // Buffer word on its way out
  typedef struct packed {
    logic [63:0] data;
    logic [3:0]  nbytes;
    logic        last;
    logic        err;
    logic        sof;
    gep_llid_t   llid;
  } out_word_t;

  function automatic logic [2:0] keep_bytes(logic [3:0] keep);
    case (keep)
      4'b0001: return 3'd1;
      4'b0011: return 3'd2;
      4'b0111: return 3'd3;
      default: return 3'd4;
    endcase
  endfunction

  function automatic logic [3:0] keep_mask(logic [3:0] nbytes);
    case (nbytes)
      4'd1: return 4'b0001;
      4'd2: return 4'b0011;
      4'd3: return 4'b0111;
      default: return 4'b1111;
    endcase
  endfunction

endpackage
