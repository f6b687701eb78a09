package mgz_ram_pkg;

  // arrays up to this size stay in flops
  localparam int unsigned FLOP_BITS = 4096;

  // what a read of the word being written in the same cycle returns
  typedef enum logic [1:0] {
    RDW_NEVER,
    RDW_UNDEFINED,
    RDW_NEW_DATA
  } read_during_write_e;

  // one-port macros, then one-read one-write register files of the PDK
  typedef enum int unsigned {
    RAM_2048X39,
    RAM_256X32,
    RAM_256X64,
    RAM_256X256,
    REGFILE_32X46,
    REGFILE_64X64,
    MACRO_KINDS
  } macro_e;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned footprint;
  } macro_shape_t;

  // footprint in square microns, placement halo included
  function automatic macro_shape_t macro_shape(macro_e kind);
    case (kind)
      RAM_2048X39:   return '{depth: 2048, width: 39, footprint: 4151};
      RAM_256X32:    return '{depth: 256, width: 32, footprint: 569};
      RAM_256X64:    return '{depth: 256, width: 64, footprint: 953};
      RAM_256X256:   return '{depth: 256, width: 256, footprint: 3278};
      REGFILE_32X46: return '{depth: 32, width: 46, footprint: 210};
      default:       return '{depth: 64, width: 64, footprint: 396};
    endcase
  endfunction

  // each macro also costs a fixed area for its pins and straps, so fewer and
  // larger macros win a near tie
  localparam int unsigned MACRO_OVERHEAD = 50;

  function automatic int unsigned tiling_cost(macro_e kind, int unsigned depth, int unsigned width);
    macro_shape_t shape;
    shape = macro_shape(kind);
    return ((depth + shape.depth - 1) / shape.depth) * ((width + shape.width - 1) / shape.width) *
        (shape.footprint + MACRO_OVERHEAD);
  endfunction

  // the cheapest tiling among the kinds first to last wins, the first one on a tie
  function automatic macro_e best_macro(macro_e first, macro_e last, int unsigned depth,
                                        int unsigned width);
    macro_e best;
    best = first;
    for (int kind = int'(first) + 1; kind <= int'(last); kind++) begin
      if (tiling_cost(macro_e'(kind), depth, width) < tiling_cost(best, depth, width)) begin
        best = macro_e'(kind);
      end
    end
    return best;
  endfunction

endpackage
