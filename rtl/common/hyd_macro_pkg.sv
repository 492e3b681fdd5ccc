// ASAP7 SRAM macros that the RAM wrappers can tile from, and the choice of one
package hyd_macro_pkg;

  // Arrays up to this size are built from flops
  localparam int unsigned FlopMaxBits = 4096;

  typedef enum int unsigned {
    Fakeram7_64x21,
    Fakeram7_64x25,
    Fakeram7_64x28,
    Fakeram7_128x64,
    Fakeram7_256x32,
    Fakeram7_256x34,
    Fakeram7_64x256,
    Fakeram7_256x256,
    Fakeram7_2048x39
  } macro_1p_e;

  typedef enum int unsigned {
    Fakeregfile_32x46,
    Fakeregfile_64x64,
    Fakeregfile_128x64
  } macro_1r1w_e;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned cost;
  } macro_shape_t;

  // Cost is the footprint with a 2 um halo on every side plus 100 um2 for
  // routing around each macro. The extra term keeps the choice away from
  // hundreds of tiny macros that only win on bare area.
  function automatic macro_shape_t shape_1p(macro_1p_e macro);
    case (macro)
      Fakeram7_64x21: return '{depth: 64, width: 21, cost: 245};
      Fakeram7_64x25: return '{depth: 64, width: 25, cost: 271};
      Fakeram7_64x28: return '{depth: 64, width: 28, cost: 286};
      Fakeram7_128x64: return '{depth: 128, width: 64, cost: 630};
      Fakeram7_256x32: return '{depth: 256, width: 32, cost: 669};
      Fakeram7_256x34: return '{depth: 256, width: 34, cost: 695};
      Fakeram7_64x256: return '{depth: 64, width: 256, cost: 1992};
      Fakeram7_256x256: return '{depth: 256, width: 256, cost: 3378};
      default: return '{depth: 2048, width: 39, cost: 4251};
    endcase
  endfunction

  function automatic macro_shape_t shape_1r1w(macro_1r1w_e macro);
    case (macro)
      Fakeregfile_32x46: return '{depth: 32, width: 46, cost: 310};
      Fakeregfile_64x64: return '{depth: 64, width: 64, cost: 496};
      default: return '{depth: 128, width: 64, cost: 565};
    endcase
  endfunction

  function automatic int unsigned ceil_div(int unsigned value, int unsigned divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  // One-port macros have no write mask, so every mask group gets its own
  // columns of macros and a group write never touches another group.
  function automatic int unsigned count_1p(macro_1p_e macro, int unsigned depth,
                                           int unsigned group_width, int unsigned groups);
    return ceil_div(depth, shape_1p(macro).depth) * groups *
        ceil_div(group_width, shape_1p(macro).width);
  endfunction

  function automatic macro_1p_e choose_1p(int unsigned depth, int unsigned group_width,
                                          int unsigned groups);
    macro_1p_e   best;
    int unsigned best_cost;
    int unsigned cost;
    best = Fakeram7_2048x39;
    best_cost = 0;
    for (int unsigned m = 0; m <= int'(Fakeram7_2048x39); m++) begin
      cost = count_1p(macro_1p_e'(m), depth, group_width, groups) * shape_1p(macro_1p_e'(m)).cost;
      if (m == 0 || cost < best_cost) begin
        best = macro_1p_e'(m);
        best_cost = cost;
      end
    end
    return best;
  endfunction

  // Register files take a bit mask, so the columns tile the whole width
  function automatic int unsigned count_1r1w(macro_1r1w_e macro, int unsigned depth,
                                             int unsigned width);
    return ceil_div(depth, shape_1r1w(macro).depth) * ceil_div(width, shape_1r1w(macro).width);
  endfunction

  function automatic macro_1r1w_e choose_1r1w(int unsigned depth, int unsigned width);
    macro_1r1w_e best;
    int unsigned best_cost;
    int unsigned cost;
    best = Fakeregfile_128x64;
    best_cost = 0;
    for (int unsigned m = 0; m <= int'(Fakeregfile_128x64); m++) begin
      cost = count_1r1w(macro_1r1w_e'(m), depth, width) * shape_1r1w(macro_1r1w_e'(m)).cost;
      if (m == 0 || cost < best_cost) begin
        best = macro_1r1w_e'(m);
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
