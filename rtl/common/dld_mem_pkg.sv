// ============================================================================
// dld_mem_pkg.sv : platform RAM macros and the choice of tiling
// ============================================================================

package dld_mem_pkg;

  // ==========================================================================
  // Macro kinds
  // ==========================================================================
  // One-port kinds first, then the two-port register files. Among shapes of
  // equal macro bits the earlier kind wins.
  typedef enum logic [3:0] {
    MACRO_RAM_2048X39,
    MACRO_RAM_256X256,
    MACRO_RAM_64X256,
    MACRO_RAM_256X32,
    MACRO_RAM_256X34,
    MACRO_RAM_128X64,
    MACRO_RAM_64X21,
    MACRO_RAM_64X25,
    MACRO_RAM_64X28,
    MACRO_RF_128X64,
    MACRO_RF_64X64,
    MACRO_RF_32X46
  } dld_macro_e;

  localparam int unsigned MACRO_KINDS = 12;

  function automatic int unsigned macro_depth(dld_macro_e kind);
    case (kind)
      MACRO_RAM_2048X39: return 2048;
      MACRO_RAM_256X256: return 256;
      MACRO_RAM_64X256:  return 64;
      MACRO_RAM_256X32:  return 256;
      MACRO_RAM_256X34:  return 256;
      MACRO_RAM_128X64:  return 128;
      MACRO_RAM_64X21:   return 64;
      MACRO_RAM_64X25:   return 64;
      MACRO_RAM_64X28:   return 64;
      MACRO_RF_128X64:   return 128;
      MACRO_RF_64X64:    return 64;
      default:           return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(dld_macro_e kind);
    case (kind)
      MACRO_RAM_2048X39: return 39;
      MACRO_RAM_256X256: return 256;
      MACRO_RAM_64X256:  return 256;
      MACRO_RAM_256X32:  return 32;
      MACRO_RAM_256X34:  return 34;
      MACRO_RAM_128X64:  return 64;
      MACRO_RAM_64X21:   return 21;
      MACRO_RAM_64X25:   return 25;
      MACRO_RAM_64X28:   return 28;
      MACRO_RF_128X64:   return 64;
      MACRO_RF_64X64:    return 64;
      default:           return 46;
    endcase
  endfunction

  function automatic logic macro_two_port(dld_macro_e kind);
    return kind >= MACRO_RF_128X64;
  endfunction

  function automatic int unsigned macro_banks(dld_macro_e kind, int unsigned words);
    return (words + macro_depth(kind) - 1) / macro_depth(kind);
  endfunction

  function automatic int unsigned macro_slices(dld_macro_e kind, int unsigned width);
    return (width + macro_width(kind) - 1) / macro_width(kind);
  endfunction

  // ==========================================================================
  // Tiling choice
  // ==========================================================================
  // Every macro is charged 1,024 bits on top of its own, so that a shape of
  // fewer, larger macros wins over one that saves less than that per macro.
  // Among the kinds of the wanted port type that tile the memory in at most
  // max_tiles macros the lowest charge wins. When no kind fits, the fewest
  // macros win, then the fewest bits.
  localparam int unsigned MACRO_CHARGE_BITS = 1024;

  function automatic dld_macro_e macro_choice(int unsigned words, int unsigned width,
                                              logic two_port, int unsigned max_tiles);
    int unsigned best_charge = '1;
    int unsigned best_bits = '1;
    int unsigned best_count = '1;
    dld_macro_e  best = two_port ? MACRO_RF_128X64 : MACRO_RAM_2048X39;
    logic        best_fits = 1'b0;
    for (int unsigned index = 0; index < MACRO_KINDS; index++) begin
      dld_macro_e  kind;
      int unsigned count;
      int unsigned bits;
      int unsigned charge;
      logic        fits;
      kind   = dld_macro_e'(index);
      count  = macro_banks(kind, words) * macro_slices(kind, width);
      bits   = count * macro_depth(kind) * macro_width(kind);
      charge = bits + count * MACRO_CHARGE_BITS;
      fits   = (count <= max_tiles);
      if (macro_two_port(kind) == two_port) begin
        if ((fits && !best_fits) ||
            (fits && charge < best_charge) ||
            (!fits && !best_fits && (count < best_count ||
                                     (count == best_count && bits < best_bits)))) begin
          best_charge = charge;
          best_bits   = bits;
          best_count  = count;
          best        = kind;
          best_fits   = fits;
        end
      end
    end
    return best;
  endfunction

endpackage
