// ASAP7 memory macros and the tiling chosen for each RAM wrapper shape
package gsc_asap7_pkg;

  typedef enum int unsigned {
    Ram256x256,
    Ram256x32,
    Ram256x34,
    Ram64x256,
    Ram128x64,
    Ram64x21,
    Ram64x25,
    Ram64x28,
    Ram2048x39,
    Regfile128x64,
    Regfile64x64,
    Regfile32x46
  } macro_e;

  localparam int unsigned NumMacros = 12;
  localparam int unsigned FirstRegfile = 9;

  // Arrays up to this size stay in flops
  localparam int unsigned FlopLimitBits = 4096;

  // A smaller array still takes a macro when it fills at least this many
  // quarters of one macro's bits. Such an array is usually one of a set (one
  // RAM per lane, say) whose total is over the flop limit, and one macro of
  // that size is cheaper than its flops.
  localparam int unsigned FillQuarters = 3;

  typedef struct packed {
    macro_e      main;
    int unsigned main_columns;
    macro_e      rest;
    int unsigned rest_columns;
  } plan_t;

  function automatic int unsigned macro_rows(macro_e macro);
    case (macro)
      Ram256x256, Ram256x32, Ram256x34: return 256;
      Ram128x64, Regfile128x64: return 128;
      Ram2048x39: return 2048;
      Regfile32x46: return 32;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_bits(macro_e macro);
    case (macro)
      Ram256x256, Ram64x256: return 256;
      Ram256x32: return 32;
      Ram256x34: return 34;
      Ram64x21: return 21;
      Ram64x25: return 25;
      Ram64x28: return 28;
      Ram2048x39: return 39;
      Regfile32x46: return 46;
      default: return 64;
    endcase
  endfunction

  // Placed area in um^2 from the LEF outline plus the 2 um halo on each
  // side. We rank tilings by this rather than by the Liberty area because the
  // halo makes many small macros dearer than a few large ones.
  function automatic int unsigned macro_cost(macro_e macro);
    case (macro)
      Ram256x256: return 3278;
      Ram256x32: return 569;
      Ram256x34: return 595;
      Ram64x256: return 1892;
      Ram128x64: return 530;
      Ram64x21: return 145;
      Ram64x25: return 171;
      Ram64x28: return 186;
      Ram2048x39: return 4151;
      Regfile128x64: return 465;
      Regfile64x64: return 396;
      default: return 210;
    endcase
  endfunction

  // Shapes that tilings may use. fakeregfile_128x64 is left out because the
  // router leaves spacing and short faults at its pins, which sit beside its
  // own M4 supply stripes, even when it is laid out alone.
  function automatic bit macro_mapped(macro_e macro);
    return macro != Regfile128x64;
  endfunction

  function automatic int unsigned macro_tiles(macro_e macro, int unsigned depth);
    return (depth + macro_rows(macro) - 1) / macro_rows(macro);
  endfunction

  // Cheapest tiling: full columns of one macro and a last group of another
  // for the bits left over. Single-port shapes come first in the enum, the
  // one-read one-write shapes last.
  function automatic plan_t plan_macros(bit regfile, int unsigned depth, int unsigned width);
    plan_t       best;
    int unsigned best_cost;
    int unsigned first;
    int unsigned last;

    best = '{main: Ram256x32, main_columns: 0, rest: Ram256x32, rest_columns: 0};
    best_cost = 32'hffff_ffff;
    first = regfile ? FirstRegfile : 0;
    last = regfile ? NumMacros : FirstRegfile;

    for (int unsigned main = first; main < last; main++) begin
      for (int unsigned rest = first; rest < last; rest++) begin
        int unsigned main_columns;
        int unsigned rest_bits;
        int unsigned rest_columns;
        int unsigned cost;

        if (!macro_mapped(macro_e'(main)) || !macro_mapped(macro_e'(rest))) continue;
        main_columns = width / macro_bits(macro_e'(main));
        rest_bits = width - main_columns * macro_bits(macro_e'(main));
        rest_columns = (rest_bits + macro_bits(macro_e'(rest)) - 1) / macro_bits(macro_e'(rest));
        cost = main_columns * macro_tiles(macro_e'(main), depth) * macro_cost(macro_e'(main)) +
            rest_columns * macro_tiles(macro_e'(rest), depth) * macro_cost(macro_e'(rest));

        if (cost < best_cost) begin
          best_cost = cost;
          best.main = (main_columns == 0) ? macro_e'(rest) : macro_e'(main);
          best.main_columns = main_columns;
          best.rest = (rest_columns == 0) ? macro_e'(main) : macro_e'(rest);
          best.rest_columns = rest_columns;
        end
      end
    end
    return best;
  endfunction

  // True where one macro of the wrapper's kind holds the array and the array
  // fills at least FillQuarters of it
  function automatic bit fills_macro(bit regfile, int unsigned depth, int unsigned width);
    int unsigned first;
    int unsigned last;
    bit fits;

    first = regfile ? FirstRegfile : 0;
    last  = regfile ? NumMacros : FirstRegfile;
    fits  = 1'b0;
    for (int unsigned macro = first; macro < last; macro++) begin
      int unsigned bits;
      bits = macro_rows(macro_e'(macro)) * macro_bits(macro_e'(macro));
      if (macro_mapped(
              macro_e'(macro)
          ) && depth <= macro_rows(
              macro_e'(macro)
          ) && width <= macro_bits(
              macro_e'(macro)
          ) && 4 * depth * width >= FillQuarters * bits) begin
        fits = 1'b1;
      end
    end
    return fits;
  endfunction

  // Arrays built from flops rather than macros
  function automatic bit use_flops(bit regfile, int unsigned depth, int unsigned width);
    return depth * width <= FlopLimitBits && !fills_macro(regfile, depth, width);
  endfunction

  function automatic int unsigned plan_bits(plan_t plan);
    return plan.main_columns * macro_bits(plan.main) + plan.rest_columns * macro_bits(plan.rest);
  endfunction

  // Each helper below reads only some fields of the plan
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned column_low(plan_t plan, int unsigned column);
    if (column < plan.main_columns) return column * macro_bits(plan.main);
    return plan.main_columns * macro_bits(
        plan.main
    ) + (column - plan.main_columns) * macro_bits(
        plan.rest
    );
  endfunction

  function automatic macro_e column_macro(plan_t plan, int unsigned column);
    return column < plan.main_columns ? plan.main : plan.rest;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
