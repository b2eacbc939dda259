// Parity masks of the row code for the decoder and narrow-write checkers
package dct_rs_chk_pkg;
  import dct_rs_pkg::*;

  // Masks cover the widest row, and a checker cuts them to its own row width
  localparam int MASK_ROW_W = MAX_ROW_SLOTS * SLOT_WIDTH;
  typedef logic [MASK_ROW_W-1:0] mask_row_t;
  typedef mask_row_t [CHECK_SYMBOLS-1:0][SYMBOL_WIDTH-1:0] syndrome_masks_t;
  typedef mask_row_t [HAM_POSITION_W-1:0] ham_masks_t;

  // Bit b of syndrome r is the parity of the row under mask [r][b], the columns of
  // alpha^(r * (slots - 1 - k)) for slot k. The checkers build the masks at elaboration
  // because a loop of field multiplications over the slots costs more simulation time
  // than the design.
  function automatic syndrome_masks_t syndrome_masks(input int slots);
    syndrome_masks_t masks;
    symbol_t weight;
    symbol_t column;
    masks = '0;
    for (int root = 0; root < CHECK_SYMBOLS; root++) begin
      for (int slot = 0; slot < slots; slot++) begin
        weight = gf_alpha_power(root * (slots - 1 - slot));
        for (int in_bit = 0; in_bit < SYMBOL_WIDTH; in_bit++) begin
          column = gf_mul(symbol_t'(1) << in_bit, weight);
          for (int out_bit = 0; out_bit < SYMBOL_WIDTH; out_bit++) begin
            masks[root][out_bit][slot*SLOT_WIDTH+in_bit] = column[out_bit];
          end
        end
      end
    end
    return masks;
  endfunction

  // Single bits between the symbols
  function automatic mask_row_t singles_mask(input int slots);
    mask_row_t mask;
    mask = '0;
    for (int position = 0; position < slots; position++) begin
      mask[position*SLOT_WIDTH+SYMBOL_WIDTH] = 1'b1;
    end
    return mask;
  endfunction

  // Bit j of the Hamming syndrome is the parity of the single bits whose position has bit j
  function automatic ham_masks_t ham_masks(input int slots);
    ham_masks_t masks;
    masks = '0;
    for (int position = 0; position < slots; position++) begin
      for (int position_bit = 0; position_bit < HAM_POSITION_W; position_bit++) begin
        masks[position_bit][position*SLOT_WIDTH+SYMBOL_WIDTH] = position[position_bit];
      end
    end
    return masks;
  endfunction

endpackage
